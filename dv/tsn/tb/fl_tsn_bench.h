#ifndef FL_TSN_BENCH_H
#define FL_TSN_BENCH_H

#include "../model/fl_tsn_model.h"

/* Error injection on the last mPacket a test queued */
enum {
  INJ_FCS = 1,       /* wrong FCS or mCRC */
  INJ_XGMII = 2,     /* /E/ in place of data byte param */
  INJ_SMD = 3,       /* SMD replaced by param */
  INJ_FRAG_CODE = 4, /* fragment count byte replaced by param */
  INJ_CUT = 5,       /* mPacket ends with /E/ /T/ after param data bytes */
  INJ_CUT_FAULT = 6, /* mPacket ends after param data bytes and local faults follow */
  INJ_FRAME_COUNT = 7,
  INJ_FRAG_COUNT = 8,
  INJ_PREAMBLE = 9,  /* control character param >> 8 in place of preamble byte param & 7 */
  INJ_LANE4 = 10     /* /S/ in lane 4 */
};

#endif

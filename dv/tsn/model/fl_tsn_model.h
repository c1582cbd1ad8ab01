#ifndef FL_TSN_MODEL_H
#define FL_TSN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES */
#define TSN_PORTS 8
#define TSN_TC 8
#define TSN_VLANS 4096
#define TSN_BUCKETS 1024
#define TSN_WAYS 4
#define TSN_STREAMS 1024
#define TSN_SEQGEN 256
#define TSN_RCVY 256
#define TSN_CELLS 2048
#define TSN_CELL_BYTES 128
#define TSN_MIN_WIRE 64
#define TSN_MAX_WIRE 1528
#define TSN_MAX_BYTES 2048
#define TSN_REASONS 19

/* DROP REASONS, the codes of the drop counters */
enum {
  R_NONE = 0,
  R_FCS = 1,
  R_MCRC = 2,
  R_RUNT = 3,
  R_OVERSIZE = 4,
  R_XGMII = 5,
  R_SMD = 6,
  R_FRAG_CNT = 7,
  R_NO_START = 8,
  R_NEW_START = 9,
  R_LINK_FAULT = 10,
  R_VLAN = 11,
  R_UNKNOWN = 12,
  R_NO_DEST = 13,
  R_NO_CELL = 14,
  R_FRER = 15,
  R_QUOTA = 16,
  R_MAX_SDU = 17,
  R_PORT_OFF = 18
};

/* MAC MERGE COUNTERS */
enum { MM_ASSY_OK, MM_ASSY_ERR, MM_SMD_ERR, MM_FRAG_RX, MM_FRAG_TX, MM_HOLD, MM_COUNTERS };

/* CRC-32 of IEEE 802.3, bit by bit */
uint32_t tsn_crc_update(uint32_t state, const uint8_t *data, int len);
uint32_t tsn_fcs(const uint8_t *data, int len);
void tsn_put_fcs(uint8_t *to, uint32_t fcs);
uint32_t tsn_get_fcs(const uint8_t *from);

/* SMD and fragment count codes */
extern const uint8_t tsn_smd_s[4];
extern const uint8_t tsn_smd_c[4];
extern const uint8_t tsn_frag_code[4];
#define SMD_E 0xD5
#define SMD_V 0x07
#define SMD_R 0x19
#define XG_IDLE 0x07
#define XG_START 0xFB
#define XG_TERM 0xFD
#define XG_ERROR 0xFE
#define XG_SEQ 0x9C

/* MAC MERGE RECEIVER
 * Decodes XGMII words by the receive rules of the specification. The bench runs one on
 * each port's receive words as the reference of the core's receiver, and one on each
 * port's transmit words to check what the core sends. */
enum { MP_EXPRESS, MP_START, MP_CONT, MP_VERIFY, MP_RESPOND, MP_BAD };
enum { LINK_OK = 0, LINK_LOCAL = 1, LINK_REMOTE = 2 };

typedef struct tsn_rx tsn_rx_t;

typedef struct {
  int kind;          /* MP_* */
  int final;         /* ends in the frame's FCS */
  int frame_count;   /* n of SMD-Sn or SMD-Cn */
  int frag_count;    /* continuation only */
  int frame_offset;  /* frame bytes before this mPacket */
  int data_len;      /* frame bytes in this mPacket */
  int gap;           /* gap before the /S/, bytes, -1 after idle or reset */
  int start_lane;
  int64_t start_cycle, end_cycle;
  int aborted;       /* cut by a fault ordered set */
  int dropped;       /* the mPacket's frame was dropped at it */
} tsn_mpacket_t;

typedef void (*tsn_frame_fn)(void *owner, int port, const uint8_t *frame, int len, int pre,
                             int mpackets, int64_t first_cycle, int64_t last_cycle);
typedef void (*tsn_drop_fn)(void *owner, int port, int reason, int reason_alt);
typedef void (*tsn_mpacket_fn)(void *owner, int port, const tsn_mpacket_t *mp);

struct tsn_rx {
  int port;
  int pmac_enable;  /* MM_RX_EN */
  int link;         /* LINK_* from fault ordered sets */
  int fault_seen;
  /* current mPacket */
  int in_packet;
  int bad_ctrl;
  int err_pos;       /* byte of the first control character inside the mPacket */
  int skip_to_end;
  int late_end;      /* a lane-4 mPacket ended in lanes 4 to 7 of the last word */
  int length;
  uint8_t bytes[TSN_MAX_BYTES + 64];
  int start_lane;
  int64_t start_cycle;
  /* gap */
  int gap;
  int gap_valid;
  /* reassembly */
  int assembling;
  int frame_count;
  int next_frag;
  int asm_len;
  int asm_mpackets;
  int asm_oversize;
  int64_t asm_cycle;
  uint8_t frame[TSN_MAX_BYTES + 64];
  /* counters, as the core counts them */
  uint64_t rx_frames, rx_octets;
  uint64_t drops[TSN_REASONS];
  uint64_t drops_alt;  /* drops whose reason is one of two */
  uint64_t mm[MM_COUNTERS];
  uint64_t verify_rx, respond_rx;
  /* callbacks */
  void *owner;
  tsn_frame_fn on_frame;
  tsn_drop_fn on_drop;
  tsn_mpacket_fn on_mpacket;
};

void tsn_rx_init(tsn_rx_t *rx, int port);
void tsn_rx_reset(tsn_rx_t *rx, int mid_frame_unknown);
void tsn_rx_word(tsn_rx_t *rx, uint64_t data, uint8_t ctrl, int64_t cycle);

/* MAC MERGE TRANSMITTER of the link partner
 * Serializes mPackets into XGMII words, start in lane 0 or 4 and the deficit idle count. */
#define TSN_TXQ 256
#define TSN_RAW_LANES 16384

typedef struct {
  int kind;          /* MP_* */
  int frame_count;
  int frag_count;
  int final;
  int length;        /* frame bytes in this mPacket */
  uint8_t data[TSN_MAX_BYTES + 16];
  uint32_t crc;      /* FCS or mCRC as sent */
  /* error injection */
  int smd_override;  /* >= 0: sent as the SMD */
  int frag_override; /* >= 0: sent as the fragment count byte */
  int error_at;      /* >= 0: /E/ in place of data byte */
  int pre_ctrl_at;   /* 1 to 6: control character pre_ctrl in place of that preamble byte */
  int pre_ctrl;
  int cut_at;        /* >= 0: the mPacket stops after this many data bytes */
  int cut_fault;     /* after the cut: 1 local fault, 2 remote fault, else /E/ /T/ */
  int lane4;         /* the /S/ waits for lane 4 */
  int tag;           /* owner's reference, returned when the mPacket leaves */
} tsn_txmp_t;

typedef struct {
  int port;
  tsn_txmp_t queue[TSN_TXQ];
  int head, count;
  /* lane stream of the current word */
  uint8_t lane_data[4096];
  uint8_t lane_ctrl[4096];
  int lane_len, lane_pos;
  int gap;           /* bytes of gap since the last mPacket's data end */
  int dic;           /* deficit idle count, 0 to 3 */
  int fault;         /* 0 none, 1 send local fault, 2 send remote fault */
  int ifg;           /* nominal gap, 12 */
  int min_gap_extra; /* extra idle bytes after every mPacket */
  uint64_t sent_mpackets;
  int pending_tag;
  /* raw lanes, sent word by word from lane 0 */
  uint8_t raw_data[TSN_RAW_LANES];
  uint8_t raw_ctrl[TSN_RAW_LANES];
  int raw_len, raw_pos;
} tsn_tx_t;

void tsn_tx_init(tsn_tx_t *tx, int port);
int tsn_tx_free(const tsn_tx_t *tx);
tsn_txmp_t *tsn_tx_push(tsn_tx_t *tx);
int tsn_tx_idle(const tsn_tx_t *tx);
/* Next word; returns the tag of an mPacket whose last byte left, else -1 */
int tsn_tx_word(tsn_tx_t *tx, uint64_t *data, uint8_t *ctrl);
void tsn_txmp_seal(tsn_txmp_t *mp);
/* Raw lanes go out ahead of the queue, from lane 0 of the first word after the nominal gap,
 * and are padded with idle to a whole word */
int tsn_tx_raw(tsn_tx_t *tx, uint8_t data, int ctrl);
void tsn_tx_raw_idle(tsn_tx_t *tx, int lane);
void tsn_tx_raw_bytes(tsn_tx_t *tx, const uint8_t *data, int len);
int tsn_tx_raw_lane(const tsn_tx_t *tx);

/* FORWARDING MODEL */
enum { RT_KEEP = 0, RT_INSERT = 1, RT_REMOVE = 2 };
enum { FDB_OK = 0, FDB_UPDATED = 1, FDB_FULL = 2, FDB_NOT_FOUND = 3 };

typedef struct {
  int enable;
  int default_vid, default_pcp;
  int pcp_tc[8];
  int tc_preempt;  /* mask of preemptable classes */
  int max_sdu[TSN_TC];
  int in_quota;
  int out_quota[TSN_TC];
} tsn_port_cfg_t;

typedef struct {
  int valid;
  int vid;
  uint64_t da;
  int mask;
  int stream_valid, stream;
} tsn_fdb_entry_t;

typedef struct {
  int seqgen_valid, seqgen;
  int rcvy_valid, rcvy;
  int action[TSN_PORTS];
} tsn_stream_cfg_t;

typedef struct {
  int next;
} tsn_seqgen_t;

typedef struct {
  int match;       /* 0 vector, 1 match */
  int history;     /* H */
  int take_no_seq;
  int take_any;
  int recov_seq;
  uint32_t bits;   /* bit k: RecovSeqNum - k passed */
  uint64_t counters[8];
} tsn_rcvy_t;

enum { FC_PASSED, FC_DISCARDED, FC_OUT_OF_ORDER, FC_ROGUE, FC_LOST, FC_TAGLESS, FC_RESETS,
       FC_LATENT_RESETS };

/* One frame that passed a receive MAC, and its copies */
typedef struct {
  int id;
  int port;
  int pre;
  int len;
  uint8_t bytes[TSN_MAX_BYTES];
  int vid, pcp, tc;
  int vlan, rtag, seq;
  int reason;      /* R_NONE when committed */
  int mask;        /* copies expected */
  int maybe;       /* ports where the copy may be dropped by quota */
  int cut;         /* ports where the output cut the copy at a link fault */
  int maybe_cell;  /* the frame may find no cell at ingress */
  int stream_valid, stream;
  int out_len[TSN_PORTS];
  int out_act[TSN_PORTS];
  int out_seq;
  int delivered;   /* ports seen */
  int64_t rx_cycle;
  int order[TSN_PORTS];  /* position in its port, class and ingress queue */
  double ideal[TSN_PORTS];  /* start on an output that sends at exactly the input's pace */
  int64_t tx_first[TSN_PORTS], tx_last[TSN_PORTS];  /* /S/ and /T/ cycles of each copy seen */
  int tx_rank[TSN_PORTS];      /* position among the frames its output sent */
  int tx_mpackets[TSN_PORTS];
  int tx_pre[TSN_PORTS];       /* sent with a preemptable SMD */
} tsn_frame_t;

void mdl_init(void);
void mdl_reset_tables(void);
tsn_port_cfg_t *mdl_port(int port);
void mdl_vlan(int vid, int members, int flood);
int mdl_fdb_insert(int vid, uint64_t da, int mask, int stream_valid, int stream, int *way);
int mdl_fdb_delete(int vid, uint64_t da);
int mdl_bucket(int vid, uint64_t da);
tsn_stream_cfg_t *mdl_stream(int handle);
tsn_seqgen_t *mdl_seqgen(int index);
tsn_rcvy_t *mdl_rcvy(int index);
/* A good frame from a receive MAC: fate, copies and counters */
tsn_frame_t *mdl_commit(int port, const uint8_t *bytes, int len, int pre, int64_t cycle);
tsn_frame_t *mdl_frame(int id);
int mdl_frames(void);
/* Bytes of the copy on port p, without FCS, padded */
int mdl_copy_bytes(const tsn_frame_t *f, int p, uint8_t *out);
void mdl_count_drop(int port, int reason);
uint64_t mdl_drops(int port, int reason);
/* Frame tag in the payload: identifies a frame on every output */
#define TSN_TAG_ETYPE 0x88B5
#define TSN_TAG_MAGIC 0x5A17
int tsn_frame_tag(const uint8_t *bytes, int len);
int tsn_build_frame(uint8_t *out, int len, uint64_t da, uint64_t sa, int vlan, int pcp, int vid,
                    int rtag, int seq, int tag, uint32_t fill_seed);

#ifdef __cplusplus
}
#endif

#endif

#include <stdio.h>
#include <string.h>
#include "fl_tsn_bench.h"

#ifdef __cplusplus
extern "C" {
#endif

/* LINK PARTNER LOOPED ONTO ITSELF */
static int loop_errors;
static int loop_frames;
static int loop_bad_gap;
static int loop_last_lane;
static uint8_t loop_expect[64][TSN_MAX_BYTES];
static int loop_expect_len[64];
static int loop_expect_head, loop_expect_tail;

static void loop_check(int ok, const char *what) {
  if (!ok) {
    loop_errors++;
    printf("ERROR self-test: %s\n", what);
  }
}

static void loop_frame(void *owner, int port, const uint8_t *frame, int len, int pre, int mpackets,
                       int64_t first, int64_t last) {
  (void)owner;
  (void)port;
  (void)pre;
  (void)mpackets;
  (void)first;
  (void)last;
  loop_frames++;
  if (loop_expect_head == loop_expect_tail) {
    loop_check(0, "frame delivered that was not expected");
    return;
  }
  int k = loop_expect_head % 64;
  loop_expect_head++;
  loop_check(len == loop_expect_len[k] && !memcmp(frame, loop_expect[k], (size_t)len),
             "delivered frame differs from the one sent");
}

static void loop_mpacket(void *owner, int port, const tsn_mpacket_t *mp) {
  (void)owner;
  (void)port;
  loop_last_lane = mp->start_lane;
  if (mp->start_lane != 0 && mp->start_lane != 4) loop_bad_gap++;
  if (mp->gap >= 0 && (mp->gap < 9 || mp->gap > 15)) loop_bad_gap++;
}

static void loop_expect_frame(const uint8_t *bytes, int len) {
  int k = loop_expect_tail % 64;
  memcpy(loop_expect[k], bytes, (size_t)len);
  loop_expect_len[k] = len;
  loop_expect_tail++;
}

static void loop_run(tsn_tx_t *tx, tsn_rx_t *rx, int words) {
  int i;
  uint64_t d;
  uint8_t c;
  for (i = 0; i < words || !tsn_tx_idle(tx); i++) {
    tsn_tx_word(tx, &d, &c);
    tsn_rx_word(rx, d, c, i);
    if (i > 100000) break;
  }
}

static tsn_txmp_t *loop_push(tsn_tx_t *tx, int kind, const uint8_t *frame, int len, int from, int to,
                             int count, int frag) {
  tsn_txmp_t *mp = tsn_tx_push(tx);
  mp->kind = kind;
  mp->frame_count = count;
  mp->frag_count = frag;
  mp->length = to - from;
  memcpy(mp->data, frame + from, (size_t)(to - from));
  mp->final = to == len;
  mp->crc = mp->final ? tsn_fcs(frame, len) : tsn_fcs(mp->data, mp->length) ^ 0xFFFF0000u;
  return mp;
}

/* RAW LANES */
/* Counters that a case may move: frames, drops by reason, MAC merge, drops of two reasons */
#define LOOP_COUNTS (1 + TSN_REASONS + MM_COUNTERS + 1)

static void loop_counts(const tsn_rx_t *rx, uint64_t *out) {
  int i;
  out[0] = rx->rx_frames;
  for (i = 0; i < TSN_REASONS; i++) out[1 + i] = rx->drops[i];
  for (i = 0; i < MM_COUNTERS; i++) out[1 + TSN_REASONS + i] = rx->mm[i];
  out[LOOP_COUNTS - 1] = rx->drops_alt;
}

/* Only RX_FRAMES and DROP(XGMII_ERR) may move, by these amounts */
static void loop_moved(const tsn_rx_t *rx, const uint64_t *before, int frames, int xgmii,
                       const char *what) {
  uint64_t after[LOOP_COUNTS];
  int i, ok = 1;
  loop_counts(rx, after);
  for (i = 0; i < LOOP_COUNTS; i++) {
    uint64_t want = before[i];
    if (i == 0) want += (uint64_t)frames;
    if (i == 1 + R_XGMII) want += (uint64_t)xgmii;
    if (after[i] != want) ok = 0;
  }
  loop_check(ok, what);
}

/* Preamble, SMD-E, frame and FCS, without /S/ and /T/ */
static void raw_body(tsn_tx_t *tx, int preamble, const uint8_t *frame, int len) {
  uint8_t fcs[4];
  int i;
  for (i = 0; i < preamble; i++) tsn_tx_raw(tx, 0x55, 0);
  tsn_tx_raw(tx, SMD_E, 0);
  tsn_tx_raw_bytes(tx, frame, len);
  tsn_put_fcs(fcs, tsn_fcs(frame, len));
  tsn_tx_raw_bytes(tx, fcs, 4);
}

/* /S/ in lane start, six 0x55 and SMD-E */
static void raw_head(tsn_tx_t *tx, int start) {
  int i;
  tsn_tx_raw_idle(tx, start);
  tsn_tx_raw(tx, XG_START, 1);
  for (i = 0; i < 6; i++) tsn_tx_raw(tx, 0x55, 0);
  tsn_tx_raw(tx, SMD_E, 0);
}

/* A whole express mPacket with its /S/ in lane start; returns the lane of its /T/ */
static int raw_mpacket(tsn_tx_t *tx, int start, const uint8_t *frame, int len) {
  int end;
  tsn_tx_raw_idle(tx, start);
  tsn_tx_raw(tx, XG_START, 1);
  raw_body(tx, 6, frame, len);
  end = tsn_tx_raw_lane(tx);
  tsn_tx_raw(tx, XG_TERM, 1);
  return end;
}

/* Lane-4 starts and starts inside or right after an mPacket */
static void loop_start_lanes(tsn_tx_t *tx, tsn_rx_t *rx) {
  uint8_t first[TSN_MAX_BYTES], second[TSN_MAX_BYTES];
  uint64_t before[LOOP_COUNTS];
  tsn_txmp_t *mp;
  int i, end, tag = 200;
  char what[96];

  /* lane-4 start from the queue */
  tsn_build_frame(first, 100, 1, 2, 0, 0, 0, 0, 0, tag, tag);
  tag++;
  loop_counts(rx, before);
  mp = loop_push(tx, MP_EXPRESS, first, 100, 0, 100, 0, 0);
  mp->lane4 = 1;
  loop_expect_frame(first, 100);
  loop_run(tx, rx, 0);
  loop_check(loop_last_lane == 4, "queued mPacket started in lane 4");
  loop_moved(rx, before, 1, 0, "queued mPacket in lane 4 received");

  /* control characters in a lane-4 preamble, the second /S/ in lane 0 of the next word */
  for (i = 0; i < 13; i++) {
    tsn_build_frame(first, 60, 1, 2, 0, 0, 0, 0, 0, tag, tag);
    tag++;
    loop_counts(rx, before);
    mp = loop_push(tx, MP_EXPRESS, first, 60, 0, 60, 0, 0);
    mp->lane4 = 1;
    mp->pre_ctrl_at = i < 12 ? 1 + i / 2 : 4;
    mp->pre_ctrl = i == 12 ? XG_START : i % 2 ? XG_IDLE : XG_ERROR;
    snprintf(what, sizeof(what), "lane-4 preamble with 0x%02x at byte %d", mp->pre_ctrl,
             mp->pre_ctrl_at);
    loop_run(tx, rx, 0);
    loop_moved(rx, before, 0, 1, what);
  }

  /* lane-4 start, then /S/ 0x55 0x55 SMD-E in the next word */
  tsn_build_frame(first, 100, 1, 2, 0, 0, 0, 0, 0, tag, tag);
  tag++;
  loop_counts(rx, before);
  tsn_tx_raw_idle(tx, 4);
  tsn_tx_raw(tx, XG_START, 1);
  for (i = 0; i < 3; i++) tsn_tx_raw(tx, 0x55, 0);
  tsn_tx_raw(tx, XG_START, 1);
  raw_body(tx, 2, first, 100);
  tsn_tx_raw(tx, XG_TERM, 1);
  loop_run(tx, rx, 0);
  loop_moved(rx, before, 0, 1, "second /S/ before SMD-E of a lane-4 start");

  /* /S/ in the body, the other lane from the start, then a good frame */
  for (i = 0; i < 2; i++) {
    int start = i ? 0 : 4;
    tsn_build_frame(first, 100, 1, 2, 0, 0, 0, 0, 0, tag, tag);
    tsn_build_frame(second, 80, 1, 2, 0, 0, 0, 0, 0, tag + 1, tag + 1);
    tag += 2;
    loop_counts(rx, before);
    raw_head(tx, start);
    tsn_tx_raw_bytes(tx, first, 36);
    loop_check(tsn_tx_raw_lane(tx) == 4 - start, "self-test layout of a start in the body");
    raw_mpacket(tx, 4 - start, second, 80);
    loop_run(tx, rx, 0);
    loop_moved(rx, before, 0, 1,
               i ? "/S/ in lane 4 of a lane-0 mPacket" : "/S/ in lane 0 of a lane-4 mPacket");
  }

  /* two mPackets close together, for every lane of the first /T/ */
  for (i = 0; i < 12; i++) {
    int late = i < 4, lane4 = i < 4 || i >= 8;
    int len = 64 + 8 * i + (i & 3) + (i < 8 ? 4 : 0);
    tsn_build_frame(first, len, 1, 2, 0, 0, 0, 0, 0, tag, tag);
    tsn_build_frame(second, 70, 1, 2, 0, 0, 0, 0, 0, tag + 1, tag + 1);
    tag += 2;
    loop_counts(rx, before);
    end = raw_mpacket(tx, lane4 ? 4 : 0, first, len);
    loop_expect_frame(first, len);
    if (!late) loop_expect_frame(second, 70);
    raw_mpacket(tx, lane4 ? 0 : 4, second, 70);
    loop_run(tx, rx, 0);
    snprintf(what, sizeof(what), "lane-%d mPacket ending in lane %d, next /S/ in lane %d",
             lane4 ? 4 : 0, end, lane4 ? 0 : 4);
    loop_check(late ? end >= 4 : end < 4, what);
    loop_moved(rx, before, late ? 1 : 2, 0, what);
  }

  /* a lane-4 mPacket ended by /I/ in lane 6 */
  tsn_build_frame(first, 64, 1, 2, 0, 0, 0, 0, 0, tag, tag);
  tsn_build_frame(second, 70, 1, 2, 0, 0, 0, 0, 0, tag + 1, tag + 1);
  tag += 2;
  loop_counts(rx, before);
  raw_head(tx, 4);
  tsn_tx_raw_bytes(tx, first, 18);
  loop_check(tsn_tx_raw_lane(tx) == 6, "self-test layout of an /I/ in lane 6");
  tsn_tx_raw(tx, XG_IDLE, 1);
  raw_mpacket(tx, 0, second, 70);
  loop_run(tx, rx, 0);
  loop_moved(rx, before, 0, 1, "lane-4 mPacket ended by /I/ in lane 6, next /S/ in lane 0");

  /* a lane-0 /S/ one word later is taken */
  tsn_build_frame(first, 68, 1, 2, 0, 0, 0, 0, 0, tag, tag);
  tsn_build_frame(second, 70, 1, 2, 0, 0, 0, 0, 0, tag + 1, tag + 1);
  tag += 2;
  loop_counts(rx, before);
  end = raw_mpacket(tx, 4, first, 68);
  tsn_tx_raw_idle(tx, 0);
  tsn_tx_raw(tx, XG_IDLE, 1);
  raw_mpacket(tx, 0, second, 70);
  loop_expect_frame(first, 68);
  loop_expect_frame(second, 70);
  loop_run(tx, rx, 0);
  loop_check(end == 4, "self-test layout of a word between");
  loop_moved(rx, before, 2, 0, "lane-0 /S/ one word after a late end");
}

int tb_selftest(void) {
  static tsn_tx_t tx;
  static tsn_rx_t rx;
  uint8_t frame[TSN_MAX_BYTES], other[TSN_MAX_BYTES];
  int i, len;
  uint64_t drops_before[TSN_REASONS];
  loop_errors = 0;

  /* CRC of the standard check string */
  loop_check(tsn_fcs((const uint8_t *)"123456789", 9) == 0xCBF43926u, "CRC-32 check value");

  tsn_tx_init(&tx, 0);
  tsn_rx_init(&rx, 0);
  rx.on_frame = loop_frame;
  rx.on_mpacket = loop_mpacket;
  loop_expect_head = loop_expect_tail = 0;
  loop_frames = 0;
  loop_bad_gap = 0;

  /* express frames of every length class, back to back */
  for (i = 0; i < 40; i++) {
    len = 60 + (i * 37) % 1465;
    if (i < 8) len = 60 + i;
    tsn_build_frame(frame, len, 0x0A0000000001ULL, 0x020000000001ULL, i & 1, i & 7, 5, 0, 0, i,
                    (uint32_t)i);
    loop_push(&tx, MP_EXPRESS, frame, len, 0, len, 0, 0);
    loop_expect_frame(frame, len);
  }
  loop_run(&tx, &rx, 0);
  loop_check(loop_frames == 40 && rx.rx_frames == 40, "forty express frames");
  loop_check(loop_bad_gap == 0, "gaps of 9 to 15 bytes and starts in lane 0 or 4");

  /* preemptable frame in three fragments with express frames between */
  len = 700;
  tsn_build_frame(frame, len, 1, 2, 1, 3, 5, 1, 77, 100, 100);
  tsn_build_frame(other, 80, 1, 2, 0, 0, 0, 0, 0, 101, 101);
  loop_push(&tx, MP_START, frame, len, 0, 200, 1, 0);
  loop_push(&tx, MP_EXPRESS, other, 80, 0, 80, 0, 0);
  loop_expect_frame(other, 80);
  loop_push(&tx, MP_CONT, frame, len, 200, 208, 1, 0);
  loop_push(&tx, MP_EXPRESS, other, 80, 0, 80, 0, 0);
  loop_expect_frame(other, 80);
  loop_push(&tx, MP_CONT, frame, len, 208, len, 1, 1);
  loop_expect_frame(frame, len);
  loop_run(&tx, &rx, 0);
  loop_check(rx.mm[MM_ASSY_OK] == 1 && rx.mm[MM_FRAG_RX] == 2, "reassembly of three fragments");
  loop_check(loop_frames == 43, "frames around a preempted frame");

  /* an unpreempted preemptable frame */
  loop_push(&tx, MP_START, frame, len, 0, len, 2, 0);
  loop_expect_frame(frame, len);
  loop_run(&tx, &rx, 0);
  loop_check(loop_frames == 44 && rx.mm[MM_ASSY_OK] == 1, "preemptable frame in one mPacket");

  /* every receive error */
  memcpy(drops_before, rx.drops, sizeof(drops_before));
  tsn_txmp_t *mp;
  mp = loop_push(&tx, MP_EXPRESS, other, 80, 0, 80, 0, 0);
  mp->crc ^= 1;
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_FCS] == drops_before[R_FCS] + 1, "bad FCS");

  loop_push(&tx, MP_EXPRESS, other, 59, 0, 59, 0, 0);
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_RUNT] == drops_before[R_RUNT] + 1, "runt");

  tsn_build_frame(frame, 1525, 1, 2, 0, 0, 0, 0, 0, 102, 102);
  loop_push(&tx, MP_EXPRESS, frame, 1525, 0, 1525, 0, 0);
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_OVERSIZE] == drops_before[R_OVERSIZE] + 1, "oversize");

  tsn_build_frame(frame, 300, 1, 2, 0, 0, 0, 0, 0, 103, 103);
  frame[100] = XG_ERROR;
  mp = loop_push(&tx, MP_EXPRESS, frame, 300, 0, 300, 0, 0);
  mp->error_at = 100;
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_XGMII] == drops_before[R_XGMII] + 1, "/E/ inside a frame");

  mp = loop_push(&tx, MP_EXPRESS, other, 80, 0, 80, 0, 0);
  mp->smd_override = 0x33;
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_SMD] == drops_before[R_SMD] + 1, "bad SMD");

  tsn_build_frame(frame, 400, 1, 2, 0, 0, 0, 0, 0, 104, 104);
  loop_push(&tx, MP_START, frame, 400, 0, 128, 3, 0);
  loop_push(&tx, MP_CONT, frame, 400, 128, 400, 3, 1);
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_FRAG_CNT] == drops_before[R_FRAG_CNT] + 1, "wrong fragment count");

  loop_push(&tx, MP_START, frame, 400, 0, 128, 0, 0);
  loop_push(&tx, MP_CONT, frame, 400, 128, 400, 1, 0);
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_FRAG_CNT] == drops_before[R_FRAG_CNT] + 2, "wrong frame count");

  loop_push(&tx, MP_CONT, frame, 400, 128, 400, 0, 0);
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_NO_START] == drops_before[R_NO_START] + 1, "continuation with no start");

  loop_push(&tx, MP_START, frame, 400, 0, 203, 2, 0);
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_FRAG_CNT] == drops_before[R_FRAG_CNT] + 3, "fragment off an 8-byte boundary");

  loop_push(&tx, MP_START, frame, 400, 0, 128, 1, 0);
  loop_push(&tx, MP_START, frame, 400, 0, 400, 2, 0);
  loop_expect_frame(frame, 400);
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_NEW_START] == drops_before[R_NEW_START] + 1, "new start in reassembly");
  loop_check(loop_frames == 45, "frame after a new start");

  mp = loop_push(&tx, MP_START, frame, 400, 0, 128, 1, 0);
  mp->crc ^= 0x10000;
  loop_push(&tx, MP_CONT, frame, 400, 128, 400, 1, 0);
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_FCS] == drops_before[R_FCS] + 2 &&
                 rx.drops[R_NO_START] == drops_before[R_NO_START] + 2,
             "start with a bad mCRC, then a continuation with no start");

  loop_push(&tx, MP_START, frame, 400, 0, 128, 3, 0);
  mp = loop_push(&tx, MP_CONT, frame, 400, 128, 256, 3, 0);
  mp->crc ^= 0x10000;
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_MCRC] == drops_before[R_MCRC] + 1, "continuation with a bad mCRC");

  loop_push(&tx, MP_START, frame, 400, 0, 128, 2, 0);
  loop_run(&tx, &rx, 0);
  tx.fault = 1;
  loop_run(&tx, &rx, 16);
  tx.fault = 0;
  loop_run(&tx, &rx, 16);
  loop_check(rx.drops[R_LINK_FAULT] == drops_before[R_LINK_FAULT] + 1 && rx.link == LINK_OK,
             "link fault during reassembly");

  mp = loop_push(&tx, MP_EXPRESS, frame, 400, 0, 400, 0, 0);
  mp->cut_at = 90;
  mp->cut_fault = 1;
  loop_run(&tx, &rx, 8);
  loop_check(rx.link == LINK_LOCAL, "local fault after a cut frame");
  tx.fault = 0;
  loop_run(&tx, &rx, 8);
  loop_check(rx.drops[R_XGMII] == drops_before[R_XGMII] + 2, "frame cut by a fault");

  mp = loop_push(&tx, MP_EXPRESS, frame, 400, 0, 400, 0, 0);
  mp->cut_at = 90;
  loop_run(&tx, &rx, 8);
  loop_check(rx.drops[R_XGMII] == drops_before[R_XGMII] + 3, "frame ended by /E/ /T/");

  for (i = 0; i < 3; i++) {
    mp = loop_push(&tx, MP_EXPRESS, other, 80, 0, 80, 0, 0);
    mp->pre_ctrl_at = 2 + i;
    mp->pre_ctrl = i == 0 ? XG_ERROR : i == 1 ? XG_IDLE : XG_START;
  }
  loop_run(&tx, &rx, 0);
  loop_check(rx.drops[R_XGMII] == drops_before[R_XGMII] + 6 &&
                 rx.drops[R_SMD] == drops_before[R_SMD] + 1 &&
                 rx.drops[R_RUNT] == drops_before[R_RUNT] + 1,
             "control characters in the preamble");
  loop_check(rx.drops_alt == 0, "every drop has one reason");

  /* verify and respond */
  for (i = 0; i < 2; i++) {
    uint8_t zero[60];
    memset(zero, 0, sizeof(zero));
    mp = loop_push(&tx, i ? MP_RESPOND : MP_VERIFY, zero, 60, 0, 60, 0, 0);
    mp->final = 0;
    mp->crc = tsn_fcs(zero, 60) ^ 0xFFFF0000u;
  }
  loop_run(&tx, &rx, 0);
  loop_check(rx.verify_rx == 1 && rx.respond_rx == 1, "verify and respond");
  loop_check(loop_frames == 45 && rx.rx_frames == 45, "no frame delivered from an error");

  loop_start_lanes(&tx, &rx);
  loop_check(loop_expect_head == loop_expect_tail, "every expected frame delivered");

  printf("self-test: %d frames, %llu drops, %d errors\n", loop_frames,
         (unsigned long long)(rx.drops_alt + rx.drops[R_FCS] + rx.drops[R_RUNT]), loop_errors);
  return loop_errors;
}

#ifdef __cplusplus
}
#endif

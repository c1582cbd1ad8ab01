#include <stddef.h>
#include <string.h>
#include "fl_tsn_model.h"

/* RECEIVER */
void tsn_rx_init(tsn_rx_t *rx, int port) {
  memset(rx, 0, sizeof(*rx));
  rx->port = port;
  rx->pmac_enable = 1;
}

/* A frame that was on the wire when reset ended is dropped as a runt or bad SMD frame */
void tsn_rx_reset(tsn_rx_t *rx, int mid_frame_unknown) {
  rx->in_packet = 0;
  rx->bad_ctrl = 0;
  rx->skip_to_end = mid_frame_unknown;
  rx->late_end = 0;
  rx->length = 0;
  rx->gap = 0;
  rx->gap_valid = 0;
  rx->assembling = 0;
  rx->link = LINK_OK;
  rx->fault_seen = 0;
}

static void rx_drop(tsn_rx_t *rx, int reason, int alt) {
  if (alt && alt != reason)
    rx->drops_alt++;
  else
    rx->drops[reason]++;
  if (rx->on_drop) rx->on_drop(rx->owner, rx->port, reason, alt);
}

static void rx_deliver(tsn_rx_t *rx, const uint8_t *frame, int len, int pre, int mpackets,
                       int64_t first, int64_t last) {
  rx->rx_frames++;
  rx->rx_octets += (uint64_t)len + 4;
  if (rx->on_frame) rx->on_frame(rx->owner, rx->port, frame, len, pre, mpackets, first, last);
}

static void rx_assembly_drop(tsn_rx_t *rx, int reason, int alt) {
  if (!rx->assembling) return;
  rx->assembling = 0;
  rx_drop(rx, reason, alt);
}

static int code_index(const uint8_t *codes, uint8_t value) {
  int n;
  for (n = 0; n < 4; n++)
    if (codes[n] == value) return n;
  return -1;
}

static int all_preamble(const uint8_t *bytes, int count) {
  int i;
  for (i = 0; i < count; i++)
    if (bytes[i] != 0x55) return 0;
  return 1;
}

static uint32_t mcrc_of(const uint8_t *data, int len) { return tsn_fcs(data, len) ^ 0xFFFF0000u; }

/* Earliest fault of an mPacket: position after the /S/ and reason, ties to the lower code */
typedef struct {
  int pos;
  int reason;
} fault_t;

static void fault_at(fault_t *f, int pos, int reason) {
  if (f->pos < 0 || pos < f->pos || (pos == f->pos && reason < f->reason)) {
    f->pos = pos;
    f->reason = reason;
  }
}

/* How an mPacket ended: at its /T/, cut by a fault ordered set, or at a control character */
enum { END_TERM, END_FAULT, END_CTRL };

static void rx_packet_end(tsn_rx_t *rx, int64_t cycle, int end) {
  const uint8_t *p = rx->bytes;
  int aborted = end == END_FAULT;
  int n = rx->length;
  tsn_mpacket_t mp;
  fault_t fault = {-1, 0};
  memset(&mp, 0, sizeof(mp));
  mp.gap = rx->gap_valid ? rx->gap : -1;
  mp.start_lane = rx->start_lane;
  mp.start_cycle = rx->start_cycle;
  mp.end_cycle = cycle;
  mp.aborted = aborted;
  rx->in_packet = 0;
  rx->gap = 0;
  rx->gap_valid = 1;

  /* classification */
  int kind = MP_BAD, count = 0, frag = -1, head = 7;
  if (n >= 7 && all_preamble(p, 6)) {
    if (p[6] == SMD_E)
      kind = MP_EXPRESS;
    else if (p[6] == SMD_V)
      kind = MP_VERIFY;
    else if (p[6] == SMD_R)
      kind = MP_RESPOND;
    else if ((count = code_index(tsn_smd_s, p[6])) >= 0)
      kind = MP_START;
  } else if (n >= 7 && all_preamble(p, 5) && (count = code_index(tsn_smd_c, p[5])) >= 0) {
    kind = MP_CONT;
    frag = code_index(tsn_frag_code, p[6]);
  }
  mp.kind = kind;
  mp.frame_count = count;
  mp.frag_count = frag;
  int dlen = n - head;
  if (n > TSN_MAX_BYTES + 32) dlen = TSN_MAX_BYTES + 32 - head;
  const uint8_t *data = p + head;
  int pre = kind == MP_START || kind == MP_CONT;
  int base = kind == MP_CONT && rx->assembling ? rx->asm_len : 0;

  /* faults in byte order */
  if (rx->bad_ctrl) fault_at(&fault, rx->err_pos, R_XGMII);
  if (aborted) fault_at(&fault, n, R_LINK_FAULT);
  /* RUNT is decided at the /T/, so a control character that ends the mPacket is XGMII_ERR */
  if (n < 7 && end == END_TERM) fault_at(&fault, n, R_RUNT);
  if (n >= 7 && kind == MP_BAD) fault_at(&fault, 6, R_SMD);
  if (pre && !rx->pmac_enable) fault_at(&fault, kind == MP_CONT ? 5 : 6, R_SMD);
  if (kind == MP_CONT && rx->pmac_enable) {
    if (!rx->assembling)
      fault_at(&fault, 5, R_NO_START);
    else if (count != rx->frame_count)
      fault_at(&fault, 5, R_FRAG_CNT);
    else if (frag < 0)
      fault_at(&fault, 6, R_SMD);
    else if (frag != rx->next_frag)
      fault_at(&fault, 6, R_FRAG_CNT);
  }
  if ((kind == MP_EXPRESS || pre) && base + dlen > TSN_MAX_WIRE)
    fault_at(&fault, head + TSN_MAX_WIRE - base, R_OVERSIZE);

  /* a start ends the frame in reassembly at its SMD, before its own faults */
  if (kind == MP_START && rx->pmac_enable && rx->assembling && (fault.pos < 0 || fault.pos >= 6)) {
    rx_assembly_drop(rx, R_NEW_START, 0);
    rx->mm[MM_ASSY_ERR]++;
  }

  if (kind == MP_VERIFY || kind == MP_RESPOND) {
    int good = fault.pos < 0 && dlen == 64 && mcrc_of(data, 60) == tsn_get_fcs(data + 60);
    if (!good)
      rx->mm[MM_SMD_ERR]++;
    else if (kind == MP_VERIFY)
      rx->verify_rx++;
    else
      rx->respond_rx++;
    if (!good) mp.kind = MP_BAD;
    mp.data_len = dlen > 4 ? dlen - 4 : 0;
    if (rx->on_mpacket) rx->on_mpacket(rx->owner, rx->port, &mp);
    return;
  }

  if (fault.pos >= 0) {
    int r = fault.reason;
    if (r == R_SMD) rx->mm[MM_SMD_ERR]++;
    if (r == R_NO_START || r == R_FRAG_CNT) rx->mm[MM_ASSY_ERR]++;
    if (kind == MP_CONT && rx->assembling && r != R_NO_START)
      rx_assembly_drop(rx, r, 0);
    else
      rx_drop(rx, r, 0);
    if (aborted || kind == MP_BAD) mp.kind = MP_BAD;
    mp.dropped = 1;
    if (rx->on_mpacket) rx->on_mpacket(rx->owner, rx->port, &mp);
    return;
  }

  /* decided at the /T/: FCS, MCRC, RUNT in table order */
  if (dlen < 4) {
    if (kind == MP_CONT)
      rx_assembly_drop(rx, R_RUNT, 0);
    else
      rx_drop(rx, R_RUNT, 0);
    mp.dropped = 1;
    if (rx->on_mpacket) rx->on_mpacket(rx->owner, rx->port, &mp);
    return;
  }
  int body = dlen - 4;
  uint32_t field = tsn_get_fcs(data + body);
  mp.data_len = body;
  mp.frame_offset = base;
  switch (kind) {
    case MP_EXPRESS:
      mp.final = 1;
      if (tsn_fcs(data, body) != field)
        rx_drop(rx, R_FCS, 0);
      else if (dlen < TSN_MIN_WIRE)
        rx_drop(rx, R_RUNT, 0);
      else
        rx_deliver(rx, data, body, 0, 1, rx->start_cycle, cycle);
      break;

    case MP_START:
      if (tsn_fcs(data, body) == field) {
        mp.final = 1;
        if (dlen < TSN_MIN_WIRE)
          rx_drop(rx, R_RUNT, 0);
        else
          rx_deliver(rx, data, body, 1, 1, rx->start_cycle, cycle);
      } else if (mcrc_of(data, body) == field && body % 8) {
        /* a fragment must end on an 8-byte boundary of its frame; under 60 bytes the
         * specification does not say whether it is also a runt */
        if (body < 60) {
          rx_drop(rx, R_FRAG_CNT, R_RUNT);
        } else {
          rx_drop(rx, R_FRAG_CNT, 0);
          rx->mm[MM_ASSY_ERR]++;
        }
      } else if (mcrc_of(data, body) == field) {
        rx->assembling = 1;
        rx->frame_count = count;
        rx->next_frag = 0;
        rx->asm_len = body;
        rx->asm_mpackets = 1;
        rx->asm_cycle = rx->start_cycle;
        memcpy(rx->frame, data, (size_t)body);
      } else {
        rx_drop(rx, R_FCS, 0);
      }
      break;

    case MP_CONT:
      memcpy(rx->frame + rx->asm_len, data, (size_t)body);
      if (tsn_fcs(rx->frame, rx->asm_len + body) == field) {
        mp.final = 1;
        rx->assembling = 0;
        rx->asm_len += body;
        rx->mm[MM_FRAG_RX]++;
        if (rx->asm_len + 4 < TSN_MIN_WIRE) {
          rx_drop(rx, R_RUNT, 0);
          break;
        }
        rx->mm[MM_ASSY_OK]++;
        rx_deliver(rx, rx->frame, rx->asm_len, 1, rx->asm_mpackets + 1, rx->asm_cycle, cycle);
      } else if (mcrc_of(data, body) == field && (rx->asm_len + body) % 8) {
        if (rx->asm_len + body < 60) {
          rx_assembly_drop(rx, R_FRAG_CNT, R_RUNT);
        } else {
          rx->mm[MM_ASSY_ERR]++;
          rx_assembly_drop(rx, R_FRAG_CNT, 0);
        }
      } else if (mcrc_of(data, body) == field) {
        rx->asm_len += body;
        rx->asm_mpackets++;
        rx->next_frag = (rx->next_frag + 1) & 3;
        rx->mm[MM_FRAG_RX]++;
      } else {
        rx->mm[MM_ASSY_ERR]++;
        rx_assembly_drop(rx, R_MCRC, 0);
      }
      break;
  }
  if (rx->on_mpacket) rx->on_mpacket(rx->owner, rx->port, &mp);
}

static void rx_fault_start(tsn_rx_t *rx, int code) {
  if (rx->link == LINK_OK && rx->assembling) {
    rx->assembling = 0;
    rx_drop(rx, R_LINK_FAULT, 0);
  }
  rx->link = code;
  rx->fault_seen = 1;
  rx->assembling = 0;
  rx->gap_valid = 0;
}

/* An mPacket that started in lane 4 and ends in lanes 4 to 7 makes the receiver pass over an
 * /S/ in lane 0 of the next word */
static void rx_end_at(tsn_rx_t *rx, int64_t cycle, int end, int lane) {
  rx_packet_end(rx, cycle, end);
  if (rx->start_lane == 4 && lane >= 4) rx->late_end = 1;
}

void tsn_rx_word(tsn_rx_t *rx, uint64_t data, uint8_t ctrl, int64_t cycle) {
  int lane, fault = 0;
  int late = rx->late_end;
  uint8_t d[8];
  int c[8];
  for (lane = 0; lane < 8; lane++) {
    d[lane] = (uint8_t)(data >> (8 * lane));
    c[lane] = (ctrl >> lane) & 1;
  }
  rx->late_end = 0;

  for (lane = 0; lane < 8; lane++) {
    /* fault ordered set */
    if (c[lane] && d[lane] == XG_SEQ && (lane == 0 || lane == 4) && !c[lane + 1] &&
        !c[lane + 2] && !c[lane + 3] && d[lane + 1] == 0 && d[lane + 2] == 0 &&
        (d[lane + 3] == 1 || d[lane + 3] == 2)) {
      int code = d[lane + 3] == 1 ? LINK_LOCAL : LINK_REMOTE;
      if (rx->in_packet) rx_end_at(rx, cycle, END_FAULT, lane);
      if (rx->skip_to_end) rx->skip_to_end = 0;
      if (rx->link != code) rx_fault_start(rx, code);
      fault = 1;
      lane += 3;
      continue;
    }

    if (rx->skip_to_end) {
      /* the first frame after reset, whose start the core did not see */
      if (c[lane] && d[lane] == XG_TERM) {
        rx->skip_to_end = 0;
        rx->gap = 1;
        rx->gap_valid = 0;
      } else if (c[lane] && d[lane] == XG_START) {
        rx->skip_to_end = 0;
      } else if (!c[lane]) {
        rx->skip_to_end = 2;
        continue;
      } else {
        continue;
      }
      if (!(c[lane] && d[lane] == XG_START)) continue;
    }

    if (!rx->in_packet) {
      /* the start after a late end is not taken, and its mPacket counts as gap */
      if (c[lane] && d[lane] == XG_START && !(lane == 0 && late)) {
        rx->in_packet = 1;
        rx->length = 0;
        rx->bad_ctrl = 0;
        rx->start_lane = lane;
        rx->start_cycle = cycle;
      } else {
        rx->gap++;
      }
      continue;
    }

    if (!c[lane]) {
      if (rx->length < TSN_MAX_BYTES + 32) rx->bytes[rx->length] = d[lane];
      rx->length++;
    } else if (d[lane] == XG_TERM) {
      rx_end_at(rx, cycle, END_TERM, lane);
      rx->gap = 1;
    } else if (d[lane] == XG_ERROR) {
      /* the lane keeps its place, so the byte count and the CRC see the error value */
      if (!rx->bad_ctrl) rx->err_pos = rx->length;
      rx->bad_ctrl = 1;
      if (rx->length < TSN_MAX_BYTES + 32) rx->bytes[rx->length] = d[lane];
      rx->length++;
    } else {
      if (!rx->bad_ctrl) rx->err_pos = rx->length;
      rx->bad_ctrl = 1;
      rx_end_at(rx, cycle, END_CTRL, lane);
      rx->gap = 1;
    }
  }

  /* a fault state ends at the first word without a fault ordered set */
  if (!fault && rx->link != LINK_OK) {
    rx->link = LINK_OK;
    rx->gap_valid = 0;
  }
}

/* TRANSMITTER */
void tsn_tx_init(tsn_tx_t *tx, int port) {
  memset(tx, 0, sizeof(*tx));
  tx->port = port;
  tx->ifg = 12;
  tx->gap = 64;
  tx->pending_tag = -1;
}

int tsn_tx_free(const tsn_tx_t *tx) { return TSN_TXQ - tx->count; }

int tsn_tx_idle(const tsn_tx_t *tx) {
  return tx->count == 0 && tx->lane_pos >= tx->lane_len && tx->raw_pos >= tx->raw_len;
}

tsn_txmp_t *tsn_tx_push(tsn_tx_t *tx) {
  tsn_txmp_t *mp;
  if (tx->count >= TSN_TXQ) return 0;
  mp = &tx->queue[(tx->head + tx->count) % TSN_TXQ];
  tx->count++;
  memset(mp, 0, offsetof(tsn_txmp_t, data));
  mp->smd_override = -1;
  mp->frag_override = -1;
  mp->error_at = -1;
  mp->pre_ctrl_at = -1;
  mp->cut_at = -1;
  mp->lane4 = 0;
  mp->tag = -1;
  return mp;
}

/* RAW LANES */
int tsn_tx_raw(tsn_tx_t *tx, uint8_t data, int ctrl) {
  if (tx->raw_len >= TSN_RAW_LANES) return 0;
  tx->raw_data[tx->raw_len] = data;
  tx->raw_ctrl[tx->raw_len] = (uint8_t)(ctrl != 0);
  tx->raw_len++;
  return 1;
}

/* Idle up to the next lane of that number */
void tsn_tx_raw_idle(tsn_tx_t *tx, int lane) {
  while (tx->raw_len % 8 != (lane & 7))
    if (!tsn_tx_raw(tx, XG_IDLE, 1)) return;
}

void tsn_tx_raw_bytes(tsn_tx_t *tx, const uint8_t *data, int len) {
  int i;
  for (i = 0; i < len; i++) tsn_tx_raw(tx, data[i], 0);
}

int tsn_tx_raw_lane(const tsn_tx_t *tx) { return tx->raw_len % 8; }

/* One raw word; the gap is counted as the receiver counts it */
static void tx_raw_word(tsn_tx_t *tx, uint64_t *data, uint8_t *ctrl) {
  int lane;
  uint64_t d = 0;
  uint8_t c = 0;
  for (lane = 0; lane < 8; lane++) {
    uint8_t byte = XG_IDLE;
    int is_ctrl = 1;
    if (tx->raw_pos < tx->raw_len) {
      byte = tx->raw_data[tx->raw_pos];
      is_ctrl = tx->raw_ctrl[tx->raw_pos];
      tx->raw_pos++;
    }
    if (is_ctrl && byte == XG_TERM)
      tx->gap = 1;
    else if (is_ctrl && byte == XG_IDLE)
      tx->gap++;
    else
      tx->gap = 0;
    d |= (uint64_t)byte << (8 * lane);
    if (is_ctrl) c |= (uint8_t)(1u << lane);
  }
  if (tx->raw_pos >= tx->raw_len) tx->raw_pos = tx->raw_len = 0;
  *data = d;
  *ctrl = c;
}

static void lanes_put(tsn_tx_t *tx, uint8_t data, int ctrl) {
  tx->lane_data[tx->lane_len] = data;
  tx->lane_ctrl[tx->lane_len] = (uint8_t)ctrl;
  tx->lane_len++;
}

/* Preamble byte n (the /S/ is byte 0) */
static void pre_put(tsn_tx_t *tx, const tsn_txmp_t *mp, int n) {
  if (n == mp->pre_ctrl_at)
    lanes_put(tx, (uint8_t)mp->pre_ctrl, 1);
  else
    lanes_put(tx, 0x55, 0);
}

/* Lays out an mPacket as lanes, from /S/ to /T/ */
static void tx_layout(tsn_tx_t *tx, const tsn_txmp_t *mp) {
  int i;
  uint8_t crc[4];
  tx->lane_len = 0;
  tx->lane_pos = 0;
  lanes_put(tx, XG_START, 1);
  if (mp->kind == MP_CONT) {
    for (i = 0; i < 5; i++) pre_put(tx, mp, i + 1);
    lanes_put(tx, mp->smd_override >= 0 ? (uint8_t)mp->smd_override : tsn_smd_c[mp->frame_count & 3], 0);
    lanes_put(tx, mp->frag_override >= 0 ? (uint8_t)mp->frag_override
                                         : tsn_frag_code[mp->frag_count & 3], 0);
  } else {
    uint8_t smd = SMD_E;
    if (mp->kind == MP_START) smd = tsn_smd_s[mp->frame_count & 3];
    if (mp->kind == MP_VERIFY) smd = SMD_V;
    if (mp->kind == MP_RESPOND) smd = SMD_R;
    if (mp->smd_override >= 0) smd = (uint8_t)mp->smd_override;
    for (i = 0; i < 6; i++) pre_put(tx, mp, i + 1);
    lanes_put(tx, smd, 0);
  }
  tsn_put_fcs(crc, mp->crc);
  for (i = 0; i < mp->length + 4; i++) {
    if (mp->cut_at >= 0 && i == mp->cut_at) {
      lanes_put(tx, XG_ERROR, 1);
      if (mp->cut_fault) {
        while (tx->lane_len % 4) lanes_put(tx, XG_ERROR, 1);
        return;
      }
      lanes_put(tx, XG_TERM, 1);
      return;
    }
    uint8_t byte = i < mp->length ? mp->data[i] : crc[i - mp->length];
    if (i == mp->error_at)
      lanes_put(tx, byte, 1);
    else
      lanes_put(tx, byte, 0);
  }
  lanes_put(tx, XG_TERM, 1);
}

/* Start of the next mPacket at an aligned lane, with the deficit idle count */
static int tx_may_start(tsn_tx_t *tx) {
  int need = tx->ifg + tx->min_gap_extra;
  if (tx->gap >= need) {
    tx->dic -= tx->gap - need;
    if (tx->dic < 0) tx->dic = 0;
    return 1;
  }
  if (tx->gap >= need - 3 && tx->dic + (need - tx->gap) <= 3) {
    tx->dic += need - tx->gap;
    return 1;
  }
  return 0;
}

int tsn_tx_word(tsn_tx_t *tx, uint64_t *data, uint8_t *ctrl) {
  int lane, done = -1;
  uint64_t d = 0;
  uint8_t c = 0;
  if (tx->raw_pos < tx->raw_len && tx->lane_pos >= tx->lane_len && !tx->fault &&
      (tx->raw_pos > 0 || tx->gap >= tx->ifg + tx->min_gap_extra)) {
    tx_raw_word(tx, data, ctrl);
    return -1;
  }
  for (lane = 0; lane < 8; lane++) {
    uint8_t byte = XG_IDLE;
    int is_ctrl = 1;
    if (tx->lane_pos < tx->lane_len) {
      byte = tx->lane_data[tx->lane_pos];
      is_ctrl = tx->lane_ctrl[tx->lane_pos];
      tx->lane_pos++;
      if (tx->lane_pos == tx->lane_len) done = tx->pending_tag;
      if (is_ctrl && byte == XG_TERM) tx->gap = 1;
    } else if (tx->fault && (lane == 0 || lane == 4)) {
      /* fault ordered set across four lanes */
      d |= (uint64_t)XG_SEQ << (8 * lane);
      d |= (uint64_t)(tx->fault == 1 ? 1 : 2) << (8 * (lane + 3));
      c |= (uint8_t)(1u << lane);
      lane += 3;
      tx->gap = 0;
      continue;
    } else if (tx->count > 0 && tx->raw_len == 0 &&
               (lane == 4 || (lane == 0 && !tx->queue[tx->head].lane4)) && tx_may_start(tx)) {
      const tsn_txmp_t *mp = &tx->queue[tx->head];
      tx_layout(tx, mp);
      tx->pending_tag = mp->tag;
      if (mp->cut_at >= 0 && mp->cut_fault) tx->fault = mp->cut_fault;
      tx->head = (tx->head + 1) % TSN_TXQ;
      tx->count--;
      tx->sent_mpackets++;
      byte = tx->lane_data[tx->lane_pos];
      is_ctrl = 1;
      tx->lane_pos++;
    } else {
      tx->gap++;
    }
    d |= (uint64_t)byte << (8 * lane);
    if (is_ctrl) c |= (uint8_t)(1u << lane);
  }
  *data = d;
  *ctrl = c;
  return done;
}

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>
#include "svdpi.h"
#include "fl_tsn_bench.h"

#ifdef __cplusplus
extern "C" {
#endif

/* TIMING, in femtoseconds */
#define CYCLE_FS 2353000LL
#define WORD_FS 6400000LL
#define MAX_BFRAMES 65536
#define MAX_ERRORS 20

/* RANDOM */
static uint64_t rng_state = 88172645463325252ULL;

static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static int rnd_range(int lo, int hi) { return hi <= lo ? lo : lo + (int)(rnd() % (uint32_t)(hi - lo + 1)); }

/* FRAMES BUILT BY THE BENCH */
typedef struct {
  int port;
  int len;
  uint8_t *bytes;
  int model_id;  /* model frame once received good, else -1 */
  int64_t sent_cycle;
} bframe_t;

static bframe_t bframes[MAX_BFRAMES];
static int bframe_count;

/* TRAFFIC GENERATOR of one port */
typedef struct {
  int remaining;
  int min_len, max_len;
  int lens[16], len_count;  /* lengths with FCS drawn in turn, when len_count > 0 */
  uint64_t da[16];
  int da_count;
  int vlan, vid, pcp_mask;
  int pre_percent;          /* frames sent as preemptable */
  int cut_percent;          /* preemptable frames cut into fragments */
  int express_between;      /* express frames sent between two fragments */
  int rtag;
  int min_cut;              /* smallest fragment when cutting */
  int64_t start_cycle;
  int queued_limit;
  int next_len;
  int err_percent;          /* mPackets sent with an error */
} tgen_t;

/* PER-PORT BENCH STATE */
typedef struct {
  /* receive PCS */
  int64_t rx_acc;
  int64_t word_fs;
  uint64_t fifo_data[8];
  uint8_t fifo_ctrl[8];
  int fifo_head, fifo_count;
  int rx_run, rx_target;
  /* transmit PCS */
  int64_t tx_acc;
  int tx_credits, tx_run, tx_target;
  int tx_ready;
  int64_t busy_until;  /* the FIFO may hold words other than idle until then */
  /* link partner */
  tsn_tx_t ptx;
  tsn_rx_t ref;   /* reference of the core's receiver */
  tsn_rx_t chk;   /* checker of the core's transmitter */
  int frame_count;
  int respond_enable;
  int responds_sent;
  uint64_t verify_seen, respond_seen;
  tgen_t gen;
  /* checks of the core's output */
  int expect_pre;     /* -1 either, 0 every frame express, 1 preemptable classes preemptable */
  int tc_preempt;
  int add_frag;
  int deficit;
  int64_t last_frame_out;
  int pre_open;        /* a preemptable frame is in progress on the output */
  int pre_tc;
  uint64_t frag_tx_seen;
  uint64_t frag_cut;     /* continuations the core cut at a link fault */
  uint64_t express_tx_seen, pre_tx_seen;
  uint64_t tx_frames, tx_octets;
  int64_t lat_max, lat_min;
  int64_t lat_sum;
  int64_t lat_count;
  int64_t lat_first_max, lat_last_max;
  int next_order[TSN_TC][TSN_PORTS];
  int tolerate;       /* the output may cut frames: reset or link fault */
  int64_t tolerate_until;
  uint64_t cut_frames;
  int cut_unknown;    /* cut copies whose first bytes did not name the frame */
  int link_seen;      /* link state the core signals */
  int64_t wait_max;   /* express wait behind a preemptable mPacket, cycles */
  int64_t lat_class_max[TSN_TC];
  uint64_t prev_word;
  uint8_t prev_ctrl;
  int prev_taken;
  int64_t present_since;  /* rising edge from which the core shows its current word */
  int64_t start_take;     /* rising edge at which the PCS took the last /S/ word */
  int max_mpackets;
  int maybe_tc;       /* classes whose copies to this port may be dropped by quota */
  int maybe_in;       /* frames from this port may be dropped by its ingress quota */
  double ideal_free;  /* when an output at exactly the input's pace would be free */
  int64_t last_out;   /* cycle of the last frame end on this output */
  int tx_rank_next;
} port_t;

static port_t ports[TSN_PORTS];
static int64_t now;
static int errors;
static int in_reset = 1;
static int rx_run_limit = 3;
static int tx_run_limit = 3;
static int burst_mode = 1;
static int quiet_log;
static int64_t lat_window_first, lat_window_last;
static int epoch_first;
void tb_forget_pending(void);

static void bench_error(const char *fmt, int a, int b, int c) {
  errors++;
  if (errors <= MAX_ERRORS) {
    printf("ERROR cycle %lld: ", (long long)now);
    printf(fmt, a, b, c);
    printf("\n");
  }
}

/* CALLBACKS OF THE REFERENCE RECEIVER */
static void ref_frame(void *owner, int port, const uint8_t *frame, int len, int pre, int mpackets,
                      int64_t first, int64_t last) {
  tsn_frame_t *f;
  int tag = tsn_frame_tag(frame, len);
  (void)owner;
  (void)mpackets;
  (void)first;
  f = mdl_commit(port, frame, len, pre, last);
  if (!f) {
    bench_error("model frame table full", 0, 0, 0);
    return;
  }
  if (tag >= 0 && tag < bframe_count) bframes[tag].model_id = f->id;
  int p;
  for (p = 0; p < TSN_PORTS; p++)
    if (((f->mask >> p) & 1) && ((ports[p].maybe_tc >> f->tc) & 1)) f->maybe |= 1 << p;
  if (ports[port].maybe_in) f->maybe_cell = 1;

  /* the same copy on an output paced like the input, gap and preamble included */
  for (p = 0; p < TSN_PORTS; p++) {
    if (!((f->mask >> p) & 1)) continue;
    int bytes = (f->out_len[p] < 60 ? 60 : f->out_len[p]) + 4 + 8 + 12 + ports[port].ptx.min_gap_extra;
    double start = (double)f->rx_cycle > ports[p].ideal_free ? (double)f->rx_cycle : ports[p].ideal_free;
    f->ideal[p] = start;
    ports[p].ideal_free = start + bytes * 0.8 / 2.353;
  }
}

static int trace_drops = -1;

static void ref_drop(void *owner, int port, int reason, int alt) {
  (void)owner;
  (void)alt;
  if (trace_drops < 0) trace_drops = getenv("TB_TRACE_DROPS") != 0;
  if (trace_drops)
    printf("trace: port %d receive drop %d at cycle %lld, mPacket of %d bytes, %d in reassembly\n",
           port, reason, (long long)now, ports[port].ref.length, ports[port].ref.asm_len);
}

/* GATES, as the tests install them */
typedef struct {
  int check;
  int64_t base, cycle;
  int count;
  int states[256];
  int64_t interval[256];
  uint64_t late;
  int64_t hold_from, hold_to;  /* held part of each cycle, no preemptable byte inside */
  uint64_t held_bytes;
} gate_t;

static gate_t gates[TSN_PORTS];

/* Network time of a rising edge, as the bench drives i_time_ns */
static int64_t edge_ns(int64_t cycle) { return cycle * 2353 / 1000; }

/* Whether class tc is open at t, and until when */
static int gate_open(const gate_t *g, int tc, int64_t t, int64_t *close) {
  int64_t start, at;
  int k, open, laps;
  if (t < g->base || g->cycle <= 0) {
    *close = t + 1000000000LL;
    return 1;
  }
  start = g->base + (t - g->base) / g->cycle * g->cycle;
  at = start;
  open = -1;
  for (laps = 0; laps < 3; laps++) {
    int64_t cycle_end = start + g->cycle;
    for (k = 0; k < g->count && at < cycle_end; k++) {
      int64_t end = at + g->interval[k];
      if (k == g->count - 1 || end > cycle_end) end = cycle_end;
      int is_open = (g->states[k] >> tc) & 1;
      if (open < 0) {
        if (t < end) {
          if (!is_open) return 0;
          open = 1;
        }
      } else if (!is_open) {
        *close = at;
        return 1;
      }
      at = end;
    }
    start = cycle_end;
    at = start;
  }
  *close = at;
  return open == 1;
}

void tb_gate_list(int port, long long base, long long cycle_ns, int count, int check) {
  gates[port].base = base;
  gates[port].cycle = cycle_ns;
  gates[port].count = count;
  gates[port].check = check;
}

void tb_gate_entry(int port, int index, int states, long long interval) {
  gates[port].states[index & 255] = states;
  gates[port].interval[index & 255] = interval;
}

long long tb_gate_late(int port) { return (long long)gates[port].late; }

void tb_gate_hold(int port, long long from, long long to) {
  gates[port].hold_from = from;
  gates[port].hold_to = to;
}

/* Whether [t0, t1] meets the held part of a cycle */
static int gate_in_hold(const gate_t *g, int64_t t0, int64_t t1) {
  int64_t k;
  if (g->hold_to <= g->hold_from || g->cycle <= 0 || t1 < g->base) return 0;
  for (k = (t0 - g->base) / g->cycle - 1; k <= (t1 - g->base) / g->cycle; k++) {
    int64_t a = g->base + k * g->cycle + g->hold_from, b = g->base + k * g->cycle + g->hold_to;
    if (t0 < b && t1 >= a) return 1;
  }
  return 0;
}

/* CALLBACKS OF THE OUTPUT CHECKER */
static void out_frame(void *owner, int port, const uint8_t *frame, int len, int pre, int mpackets,
                      int64_t first, int64_t last) {
  port_t *pt = &ports[port];
  uint8_t expect[TSN_MAX_BYTES];
  int tag = tsn_frame_tag(frame, len), i;
  (void)owner;
  pt->tx_frames++;
  pt->tx_octets += (uint64_t)len + 4;
  if (pre)
    pt->pre_tx_seen++;
  else
    pt->express_tx_seen++;
  if (tag < 0 || tag >= bframe_count || bframes[tag].model_id < 0) {
    bench_error("port %d sent a frame the bench never delivered good (tag %d, %d bytes)", port,
                tag, len);
    return;
  }
  tsn_frame_t *f = mdl_frame(bframes[tag].model_id);
  if (f->id < epoch_first) {
    bench_error("port %d sent frame %d, received before the last reset", port, tag, 0);
    return;
  }
  if (!((f->mask >> port) & 1)) {
    bench_error("port %d sent frame %d, which the model does not send there (reason %d)", port,
                tag, f->reason);
    return;
  }
  if ((f->delivered >> port) & 1) {
    bench_error("port %d sent frame %d twice", port, tag, 0);
    return;
  }
  f->delivered |= 1 << port;
  f->tx_first[port] = first;
  f->tx_last[port] = last;
  f->tx_rank[port] = pt->tx_rank_next++;
  f->tx_mpackets[port] = mpackets;
  f->tx_pre[port] = pre;
  int n = mdl_copy_bytes(f, port, expect);
  if (n != len) {
    bench_error("port %d frame %d: %d bytes sent", port, tag, len);
    printf("  expected %d bytes\n", n);
    return;
  }
  for (i = 0; i < n; i++)
    if (expect[i] != frame[i]) {
      bench_error("port %d frame %d: byte %d differs", port, tag, i);
      printf("  expected 0x%02x, sent 0x%02x\n", expect[i], frame[i]);
      return;
    }

  /* order within class and ingress port */
  int *next = &pt->next_order[f->tc][f->port];
  if (f->order[port] > *next) {
    /* the frames skipped must be ones the test allowed to miss */
    int k, missing = 0;
    for (k = epoch_first; k < mdl_frames(); k++) {
      tsn_frame_t *g = mdl_frame(k);
      if (g->port != f->port || g->tc != f->tc || !((g->mask >> port) & 1)) continue;
      if (g->order[port] < *next || g->order[port] >= f->order[port]) continue;
      if (!g->maybe_cell && !(((g->maybe | g->cut) >> port) & 1) && pt->cut_unknown > 0) {
        pt->cut_unknown--;
        g->cut |= 1 << port;
        continue;
      }
      if (!g->maybe_cell && !(((g->maybe | g->cut) >> port) & 1)) {
        if (errors < MAX_ERRORS)
          printf("  frame %d (%s, received at %lld) still owed, frame %d (%s, received at %lld) "
                 "sent\n", g->id, g->pre ? "preemptable" : "express", (long long)g->rx_cycle,
                 f->id, f->pre ? "preemptable" : "express", (long long)f->rx_cycle);
        missing++;
      }
    }
    if (missing)
      bench_error("port %d frame %d: %d earlier frames of its class and ingress port missing",
                  port, tag, missing);
  } else if (f->order[port] < *next) {
    bench_error("port %d frame %d out of order", port, tag, 0);
  }
  *next = f->order[port] + 1;

  /* format */
  int want_pre = ((pt->tc_preempt >> f->tc) & 1) && pt->expect_pre == 1;
  if (pt->expect_pre >= 0 && pre != want_pre)
    bench_error("port %d frame %d of class %d sent with the wrong SMD", port, tag, f->tc);
  if (!pre && mpackets != 1) bench_error("port %d express frame %d preempted", port, tag, 0);

  /* the gate of the class is open from the /S/ take to the /T/ take */
  if (gates[port].check && mpackets == 1) {
    int64_t close, t0 = edge_ns(pt->start_take), t1 = edge_ns(now);
    if (!gate_open(&gates[port], f->tc, t0, &close))
      bench_error("port %d frame %d of class %d started at a closed gate", port, tag, f->tc);
    else if (t1 > close) {
      gates[port].late++;
      bench_error("port %d frame %d of class %d ended after its gate closed", port, tag, f->tc);
    }
  }

  /* latency from the last receive word to the first transmit word */
  int64_t lat = first - f->rx_cycle;
  if (pt->lat_count == 0 || lat > pt->lat_max) pt->lat_max = lat;
  if (pt->lat_count == 0 || lat < pt->lat_min) pt->lat_min = lat;
  pt->lat_sum += lat;
  pt->lat_count++;
  if (lat > pt->lat_class_max[f->tc]) pt->lat_class_max[f->tc] = lat;
  if (mpackets > pt->max_mpackets) pt->max_mpackets = mpackets;
  /* lag behind the output paced like the input */
  int64_t lag = first - (int64_t)f->ideal[port];
  if (f->rx_cycle < lat_window_first && lag > pt->lat_first_max) pt->lat_first_max = lag;
  if (f->rx_cycle >= lat_window_last && lag > pt->lat_last_max) pt->lat_last_max = lag;
  pt->last_out = now;
}

static void out_drop(void *owner, int port, int reason, int alt) {
  port_t *pt = &ports[port];
  (void)owner;
  if (pt->tolerate || now <= pt->tolerate_until) {
    /* the frame the core cut on its output, from its first bytes */
    int tags[2], k;
    tags[0] = tsn_frame_tag(pt->chk.bytes + 7, pt->chk.length > 7 ? pt->chk.length - 7 : 0);
    tags[1] = tsn_frame_tag(pt->chk.frame, pt->chk.asm_len);
    int named = 0;
    for (k = 0; k < 2; k++) {
      int tag = tags[k];
      if (tag < 0 || tag >= bframe_count || bframes[tag].model_id < 0) continue;
      tsn_frame_t *f = mdl_frame(bframes[tag].model_id);
      if (((f->mask & ~f->delivered & ~f->cut) >> port) & 1) {
        f->cut |= 1 << port;
        named++;
      }
    }
    /* cut before its tag: the copy is found later as the one missing */
    if (!named && pt->chk.length > 7) pt->cut_unknown++;
    pt->cut_frames++;
    return;
  }
  bench_error("port %d sent a frame its link partner drops, reason %d or %d", port, reason, alt);
}

static void out_mpacket(void *owner, int port, const tsn_mpacket_t *mp) {
  port_t *pt = &ports[port];
  (void)owner;
  if (mp->start_lane != 0 && mp->start_lane != 4)
    bench_error("port %d started an mPacket in lane %d", port, mp->start_lane, 0);
  if (mp->gap >= 0) {
    if (mp->gap < 9) bench_error("port %d sent a gap of %d bytes", port, mp->gap, 0);
    pt->deficit += 12 - mp->gap;
    if (pt->deficit < 0) pt->deficit = 0;
    if (pt->deficit > 3)
      bench_error("port %d gaps fall short of the deficit idle count (%d)", port, pt->deficit, 0);
  } else {
    pt->deficit = 0;
  }
  if (mp->aborted || mp->dropped || mp->kind == MP_BAD) {
    if (!pt->tolerate && now > pt->tolerate_until)
      bench_error("port %d sent a bad mPacket (kind %d)", port, mp->kind, 0);
    if (mp->kind == MP_CONT) pt->frag_cut++;
    pt->pre_open = 0;
    return;
  }
  if (mp->kind == MP_VERIFY) {
    pt->verify_seen++;
    if (pt->respond_enable) {
      tsn_txmp_t *r = tsn_tx_push(&pt->ptx);
      if (r) {
        r->kind = MP_RESPOND;
        r->length = 60;
        memset(r->data, 0, 60);
        r->crc = tsn_fcs(r->data, 60) ^ 0xFFFF0000u;
        pt->responds_sent++;
      }
    }
    return;
  }
  if (mp->kind == MP_RESPOND) {
    pt->respond_seen++;
    return;
  }
  if (mp->kind == MP_CONT) pt->frag_tx_seen++;

  if ((mp->kind == MP_START || mp->kind == MP_CONT) && gates[port].check &&
      gate_in_hold(&gates[port], edge_ns(pt->start_take), edge_ns(now))) {
    gates[port].held_bytes += (uint64_t)mp->data_len;
    bench_error("port %d sent a preemptable mPacket of %d bytes in the held interval", port,
                mp->data_len, 0);
  }

  /* fragment points of the core's transmitter */
  if ((mp->kind == MP_START || mp->kind == MP_CONT) && !mp->final) {
    int end = mp->frame_offset + mp->data_len;
    int least = 64 * (1 + pt->add_frag) - 4;
    if (end % 8) bench_error("port %d ended a fragment at frame byte %d", port, end, 0);
    if (mp->data_len < least)
      bench_error("port %d sent a fragment of %d frame bytes, addFragSize %d", port, mp->data_len,
                  pt->add_frag);
    if (pt->expect_pre == 0)
      bench_error("port %d preempted a frame with preemption not active", port, 0, 0);
    pt->pre_open = 1;
  }
  if (mp->kind == MP_CONT && mp->final && mp->data_len < 60)
    bench_error("port %d sent a final fragment of %d frame bytes", port, mp->data_len, 0);
  if (mp->final && mp->kind != MP_EXPRESS) pt->pre_open = 0;
}

/* SETUP */
static void port_setup(int p) {
  port_t *pt = &ports[p];
  memset(pt, 0, sizeof(*pt));
  pt->word_fs = WORD_FS;
  pt->rx_target = 1;
  pt->tx_target = 1;
  tsn_tx_init(&pt->ptx, p);
  tsn_rx_init(&pt->ref, p);
  tsn_rx_init(&pt->chk, p);
  pt->ref.on_frame = ref_frame;
  pt->ref.on_drop = ref_drop;
  pt->chk.on_frame = out_frame;
  pt->chk.on_drop = out_drop;
  pt->chk.on_mpacket = out_mpacket;
  pt->respond_enable = 1;
  pt->expect_pre = 0;
}

void tb_init(int seed) {
  int p, i;
  rng_state = 88172645463325252ULL ^ ((uint64_t)(uint32_t)seed * 0x9E3779B97F4A7C15ULL);
  for (i = 0; i < 8; i++) rnd();
  for (i = 0; i < bframe_count; i++) free(bframes[i].bytes);
  bframe_count = 0;
  errors = 0;
  epoch_first = 0;
  mdl_init();
  for (p = 0; p < TSN_PORTS; p++) port_setup(p);
  lat_window_first = 0;
  lat_window_last = 1LL << 60;
  memset(gates, 0, sizeof(gates));
}

int tb_errors(void) { return errors; }
void tb_error_count(int n) { errors += n; }
void tb_quiet_log(int on) { quiet_log = on; }

/* Bench clock and PCS rates */
void tb_pcs(int burst, int rx_limit, int tx_limit) {
  burst_mode = burst;
  rx_run_limit = rx_limit;
  tx_run_limit = tx_limit;
}

void tb_pcs_ppm(int port, int ppm) { ports[port].word_fs = WORD_FS + WORD_FS * ppm / 1000000; }

/* FRAME BUILDING */
int tb_frame(int port, int len_fcs, long long da, long long sa, int vlan, int pcp, int vid,
             int rtag, int seq) {
  bframe_t *b;
  int len = len_fcs - 4;
  if (bframe_count >= MAX_BFRAMES) {
    bench_error("bench frame table full", 0, 0, 0);
    return 0;
  }
  if (len < 20) len = 20;
  b = &bframes[bframe_count];
  b->port = port;
  b->len = len;
  b->model_id = -1;
  b->bytes = (uint8_t *)malloc((size_t)len + 8);
  tsn_build_frame(b->bytes, len, (uint64_t)da & 0xFFFFFFFFFFFFULL, (uint64_t)sa & 0xFFFFFFFFFFFFULL,
                  vlan, pcp, vid, rtag, seq, bframe_count, (uint32_t)bframe_count + 7u);
  return bframe_count++;
}

/* A byte of the frame, for tests that place a value (the /E/ test) */
void tb_frame_byte(int handle, int at, int value) {
  if (handle >= 0 && handle < bframe_count && at < bframes[handle].len)
    bframes[handle].bytes[at] = (uint8_t)value;
}

int tb_frame_len(int handle) { return bframes[handle].len; }

/* Model id of a frame, -1 while it has not been received good */
int tb_frame_model(int handle) { return bframes[handle].model_id; }

/* Fate the model gave a frame: reason, and the mask of its copies */
int tb_frame_reason(int handle) {
  tsn_frame_t *f = mdl_frame(bframes[handle].model_id);
  return f ? f->reason : -1;
}

int tb_frame_mask(int handle) {
  tsn_frame_t *f = mdl_frame(bframes[handle].model_id);
  return f ? f->mask : 0;
}

int tb_frame_delivered(int handle) {
  tsn_frame_t *f = mdl_frame(bframes[handle].model_id);
  return f ? f->delivered : 0;
}

/* MPACKETS OF THE LINK PARTNER */
static tsn_txmp_t *last_mp[TSN_PORTS];

static tsn_txmp_t *queue_mp(int port, int kind) {
  tsn_txmp_t *mp = tsn_tx_push(&ports[port].ptx);
  if (!mp) {
    bench_error("link partner queue of port %d full", port, 0, 0);
    return 0;
  }
  mp->kind = kind;
  last_mp[port] = mp;
  return mp;
}

int tb_queue_free(int port) { return tsn_tx_free(&ports[port].ptx); }

void tb_send_express(int port, int handle) {
  bframe_t *b = &bframes[handle];
  tsn_txmp_t *mp = queue_mp(port, MP_EXPRESS);
  if (!mp) return;
  mp->final = 1;
  mp->length = b->len;
  memcpy(mp->data, b->bytes, (size_t)b->len);
  mp->crc = tsn_fcs(b->bytes, b->len);
  mp->tag = handle;
  b->sent_cycle = now;
}

/* One mPacket of a preemptable frame: frame bytes from..to, a start when from is 0 */
void tb_send_fragment(int port, int handle, int from, int to) {
  bframe_t *b = &bframes[handle];
  port_t *pt = &ports[port];
  tsn_txmp_t *mp = queue_mp(port, from == 0 ? MP_START : MP_CONT);
  static int frag_next[TSN_PORTS];
  if (!mp) return;
  if (to > b->len) to = b->len;
  if (from == 0) {
    pt->frame_count = (pt->frame_count + 1) & 3;
    frag_next[port] = 0;
  } else {
    mp->frag_count = frag_next[port];
    frag_next[port] = (frag_next[port] + 1) & 3;
  }
  mp->frame_count = pt->frame_count;
  mp->length = to - from;
  memcpy(mp->data, b->bytes + from, (size_t)(to - from));
  mp->final = to == b->len;
  mp->crc = mp->final ? tsn_fcs(b->bytes, b->len) : tsn_fcs(mp->data, mp->length) ^ 0xFFFF0000u;
  mp->tag = handle;
  b->sent_cycle = now;
}

void tb_send_verify(int port, int respond) {
  tsn_txmp_t *mp = queue_mp(port, respond ? MP_RESPOND : MP_VERIFY);
  if (!mp) return;
  mp->length = 60;
  memset(mp->data, 0, 60);
  mp->crc = tsn_fcs(mp->data, 60) ^ 0xFFFF0000u;
}

void tb_inject(int port, int kind, int param) {
  tsn_txmp_t *mp = last_mp[port];
  if (!mp) return;
  switch (kind) {
    case INJ_FCS: mp->crc ^= 0x00000100u; break;
    case INJ_XGMII: mp->error_at = param; break;
    case INJ_SMD: mp->smd_override = param; break;
    case INJ_FRAG_CODE: mp->frag_override = param; break;
    case INJ_CUT: mp->cut_at = param; break;
    case INJ_CUT_FAULT:
      mp->cut_at = param;
      mp->cut_fault = 1;
      break;
    case INJ_FRAME_COUNT: mp->frame_count = (mp->frame_count + param) & 3; break;
    case INJ_FRAG_COUNT: mp->frag_count = (mp->frag_count + param) & 3; break;
    case INJ_PREAMBLE:
      mp->pre_ctrl_at = param & 7;
      mp->pre_ctrl = (param >> 8) & 0xFF;
      break;
    case INJ_LANE4: mp->lane4 = 1; break;
  }
}

/* RAW XGMII LANES OF THE LINK PARTNER */
void tb_raw(int port, int value, int ctrl) {
  if (!tsn_tx_raw(&ports[port].ptx, (uint8_t)value, ctrl))
    bench_error("raw lanes of port %d full", port, 0, 0);
}

void tb_raw_idle(int port, int lane) { tsn_tx_raw_idle(&ports[port].ptx, lane); }

int tb_raw_lane(int port) { return tsn_tx_raw_lane(&ports[port].ptx); }

/* Bytes from..to of a frame followed by its FCS, to < 0 for all of them */
void tb_raw_frame(int port, int handle, int from, int to) {
  bframe_t *b = &bframes[handle];
  uint8_t fcs[4];
  int i;
  tsn_put_fcs(fcs, tsn_fcs(b->bytes, b->len));
  if (to < 0 || to > b->len + 4) to = b->len + 4;
  for (i = from; i < to; i++) tb_raw(port, i < b->len ? b->bytes[i] : fcs[i - b->len], 0);
  b->sent_cycle = now;
}

/* Fault ordered sets from the link partner: 0 none, 1 local, 2 remote */
void tb_fault(int port, int mode) { ports[port].ptx.fault = mode; }

void tb_respond_enable(int port, int on) { ports[port].respond_enable = on; }

/* What the output checker expects of a port */
void tb_expect_mm(int port, int expect_pre, int tc_preempt, int add_frag) {
  ports[port].expect_pre = expect_pre;
  ports[port].tc_preempt = tc_preempt;
  ports[port].add_frag = add_frag;
}

void tb_tolerate(int port, int on, int cycles) {
  ports[port].tolerate = on;
  ports[port].tolerate_until = now + cycles;
}

void tb_pmac(int port, int on) { ports[port].ref.pmac_enable = on; }

/* Copies of these classes to the port may be dropped by its quota */
void tb_maybe_classes(int port, int mask) { ports[port].maybe_tc = mask; }

void tb_maybe_ingress(int port, int on) { ports[port].maybe_in = on; }

/* Frames of a port that may be dropped for want of cells and were: none of their copies left */
long long tb_no_cell(int port) {
  int i;
  long long n = 0;
  for (i = epoch_first; i < mdl_frames(); i++) {
    tsn_frame_t *f = mdl_frame(i);
    if (f->port == port && f->maybe_cell && f->mask && !f->delivered) n++;
  }
  return n;
}

/* Copies the output cut at a link fault and never sent again */
long long tb_cut(int port) {
  int i;
  long long n = 0;
  for (i = epoch_first; i < mdl_frames(); i++) {
    tsn_frame_t *f = mdl_frame(i);
    if (((f->mask & f->cut & ~f->delivered) >> port) & 1) n++;
  }
  return n;
}

/* Extra gap after every mPacket of a link partner, bytes */
void tb_gap_extra(int port, int bytes) { ports[port].ptx.min_gap_extra = bytes; }

/* Copies the model allowed to miss at a port that did miss */
long long tb_missed(int port) {
  int i;
  long long n = 0;
  for (i = epoch_first; i < mdl_frames(); i++) {
    tsn_frame_t *f = mdl_frame(i);
    if (((f->mask & f->maybe & ~f->cut & ~f->delivered) >> port) & 1) n++;
  }
  return n;
}

/* TRAFFIC GENERATOR */
void tb_gen(int port, int count, int min_len, int max_len, int vlan, int vid, int pcp_mask,
            int pre_percent, int cut_percent) {
  tgen_t *g = &ports[port].gen;
  g->remaining = count;
  g->min_len = min_len;
  g->max_len = max_len;
  g->vlan = vlan;
  g->vid = vid;
  g->pcp_mask = pcp_mask ? pcp_mask : 1;
  g->pre_percent = pre_percent;
  g->cut_percent = cut_percent;
  g->queued_limit = 3;
  g->min_cut = 1;
  g->start_cycle = now;
}

void tb_gen_da(int port, int index, long long da) {
  tgen_t *g = &ports[port].gen;
  if (index >= 16) return;
  g->da[index] = (uint64_t)da;
  if (index >= g->da_count) g->da_count = index + 1;
}

void tb_gen_lens(int port, int index, int len_fcs) {
  tgen_t *g = &ports[port].gen;
  if (index >= 16) return;
  g->lens[index] = len_fcs;
  if (index >= g->len_count) g->len_count = index + 1;
}

void tb_gen_options(int port, int express_between, int min_cut, int rtag, int start_cycle) {
  tgen_t *g = &ports[port].gen;
  g->express_between = express_between;
  g->min_cut = min_cut < 1 ? 1 : min_cut;
  g->rtag = rtag;
  g->start_cycle = start_cycle;
}

int tb_gen_left(int port) { return ports[port].gen.remaining; }

void tb_gen_errors(int port, int percent) { ports[port].gen.err_percent = percent; }

static void gen_error(int port) {
  tsn_txmp_t *mp = last_mp[port];
  tgen_t *g = &ports[port].gen;
  if (!mp || (int)(rnd() % 100) >= g->err_percent) return;
  switch (rnd() % 4) {
    case 0: tb_inject(port, INJ_FCS, 0); break;
    case 1: tb_inject(port, INJ_CUT, rnd_range(0, mp->length)); break;
    case 2: tb_inject(port, INJ_SMD, 0x33); break;
    default: tb_inject(port, INJ_FRAG_COUNT, 1); break;
  }
}

static int gen_frame(int port, int express_only) {
  tgen_t *g = &ports[port].gen;
  int len, pcp, handle;
  if (g->len_count) {
    len = g->lens[g->next_len % g->len_count];
    g->next_len++;
  } else {
    len = rnd_range(g->min_len, g->max_len);
  }
  do pcp = rnd_range(0, 7);
  while (!((g->pcp_mask >> pcp) & 1));
  uint64_t da = g->da_count ? g->da[rnd() % (uint32_t)g->da_count] : 0x020000000001ULL;
  handle = tb_frame(port, len, (long long)da, 0x020000000000LL | (port << 8) | 0x10, g->vlan, pcp,
                    g->vid, g->rtag, (int)(rnd() & 0xFFFF));
  (void)express_only;
  g->remaining--;
  return handle;
}

static void gen_step(int port) {
  port_t *pt = &ports[port];
  tgen_t *g = &pt->gen;
  if (g->remaining <= 0 || now < g->start_cycle) return;
  if (TSN_TXQ - tsn_tx_free(&pt->ptx) >= g->queued_limit) return;
  int handle = gen_frame(port, 0);
  if ((int)(rnd() % 100) >= g->pre_percent) {
    tb_send_express(port, handle);
    gen_error(port);
    return;
  }
  int len = bframes[handle].len;
  if ((int)(rnd() % 100) >= g->cut_percent || len < 2 * g->min_cut) {
    tb_send_fragment(port, handle, 0, len);
    gen_error(port);
    return;
  }
  /* cut into two to four fragments with express frames between */
  int pieces = rnd_range(2, 4), from = 0, k;
  for (k = 0; k < pieces; k++) {
    int left = len - from;
    int to = len;
    if (k < pieces - 1 && left >= 2 * g->min_cut) to = from + rnd_range(g->min_cut, left - g->min_cut);
    /* cuts of legal size also fall on 8-byte boundaries of the frame */
    if (g->min_cut >= 8 && to < len) to -= to % 8;
    if (to <= from) to = len;
    tb_send_fragment(port, handle, from, to);
    gen_error(port);
    from = to;
    if (from >= len) break;
    int e;
    for (e = 0; e < g->express_between && g->remaining > 0; e++) {
      int x = gen_frame(port, 1);
      tb_send_express(port, x);
    }
  }
}

/* PER CYCLE */
static void pcs_rx_step(int p, int rst_n, int *valid, uint64_t *data, uint8_t *ctrl) {
  port_t *pt = &ports[p];
  *valid = 0;
  *data = 0x0707070707070707ULL;
  *ctrl = 0xFF;
  pt->rx_acc += CYCLE_FS;
  if (pt->rx_acc >= pt->word_fs) {
    pt->rx_acc -= pt->word_fs;
    int slot = (pt->fifo_head + pt->fifo_count) % 8;
    if (pt->fifo_count < 8) {
      tsn_tx_word(&pt->ptx, &pt->fifo_data[slot], &pt->fifo_ctrl[slot]);
      if (pt->fifo_ctrl[slot] != 0xFF || pt->fifo_data[slot] != 0x0707070707070707ULL)
        pt->busy_until = now + 32;
      pt->fifo_count++;
    } else {
      bench_error("receive PCS FIFO of port %d overflowed", p, 0, 0);
    }
  }
  if (pt->fifo_count > 0 && pt->rx_run < rx_run_limit && pt->fifo_count >= pt->rx_target) {
    *valid = 1;
    *data = pt->fifo_data[pt->fifo_head];
    *ctrl = pt->fifo_ctrl[pt->fifo_head];
    pt->fifo_head = (pt->fifo_head + 1) % 8;
    pt->fifo_count--;
    pt->rx_run++;
    if (pt->fifo_count == 0) pt->rx_target = burst_mode ? rnd_range(1, 3) : 1;
    if (pt->rx_target > rx_run_limit) pt->rx_target = rx_run_limit;
    if (rst_n) tsn_rx_word(&pt->ref, *data, *ctrl, now + 1);
  } else {
    pt->rx_run = 0;
  }
}

static int pcs_tx_step(int p) {
  port_t *pt = &ports[p];
  pt->tx_acc += CYCLE_FS;
  if (pt->tx_acc >= pt->word_fs) {
    pt->tx_acc -= pt->word_fs;
    pt->tx_credits++;
  }
  if (pt->tx_credits > 0 && pt->tx_run < tx_run_limit && pt->tx_credits >= pt->tx_target) {
    pt->tx_credits--;
    pt->tx_run++;
    if (pt->tx_credits == 0) pt->tx_target = burst_mode ? rnd_range(1, 3) : 1;
    if (pt->tx_target > tx_run_limit) pt->tx_target = tx_run_limit;
    return 1;
  }
  pt->tx_run = 0;
  return 0;
}

static uint64_t vec64(const svBitVecVal *v, int index) {
  return (uint64_t)v[2 * index] | ((uint64_t)v[2 * index + 1] << 32);
}

/* Called at every falling edge: the words of the last rising edge in, the next inputs out */
void tb_cycle(long long cycle, int rst_n, int tx_taken, const svBitVecVal *tx_data,
              long long tx_ctrl, int *rx_valid, svBitVecVal *rx_data, long long *rx_ctrl,
              int *tx_ready) {
  int p;
  int valid_mask = 0, ready_mask = 0;
  uint64_t ctrl_all = 0;
  now = cycle;

  if (!rst_n) {
    if (!in_reset)
      for (p = 0; p < TSN_PORTS; p++) tsn_rx_reset(&ports[p].chk, 0);
    in_reset = 1;
  } else if (in_reset) {
    in_reset = 0;
    for (p = 0; p < TSN_PORTS; p++) {
      tsn_rx_reset(&ports[p].ref, 1);
      tsn_rx_reset(&ports[p].chk, 0);
    }
  }

  for (p = 0; p < TSN_PORTS; p++) {
    port_t *pt = &ports[p];
    /* transmit word the PCS took at the last edge, timed from when the core showed it */
    uint64_t shown = vec64(tx_data, p);
    uint8_t shown_ctrl = (uint8_t)((uint64_t)tx_ctrl >> (8 * p));
    if (pt->prev_taken || shown != pt->prev_word || shown_ctrl != pt->prev_ctrl)
      pt->present_since = cycle - 1;
    pt->prev_word = shown;
    pt->prev_ctrl = shown_ctrl;
    pt->prev_taken = (tx_taken >> p) & 1;
    if ((tx_taken >> p) & 1) {
      if (((shown_ctrl & 1) && (uint8_t)shown == XG_START) ||
          ((shown_ctrl & 0x10) && (uint8_t)(shown >> 32) == XG_START))
        pt->start_take = cycle;
      tsn_rx_word(&pt->chk, shown, shown_ctrl, pt->present_since);
      if (pt->chk.link != pt->link_seen) pt->link_seen = pt->chk.link;
    }

    gen_step(p);

    int valid;
    uint64_t d;
    uint8_t c;
    pcs_rx_step(p, rst_n, &valid, &d, &c);
    if (valid) valid_mask |= 1 << p;
    rx_data[2 * p] = (svBitVecVal)d;
    rx_data[2 * p + 1] = (svBitVecVal)(d >> 32);
    ctrl_all |= (uint64_t)c << (8 * p);

    if (pcs_tx_step(p)) ready_mask |= 1 << p;
  }
  *rx_valid = valid_mask;
  *rx_ctrl = (long long)ctrl_all;
  *tx_ready = ready_mask;
}


/* MODEL CONFIGURATION, as the tests program the core */
enum { PF_ENABLE, PF_DEFAULT_VID, PF_DEFAULT_PCP, PF_PCP_TC, PF_TC_PREEMPT, PF_MAX_SDU,
       PF_IN_QUOTA, PF_OUT_QUOTA };

void tb_mdl_port(int port, int field, int index, int value) {
  tsn_port_cfg_t *c = mdl_port(port);
  switch (field) {
    case PF_ENABLE: c->enable = value; break;
    case PF_DEFAULT_VID: c->default_vid = value; break;
    case PF_DEFAULT_PCP: c->default_pcp = value; break;
    case PF_PCP_TC: c->pcp_tc[index & 7] = value; break;
    case PF_TC_PREEMPT: c->tc_preempt = value; break;
    case PF_MAX_SDU: c->max_sdu[index & 7] = value; break;
    case PF_IN_QUOTA: c->in_quota = value; break;
    case PF_OUT_QUOTA: c->out_quota[index & 7] = value; break;
  }
}

void tb_mdl_vlan(int vid, int members, int flood) { mdl_vlan(vid, members, flood); }

int tb_mdl_fdb_insert(int vid, long long da, int mask, int stream_valid, int stream) {
  return mdl_fdb_insert(vid, (uint64_t)da & 0xFFFFFFFFFFFFULL, mask, stream_valid, stream, 0);
}

int tb_mdl_fdb_delete(int vid, long long da) {
  return mdl_fdb_delete(vid, (uint64_t)da & 0xFFFFFFFFFFFFULL);
}

int tb_mdl_bucket(int vid, long long da) { return mdl_bucket(vid, (uint64_t)da & 0xFFFFFFFFFFFFULL); }

void tb_mdl_stream(int handle, int seqgen_valid, int seqgen, int rcvy_valid, int rcvy,
                   int actions) {
  tsn_stream_cfg_t *s = mdl_stream(handle);
  int p;
  s->seqgen_valid = seqgen_valid;
  s->seqgen = seqgen;
  s->rcvy_valid = rcvy_valid;
  s->rcvy = rcvy;
  for (p = 0; p < TSN_PORTS; p++) s->action[p] = (actions >> (2 * p)) & 3;
}

void tb_mdl_seqgen(int index, int next) { mdl_seqgen(index)->next = next & 0xFFFF; }

void tb_mdl_rcvy(int index, int match, int history, int take_no_seq) {
  tsn_rcvy_t *r = mdl_rcvy(index);
  memset(r, 0, sizeof(*r));
  r->match = match;
  r->history = history;
  r->take_no_seq = take_no_seq;
  r->take_any = 1;
}

long long tb_mdl_rcvy_counter(int index, int counter) {
  return (long long)mdl_rcvy(index)->counters[counter & 7];
}

/* Same bytes for the core and the model after a reset of the core */
void tb_mdl_reset(void) {
  int p;
  tb_forget_pending();
  mdl_reset_tables();
  epoch_first = mdl_frames();
  for (p = 0; p < TSN_PORTS; p++) {
    tsn_rx_t *rx = &ports[p].ref;
    rx->rx_frames = rx->rx_octets = 0;
    memset(rx->drops, 0, sizeof(rx->drops));
    memset(rx->mm, 0, sizeof(rx->mm));
    rx->drops_alt = 0;
    ports[p].frag_tx_seen = 0;
    ports[p].frag_cut = 0;
    ports[p].tx_frames = ports[p].tx_octets = 0;
    memset(ports[p].next_order, 0, sizeof(ports[p].next_order));
  }
}

/* STATUS FOR THE TESTS */
/* Every partner has sent all it queued and generated */
int tb_sent_all(void) {
  int p;
  for (p = 0; p < TSN_PORTS; p++) {
    if (ports[p].gen.remaining > 0) return 0;
    if (!tsn_tx_idle(&ports[p].ptx) || now <= ports[p].busy_until) return 0;
  }
  return 1;
}

/* Copies the model expects that no output has sent yet */
int tb_pending(void) {
  int i, p, n = 0, owed[TSN_PORTS] = {0};
  for (i = 0; i < mdl_frames(); i++) {
    tsn_frame_t *f = mdl_frame(i);
    for (p = 0; p < TSN_PORTS; p++)
      if (!f->maybe_cell && ((f->mask & ~f->delivered & ~f->maybe & ~f->cut) >> p) & 1) owed[p]++;
  }
  for (p = 0; p < TSN_PORTS; p++) n += owed[p] > ports[p].cut_unknown ? owed[p] - ports[p].cut_unknown : 0;
  return n;
}

/* Reports every missing copy, returns their number */
int tb_final_check(void) {
  int i, p, n = 0;
  for (i = 0; i < mdl_frames(); i++) {
    tsn_frame_t *f = mdl_frame(i);
    for (p = 0; p < TSN_PORTS; p++)
      if (!f->maybe_cell && ((f->mask & ~f->delivered & ~f->maybe & ~f->cut) >> p) & 1 &&
          ports[p].cut_unknown > 0) {
        ports[p].cut_unknown--;
        f->cut |= 1 << p;
      }
    for (p = 0; p < TSN_PORTS; p++)
      if (!f->maybe_cell && ((f->mask & ~f->delivered & ~f->maybe & ~f->cut) >> p) & 1) {
        if (n < 10)
          printf("ERROR frame from port %d (model %d, class %d, %d bytes) never left port %d\n",
                 f->port, f->id, f->tc, f->len, p);
        n++;
      }
  }
  if (n) {
    errors += n;
    printf("ERROR %d copies missing\n", n);
  }
  return n;
}

/* The frames a reset threw away are no longer expected */
void tb_forget_pending(void) {
  int i;
  for (i = 0; i < mdl_frames(); i++) {
    tsn_frame_t *f = mdl_frame(i);
    f->maybe |= f->mask & ~f->delivered;
  }
}

/* Counter values the core must show. id: 0 rx frames, 1 rx octets, 2 tx frames, 3 tx octets,
 * 16 + r drop reason r (low bound), 64 + r (high bound), 40 + m MAC merge counter m,
 * 48 + m its high bound. */
long long tb_expect(int port, int id) {
  port_t *pt = &ports[port];
  tsn_rx_t *rx = &pt->ref;
  int i, p;
  if (id == 0) return (long long)rx->rx_frames;
  if (id == 1) return (long long)rx->rx_octets;
  if (id == 2 || id == 3) {
    long long frames = 0, octets = 0;
    uint8_t buf[TSN_MAX_BYTES];
    for (i = epoch_first; i < mdl_frames(); i++) {
      tsn_frame_t *f = mdl_frame(i);
      if (!((f->mask >> port) & 1) || (((f->maybe | f->cut) >> port) & 1 && !((f->delivered >> port) & 1)) ||
          (f->maybe_cell && !f->delivered))
        continue;
      frames++;
      octets += mdl_copy_bytes(f, port, buf) + 4;
    }
    (void)p;
    return id == 2 ? frames : octets;
  }
  if (id >= 16 && id < 16 + TSN_REASONS) {
    int r = id - 16;
    long long lo = (long long)(rx->drops[r] + mdl_drops(port, r));
    if (r == R_QUOTA) lo += tb_missed(port);
    if (r == R_NO_CELL) lo += tb_no_cell(port);
    if (r == R_LINK_FAULT) lo += tb_cut(port);
    return lo;
  }
  if (id >= 64 && id < 64 + TSN_REASONS) {
    int r = id - 64;
    long long hi = (long long)(rx->drops[r] + mdl_drops(port, r));
    if (r == R_QUOTA) hi += tb_missed(port);
    if (r == R_NO_CELL) hi += tb_no_cell(port);
    if (r == R_LINK_FAULT) hi += tb_cut(port);
    if (r == R_FCS || r == R_MCRC || r == R_RUNT || r == R_SMD || r == R_XGMII || r == R_LINK_FAULT ||
        r == R_FRAG_CNT)
      hi += (long long)rx->drops_alt;
    return hi;
  }
  if (id >= 40 && id < 40 + MM_COUNTERS) {
    int m = id - 40;
    if (m == MM_FRAG_TX) return (long long)(pt->frag_tx_seen + pt->frag_cut);
    return (long long)rx->mm[m];
  }
  if (id >= 48 && id < 48 + MM_COUNTERS) {
    int m = id - 48;
    if (m == MM_FRAG_TX) return (long long)(pt->frag_tx_seen + pt->frag_cut);
    if (m == MM_ASSY_ERR) return (long long)(rx->mm[m] + rx->drops_alt);
    return (long long)rx->mm[m];
  }
  return -1;
}

long long tb_alt_drops(int port) { return (long long)ports[port].ref.drops_alt; }

/* Cells held by the frames still in reassembly, which keep them until a start or a fault */
int tb_held_cells(void) {
  int p, n = 0;
  for (p = 0; p < TSN_PORTS; p++)
    if (ports[p].ref.assembling) n += (ports[p].ref.asm_len + TSN_CELL_BYTES - 1) / TSN_CELL_BYTES;
  return n;
}

/* What the output checker saw */
long long tb_seen(int port, int id) {
  port_t *pt = &ports[port];
  switch (id) {
    case 0: return (long long)pt->tx_frames;
    case 1: return (long long)pt->tx_octets;
    case 2: return (long long)pt->verify_seen;
    case 3: return (long long)pt->respond_seen;
    case 4: return (long long)pt->link_seen;
    case 5: return pt->lat_max;
    case 6: return pt->lat_min;
    case 7: return pt->lat_count ? pt->lat_sum / pt->lat_count : 0;
    case 8: return pt->lat_first_max;
    case 9: return pt->lat_last_max;
    case 10: return (long long)pt->frag_tx_seen;
    case 11: return (long long)pt->pre_tx_seen;
    case 12: return (long long)pt->express_tx_seen;
    case 13: return (long long)pt->cut_frames;
    case 14: return (long long)pt->ref.verify_rx;
    case 15: return (long long)pt->ref.respond_rx;
    case 16: return (long long)pt->responds_sent;
    case 17: return pt->chk.assembling;
    case 18: return pt->max_mpackets;
    case 19: return pt->last_out - (int64_t)pt->ideal_free;
  }
  if (id >= 32 && id < 32 + TSN_TC) return pt->lat_class_max[id - 32];
  return -1;
}

/* Record of one copy, for the order checks of the tests */
enum { CR_RX_END, CR_TC, CR_INGRESS, CR_ORDER, CR_OWED, CR_SENT, CR_TX_FIRST, CR_TX_LAST,
       CR_TX_RANK, CR_TX_PRE, CR_MPACKETS, CR_LEN, CR_CUT };

int tb_frames(void) { return mdl_frames(); }

long long tb_copy(int id, int port, int field) {
  tsn_frame_t *f = mdl_frame(id);
  if (!f || port < 0 || port >= TSN_PORTS) return -1;
  switch (field) {
    case CR_RX_END: return f->rx_cycle;
    case CR_TC: return f->tc;
    case CR_INGRESS: return f->port;
    case CR_ORDER: return f->order[port];
    case CR_OWED: return (f->mask >> port) & 1 && !f->maybe_cell && !((f->maybe >> port) & 1);
    case CR_SENT: return (f->delivered >> port) & 1;
    case CR_TX_FIRST: return f->tx_first[port];
    case CR_TX_LAST: return f->tx_last[port];
    case CR_TX_RANK: return f->tx_rank[port];
    case CR_TX_PRE: return f->tx_pre[port];
    case CR_MPACKETS: return f->tx_mpackets[port];
    case CR_LEN: return f->out_len[port] + 4;
    case CR_CUT: return (f->cut >> port) & 1;
  }
  return -1;
}

void tb_latency_windows(long long first_end, long long last_start) {
  int p;
  lat_window_first = first_end;
  lat_window_last = last_start;
  for (p = 0; p < TSN_PORTS; p++) {
    ports[p].lat_first_max = -1000000;
    ports[p].lat_last_max = -1000000;
  }
}

void tb_latency_clear(void) {
  int p;
  for (p = 0; p < TSN_PORTS; p++) {
    ports[p].lat_max = ports[p].lat_min = ports[p].lat_sum = ports[p].lat_count = 0;
    memset(ports[p].lat_class_max, 0, sizeof(ports[p].lat_class_max));
  }
}

long long tb_cpu_ns(void) {
  struct timespec ts;
  clock_gettime(CLOCK_PROCESS_CPUTIME_ID, &ts);
  return (long long)ts.tv_sec * 1000000000LL + ts.tv_nsec;
}

#ifdef __cplusplus
}
#endif

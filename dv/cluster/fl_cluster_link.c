#define _POSIX_C_SOURCE 200809L
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "../model/fl_sync_model.h"
#include "fl_cluster.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NODES FLK_NODES
#define PORTS 8
#define CYCLE_NS FLK_CYCLE_NS
#define NOMINAL_PERIOD 0x25A5A5A6u
#define TWO28 268435456.0
#define MAX_FRAME 1536
#define QUEUE_DEPTH 64
#define MAX_RULES 32
#define MAX_PENDING 512
#define MAX_HISTORY 4096
#define MAX_POLLS 8192

// Tolerances between the model and the cores. The model cannot know the stamp
// pipeline to the cycle, so a few cycles of slack are allowed.
#define TOL_REF 24.0    // dispatch point of a PCF, ns
#define TOL_STEP 16.0   // correction step, ns
#define TOL_TIME 4.0    // o_sync_time against the model: one period, truncation and drift, ns
#define CP_LEAD 24.0    // the core may reach its correction point this much before the model, ns
#define SAMPLE_LAG 3    // cycles from the clock to the o_sync_time sampled here
#define MATCH_LAG 3000.0
#define READY_AFTER 4400  // init sweep of 4,096 cycles and some margin
#define PRECISION 1000.0
#define DMAX_LIMIT 30000.0  // Dmax of every node in the cluster tests
#define POLL_LAG 45000.0

// PCF TYPES
#define T_IN 0x2
#define T_CS 0x4
#define T_CA 0x8

typedef struct {
  int len;
  long long due;
  long long start;
  unsigned char byte[MAX_FRAME];
} frame_t;

typedef struct {
  frame_t item[QUEUE_DEPTH];
  int head;
  int count;
  int active;      // presenting beats
  int shown;       // beat 0 was presented at the last edge
  int beat;
  long long last_first;
  int last_len;
} ingress_t;

typedef struct {
  int active;
  long long start;
  int len;
  unsigned char byte[MAX_FRAME];
} capture_t;

typedef struct {
  int valid;
  int vl;
  uint32_t low;
  uint32_t high;
} vl_t;

typedef struct {
  int type, cycle, optional, ports;
  uint32_t memb;
  int64_t ctime;
  double ref, t, deadline, slack;
} expect_t;

typedef struct {
  int port, type, cycle;
  uint32_t memb;
  int64_t ctime;
  double ref, t;
} seen_t;

typedef struct {
  double t, early, late;
  int from, to;
} transition_t;

typedef struct {
  double t, step;
  int evaluated, has_best, sync_count, async_count, clique, ambiguous;
} corr_t;

typedef struct {
  double t;
  int state, last_corr, counts;
} poll_t;

typedef struct {
  int used, action, src, dst_mask, type;
  long long from, to;
  int64_t delta;
} rule_t;

typedef struct {
  int in_reset;
  long long released;
  long long seg_cycle;
  uint64_t seg_base;  // timer at seg_cycle, 2^-28 ns
  uint32_t period;
  uint32_t static_delay[PORTS];
  uint32_t marker, pcf_vl, etype, node_reg, ctrl, src_lo, src_hi;
  uint32_t hold_low;
  vl_t vl[16];
  int faulty;
  int drops[PORTS][32];

  capture_t capture[PORTS];
  ingress_t ingress[PORTS];

  expect_t expect[MAX_PENDING];
  int expect_n;
  seen_t seen[MAX_PENDING];
  int seen_n;
  transition_t history[MAX_HISTORY];
  int history_n;
  corr_t corr[MAX_HISTORY];
  int corr_n;
  int corr_checked;
  poll_t polls[MAX_POLLS];
  int poll_n;
  int poll_checked;
} link_node_t;

static link_node_t nodes[NODES];
static int peer_node[NODES][PORTS];
static int peer_port[NODES][PORTS];
static long long link_cycles[NODES][PORTS];
static rule_t rules[MAX_RULES];
static long long now_cycle;
static const char *names[NODES] = {"CM1", "CM2", "SM1", "SM2", "SM3", "SM4"};

// RESULTS
static int failures;
static char first_failure[256];
static long long sync_cycle = -1;
static long long window_cycles;
static double worst_precision;
static double worst_model_time;
static int precision_samples;
static long long checks_ref, checks_corr, checks_state, checks_time, skipped_corr;
static double worst_step_error, worst_ref_error, worst_step_lag;
static double worst_tc_margin = 1e30;
static double time_low = 1e30, time_high = -1e30;  // signed o_sync_time error against the model
static long long checks_tc, checks_tc_node[NODES];
static long long label[NODES];  // cluster time a node is shifted by through its links
static long long frames_delivered, frames_dropped, frames_refused, max_tc_cs_relay;
static int verbose;
static struct timespec wall_start;

static void fail(const char *format, ...) __attribute__((format(printf, 1, 2)));

#include <stdarg.h>
static void fail(const char *format, ...) {
  char text[256];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (failures < 20) printf("CHECK FAIL cycle %lld: %s\n", now_cycle, text);
  if (!failures) snprintf(first_failure, sizeof first_failure, "%s", text);
  failures++;
}

// TIME
static double timer_at(int n, long long cycle) {
  link_node_t *node = &nodes[n];
  uint64_t value;
  if (cycle < node->seg_cycle) cycle = node->seg_cycle;
  value = node->seg_base + (uint64_t)(cycle - node->seg_cycle) * node->period;
  return (double)value / TWO28;
}

static uint64_t get_be(const unsigned char *p, int len) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < len; i++) value = (value << 8) | p[i];
  return value;
}

static void put_be(unsigned char *p, uint64_t value, int len) {
  int i;
  for (i = len - 1; i >= 0; i--) {
    p[i] = value & 0xFF;
    value >>= 8;
  }
}

// MODEL LISTENER
static void listen_model(const fsy_event *event, void *context) {
  link_node_t *node = &nodes[event->node];
  (void)context;
  switch (event->kind) {
    case FSY_EV_TX:
      if (node->expect_n == MAX_PENDING) {
        fail("%s expected PCF list full", names[event->node]);
        return;
      }
      node->expect[node->expect_n].type = event->type;
      node->expect[node->expect_n].cycle = event->cycle;
      node->expect[node->expect_n].memb = event->memb;
      node->expect[node->expect_n].ctime = event->ctime;
      node->expect[node->expect_n].ref = event->ref;
      node->expect[node->expect_n].t = event->t;
      node->expect[node->expect_n].deadline = event->t_late;
      node->expect[node->expect_n].ports = event->ports;
      node->expect[node->expect_n].optional = event->optional;
      node->expect[node->expect_n].slack = event->slack;
      node->expect_n++;
      break;
    case FSY_EV_STATE:
      if (verbose)
        printf("model %.3f us %s %s -> %s\n", event->t / 1000, names[event->node],
               fsy_state_name(event->from), fsy_state_name(event->to));
      if (event->from == event->to) break;
      if (node->history_n < MAX_HISTORY) {
        transition_t *h = &node->history[node->history_n++];
        h->t = event->t;
        h->early = event->t_early;
        h->late = event->t_late;
        h->from = event->from;
        h->to = event->to;
      }
      break;
    case FSY_EV_CORR:
      if (verbose > 1)
        printf("model %.3f us %s correction %s step %.1f sync %d async %d\n", event->t / 1000,
               names[event->node], event->evaluated ? "" : "(skipped)", event->step,
               event->sync_count, event->async_count);
      if (event->evaluated && node->corr_n < MAX_HISTORY) {
        corr_t *c = &node->corr[node->corr_n++];
        c->t = event->t;
        c->step = event->step;
        c->evaluated = 1;
        c->has_best = event->has_best;
        c->sync_count = event->sync_count;
        c->async_count = event->async_count;
        c->clique = event->clique;
        c->ambiguous = event->ambiguous;
      }
      break;
    case FSY_EV_NOTE:
      printf("model %.3f us %s note: %s\n", event->t / 1000, names[event->node], event->text);
      break;
    case FSY_EV_DROP:
      if (event->ports >= 0 && event->ports < PORTS && event->reason < 32)
        node->drops[event->ports][event->reason]++;
      if (verbose)
        printf("model %.3f us %s drop reason %d port %d\n", event->t / 1000, names[event->node],
               event->reason, event->ports);
      break;
  }
}

// SETUP
void flk_link_init(int seed, int min_delay_ns, int max_delay_ns, int verbosity) {
  int n, p, k, c;
  uint64_t state = (uint64_t)seed * 0x9E3779B97F4A7C15ull + 12345;
  memset(nodes, 0, sizeof nodes);
  memset(rules, 0, sizeof rules);
  memset(label, 0, sizeof label);
  verbose = verbosity;
  clock_gettime(CLOCK_MONOTONIC, &wall_start);
  sync_cycle = -1;
  for (n = 0; n < NODES; n++)
    for (p = 0; p < PORTS; p++) peer_node[n][p] = -1;
  for (k = 0; k < 4; k++)
    for (c = 0; c < 2; c++) {
      double draw, ns;
      long long cycles;
      state = state * 6364136223846793005ull + 1442695040888963407ull;
      draw = (double)(state >> 11) / 9007199254740992.0;
      ns = min_delay_ns + draw * (max_delay_ns - min_delay_ns);
      cycles = (long long)llround(ns / CYCLE_NS);
      peer_node[c][k] = 2 + k;
      peer_port[c][k] = c;
      peer_node[2 + k][c] = c;
      peer_port[2 + k][c] = k;
      link_cycles[c][k] = cycles;
      link_cycles[2 + k][c] = cycles;
    }
  for (n = 0; n < NODES; n++) {
    fsy_reset(n);
    nodes[n].in_reset = 1;
    nodes[n].period = NOMINAL_PERIOD;
  }
  fsy_set_listener(listen_model, 0);
}

int flk_link_delay_ns(int n, int p) {
  if (peer_node[n][p] < 0) return 0;
  return (int)llround(link_cycles[n][p] * CYCLE_NS);
}

void flk_set_window(long long cycles) { window_cycles = cycles; }
void flk_rearm(long long cycles) {
  sync_cycle = -1;
  window_cycles = cycles;
}
void flk_set_faulty(int n, int faulty) { nodes[n].faulty = faulty; }
int flk_faulty(int n) { return nodes[n].faulty; }

void flk_rule(int action, int src, int dst_mask, int type, long long from, long long to,
              long long delta) {
  int i;
  for (i = 0; i < MAX_RULES; i++)
    if (!rules[i].used) break;
  if (i == MAX_RULES) {
    fail("rule table full");
    return;
  }
  rules[i].used = 1;
  rules[i].action = action;
  rules[i].src = src;
  rules[i].dst_mask = dst_mask;
  rules[i].type = type;
  rules[i].from = from;
  rules[i].to = to;
  rules[i].delta = delta;
}

// RESET AND REGISTERS
void flk_reset(int n, long long cycle, int asserted) {
  link_node_t *node = &nodes[n];
  int p;
  now_cycle = cycle;
  if (asserted) {
    node->in_reset = 1;
    for (p = 0; p < PORTS; p++) {
      node->capture[p].active = 0;
      node->ingress[p].active = 0;
      node->ingress[p].count = 0;
    }
    return;
  }
  node->in_reset = 0;
  node->released = cycle;
  node->seg_cycle = cycle;
  node->seg_base = 0;
  node->period = NOMINAL_PERIOD;
  memset(node->static_delay, 0, sizeof node->static_delay);
  memset(node->vl, 0, sizeof node->vl);
  node->marker = 0;
  node->pcf_vl = 0;
  node->etype = 0x891D;
  node->ctrl = 0x13;
  node->node_reg = 0;
  node->src_lo = 0;
  node->src_hi = 0;
  node->expect_n = 0;
  node->seen_n = 0;
  node->corr_n = 0;
  node->corr_checked = 0;
  node->poll_n = 0;
  node->poll_checked = 0;
  node->history_n = 0;
  memset(node->drops, 0, sizeof node->drops);
  fsy_reset(n);
}

void flk_apb_write(int n, int addr, int data, long long cycle) {
  link_node_t *node = &nodes[n];
  uint32_t value = (uint32_t)data;
  double t = timer_at(n, cycle);
  now_cycle = cycle;
  if (addr == 0x028) {
    node->seg_base = node->seg_base + (uint64_t)(cycle - node->seg_cycle) * node->period;
    node->seg_cycle = cycle;
    node->period = value;
  }
  if (addr == 0x008) node->ctrl = value;
  if (addr == 0x00C) node->node_reg = value;
  if (addr == 0x010) node->etype = value & 0xFFFF;
  if (addr == 0x014) node->marker = value;
  if (addr == 0x018) node->pcf_vl = value & 0xFFFF;
  if (addr == 0x01C) node->src_lo = value;
  if (addr == 0x020) node->src_hi = value & 0xFFFF;
  if (addr >= 0x100 && addr < 0x200 && (addr & 31) == 0) node->static_delay[(addr - 0x100) >> 5] = value;
  if (addr >= 0x10000 && addr < 0x18000) {
    if (addr & 4) {
      int index = ((addr - 0x10000) >> 3) & 0xFFF, i, slot = -1;
      for (i = 0; i < 16; i++)
        if (node->vl[i].valid && node->vl[i].vl == index) slot = i;
      for (i = 0; i < 16 && slot < 0; i++)
        if (!node->vl[i].valid) slot = i;
      if (slot >= 0) {
        node->vl[slot].valid = 1;
        node->vl[slot].vl = index;
        node->vl[slot].low = node->hold_low;
        node->vl[slot].high = value;
      }
    } else {
      node->hold_low = value;
    }
  }
  if (addr < 0x400) fsy_write(n, addr, data, t);
}

// EGRESS CAPTURE AND CHECK OF ENGINE PCFS
static void check_sent(int n, int p, const capture_t *frame) {
  link_node_t *node = &nodes[n];
  const unsigned char *b = frame->byte;
  seen_t *s;
  double tc, start = timer_at(n, frame->start);
  int i;
  if (frame->len != 60) {
    fail("%s port %d sent a frame of %d bytes", names[n], p, frame->len);
    return;
  }
  if (get_be(b, 4) != node->marker || get_be(b + 4, 2) != node->pcf_vl ||
      get_be(b + 6, 2) != node->src_hi || get_be(b + 8, 4) != node->src_lo ||
      get_be(b + 12, 2) != node->etype || b[22] != ((node->node_reg >> 16) & 0xFF) ||
      b[23] != ((node->node_reg >> 8) & 0xFF) || (b[24] & 0x0F)) {
    fail("%s port %d sent a PCF with a bad header", names[n], p);
    return;
  }
  for (i = 25; i < 32; i++)
    if (b[i]) fail("%s port %d PCF reserved byte %d not zero", names[n], p, i);
  for (i = 48; i < 60; i++)
    if (b[i]) fail("%s port %d PCF padding byte %d not zero", names[n], p, i);
  if (node->seen_n == MAX_PENDING) {
    fail("%s sent PCF list full", names[n]);
    return;
  }
  tc = (double)get_be(b + 32, 8) / 65536.0;
  {
    double limit = (b[24] >> 4) == T_CS ? 2.0 * DMAX_LIMIT : DMAX_LIMIT;
    checks_tc++;
    checks_tc_node[n]++;
    if (limit - tc < worst_tc_margin) worst_tc_margin = limit - tc;
    if (tc > limit)
      fail("%s port %d sent type %x with TC %.1f ns, above its limit of %.0f ns", names[n], p,
           b[24] >> 4, tc, limit);
  }
  s = &node->seen[node->seen_n++];
  s->port = p;
  s->type = b[24] >> 4;
  s->cycle = (int)get_be(b + 14, 4);
  s->memb = (uint32_t)get_be(b + 18, 4);
  s->ctime = (int64_t)get_be(b + 40, 8);
  s->ref = start - (tc - node->static_delay[p]);
  s->t = start;
  if (s->type == T_CS && n < 2 && tc > max_tc_cs_relay) max_tc_cs_relay = (long long)tc;
  if (verbose > 1)
    printf("dut %.3f us %s port %d sends type %x cycle %d memb %x ctime %lld ref %.1f tc %.1f\n",
           start / 1000, names[n], p, s->type, s->cycle, s->memb, (long long)s->ctime, s->ref, tc);
}

static int rule_applies(const rule_t *r, int src, int dst, int type, long long start) {
  return r->used && r->src == src && (r->dst_mask >> dst & 1) && start >= r->from &&
         start < r->to && (r->type == 0 || r->type == type);
}

static void enqueue(int m, int q, const unsigned char *bytes, int len, long long due) {
  ingress_t *in = &nodes[m].ingress[q];
  frame_t *f;
  if (in->count == QUEUE_DEPTH) {
    fail("%s port %d link queue full", names[m], q);
    return;
  }
  f = &in->item[(in->head + in->count) % QUEUE_DEPTH];
  memcpy(f->byte, bytes, len);
  f->len = len;
  f->due = due;
  in->count++;
}

static void transmit(int n, int p, capture_t *frame) {
  int m = peer_node[n][p], q = peer_port[n][p], i, type;
  if (m < 0) return;
  type = frame->byte[24] >> 4;
  for (i = 0; i < MAX_RULES; i++) {
    if (!rule_applies(&rules[i], n, m, type, frame->start)) continue;
    if (rules[i].action == FLK_DROP) {
      frames_dropped++;
      if (verbose) printf("link drops %s -> %s type %x\n", names[n], names[m], type);
      return;
    }
    if (rules[i].action == FLK_CTIME)
      put_be(frame->byte + 40, get_be(frame->byte + 40, 8) + (uint64_t)rules[i].delta, 8);
  }
  enqueue(m, q, frame->byte, frame->len, frame->start + link_cycles[n][p]);
}

void flk_tx(int n, int p, long long cycle, long long data, int keep, int last) {
  capture_t *frame = &nodes[n].capture[p];
  int j;
  now_cycle = cycle;
  if (nodes[n].in_reset) return;
  if (!frame->active) {
    frame->active = 1;
    frame->start = cycle;
    frame->len = 0;
  }
  for (j = 0; j < 8; j++) {
    if (!(keep >> j & 1)) break;
    if (frame->len < MAX_FRAME) frame->byte[frame->len++] = (unsigned char)((uint64_t)data >> (8 * j));
  }
  if (!last) return;
  frame->active = 0;
  check_sent(n, p, frame);
  transmit(n, p, frame);
}

// Made-up PCF as if node n sent it on port p at this cycle, TC = static delay.
void flk_forge(int n, int p, int type, int cycle_no, int memb, long long ctime, long long cycle) {
  link_node_t *node = &nodes[n];
  capture_t frame;
  memset(&frame, 0, sizeof frame);
  put_be(frame.byte, node->marker, 4);
  put_be(frame.byte + 4, node->pcf_vl, 2);
  put_be(frame.byte + 6, node->src_hi, 2);
  put_be(frame.byte + 8, node->src_lo, 4);
  put_be(frame.byte + 12, node->etype, 2);
  put_be(frame.byte + 14, (uint32_t)cycle_no, 4);
  put_be(frame.byte + 18, (uint32_t)memb, 4);
  frame.byte[22] = (node->node_reg >> 16) & 0xFF;
  frame.byte[23] = (node->node_reg >> 8) & 0xFF;
  frame.byte[24] = (unsigned char)(type << 4);
  put_be(frame.byte + 32, (uint64_t)node->static_delay[p] << 16, 8);
  put_be(frame.byte + 40, (uint64_t)ctime, 8);
  frame.len = 60;
  frame.start = cycle;
  if (verbose) printf("forge %s port %d type %x cycle %d memb %x\n", names[n], p, type, cycle_no, memb);
  transmit(n, p, &frame);
}

// INGRESS DELIVERY
static int lookup_kind(int m, int q, const unsigned char *b, int *sm_bit) {
  link_node_t *node = &nodes[m];
  int vl = (int)get_be(b + 4, 2), i;
  if (get_be(b, 4) != node->marker) return 0;
  for (i = 0; i < 16; i++) {
    vl_t *e = &node->vl[i];
    if (!e->valid || e->vl != (vl & 0xFFF)) continue;
    if (!(e->low & 1) || ((e->low >> 16) & 15) != (uint32_t)(vl >> 12)) return 0;
    if (((e->low >> 1) & 3) == 3 || ((e->low >> 3) & 7) != (uint32_t)q) return 0;
    *sm_bit = (e->low >> 8) & 31;
    return (e->low >> 6) & 3;
  }
  return 0;
}

static void first_beat_taken(int m, int q, frame_t *f, long long cycle) {
  int kind, sm_bit = 0;
  frames_delivered++;
  kind = lookup_kind(m, q, f->byte, &sm_bit);
  if (kind && f->len >= 60) fsy_rx(m, q, timer_at(m, cycle), kind, sm_bit, f->byte, f->len);
}

static long long ingress_due(const ingress_t *in) {
  const frame_t *f = &in->item[in->head];
  long long gap, due = f->due;
  if (in->last_len) {
    gap = (long long)ceil((in->last_len + 20) * 0.8 / CYCLE_NS);
    if (due < in->last_first + gap) due = in->last_first + gap;
  }
  return due;
}

// Called at each edge while deliveries are pending; accepted has bit 8 m + q set
// for a beat taken at this edge. Returns the ports that present a beat next.
long long flk_rx_step(long long cycle, long long accepted) {
  long long presenting = 0;
  int m, q;
  now_cycle = cycle;
  for (m = 0; m < NODES; m++)
    for (q = 0; q < PORTS; q++) {
      ingress_t *in = &nodes[m].ingress[q];
      int bit = 8 * m + q;
      if (in->active && (accepted >> bit & 1)) {
        frame_t *f = &in->item[in->head];
        if (in->beat == 0) {
          in->last_first = cycle;
          in->last_len = f->len;
          first_beat_taken(m, q, f, cycle);
        }
        in->beat++;
        if (in->beat * 8 >= f->len) {
          in->active = 0;
          in->head = (in->head + 1) % QUEUE_DEPTH;
          in->count--;
        }
      } else if (in->active && in->beat > 0 && !nodes[m].in_reset) {
        fail("%s port %d dropped o_rx_tready inside a frame", names[m], q);
      } else if (in->active && in->beat == 0 && in->shown) {
        // A cable does not wait: a frame the core cannot take at its first beat is lost.
        if (!nodes[m].in_reset && cycle > nodes[m].released + READY_AFTER)
          fail("%s port %d o_rx_tready low after initialization", names[m], q);
        frames_refused++;
        in->active = 0;
        in->head = (in->head + 1) % QUEUE_DEPTH;
        in->count--;
      }
      if (nodes[m].in_reset) {
        in->active = 0;
        in->count = 0;
        continue;
      }
      if (!in->active && in->count && ingress_due(in) <= cycle + 1) {
        in->active = 1;
        in->beat = 0;
      }
      in->shown = in->active;
      if (in->active) presenting |= 1ll << bit;
    }
  return presenting;
}

void flk_rx_beat(int index, long long *data, int *keep, int *last) {
  ingress_t *in = &nodes[index / 8].ingress[index % 8];
  frame_t *f = &in->item[in->head];
  int base = in->beat * 8, j;
  uint64_t value = 0;
  int valid_bytes = f->len - base;
  if (valid_bytes > 8) valid_bytes = 8;
  for (j = 0; j < valid_bytes; j++) value |= (uint64_t)f->byte[base + j] << (8 * j);
  *data = (long long)value;
  *keep = (1 << valid_bytes) - 1;
  *last = base + 8 >= f->len;
}

long long flk_rx_next_due(void) {
  long long due = (long long)1 << 62;
  int m, q;
  for (m = 0; m < NODES; m++)
    for (q = 0; q < PORTS; q++) {
      const ingress_t *in = &nodes[m].ingress[q];
      if (in->count && !in->active && ingress_due(in) < due) due = ingress_due(in);
    }
  return due;
}

// MODEL COMPARISON
static int model_state_at(link_node_t *node, double t) {
  int i, state = FSY_DISABLED;
  for (i = 0; i < node->history_n; i++)
    if (node->history[i].t <= t) state = node->history[i].to;
  return state;
}

static int state_fits(link_node_t *node, double t, int state) {
  int i;
  if (model_state_at(node, t) == state) return 1;
  for (i = 0; i < node->history_n; i++) {
    transition_t *h = &node->history[i];
    if (t >= h->early && t <= h->late && (h->from == state || h->to == state)) return 1;
  }
  return 0;
}

static void match_sent(int n) {
  link_node_t *node = &nodes[n];
  double model_now = fsy_now(n);
  int i, j;
  for (i = 0; i < node->seen_n;) {
    seen_t *s = &node->seen[i];
    int found = -1;
    double error = 1e30;
    if (s->t + MATCH_LAG > model_now) {
      i++;
      continue;
    }
    for (j = 0; j < node->expect_n; j++) {
      expect_t *e = &node->expect[j];
      double d = fabs(e->ref - s->ref);
      if (e->type != s->type || e->cycle != s->cycle || e->memb != s->memb || e->ctime != s->ctime ||
          !(e->ports >> s->port & 1) || d > TOL_REF + e->slack)
        continue;
      if (d < error) {
        error = d;
        found = j;
      }
    }
    if (found < 0) {
      fail("%s port %d sent type %x cycle %d memb 0x%x ctime %lld ref %.1f ns, the model expects no such PCF",
           names[n], s->port, s->type, s->cycle, s->memb, (long long)s->ctime, s->ref);
    } else {
      node->expect[found].ports &= ~(1 << s->port);
      checks_ref++;
      if (error > worst_ref_error && node->expect[found].slack == 0) worst_ref_error = error;
    }
    node->seen[i] = node->seen[--node->seen_n];
  }
  for (j = 0; j < node->expect_n;) {
    expect_t *e = &node->expect[j];
    if (e->ports && e->deadline + MATCH_LAG > model_now) {
      j++;
      continue;
    }
    if (e->ports && !e->optional)
      fail("%s did not send type %x cycle %d memb 0x%x ref %.1f ns on ports 0x%x", names[n], e->type,
           e->cycle, e->memb, e->ref, e->ports);
    node->expect[j] = node->expect[--node->expect_n];
  }
}

static void check_polls(int n) {
  link_node_t *node = &nodes[n];
  double model_now = fsy_now(n);
  while (node->poll_checked < node->poll_n && node->polls[node->poll_checked].t + POLL_LAG < model_now) {
    poll_t *p = &node->polls[node->poll_checked++];
    checks_state++;
    if (!state_fits(node, p->t, p->state))
      fail("%s STATUS state %s at %.3f us, the model is in %s", names[n], fsy_state_name(p->state),
           p->t / 1000, fsy_state_name(model_state_at(node, p->t)));
  }
  while (node->corr_checked < node->corr_n) {
    corr_t *c = &node->corr[node->corr_checked];
    double next = node->corr_checked + 1 < node->corr_n ? node->corr[node->corr_checked + 1].t : 1e30;
    poll_t *found = 0;
    int i;
    if (c->t + 4000.0 > model_now) break;
    for (i = 0; i < node->poll_n; i++)
      if (node->polls[i].t >= c->t + 1500.0) {
        found = &node->polls[i];
        break;
      }
    if (!found) break;
    node->corr_checked++;
    if (found->t >= next || found->t > c->t + 20000.0) {
      skipped_corr++;
      continue;
    }
    if (c->ambiguous) {
      skipped_corr++;
      printf("%s correction at %.3f us skipped, the model flagged an edge\n", names[n], c->t / 1000);
      continue;
    }
    checks_corr++;
    if ((found->counts & 63) != c->sync_count || ((found->counts >> 8) & 63) != c->async_count)
      fail("%s MEMB_COUNTS sync %d async %d after the correction at %.3f us, the model has %d and %d",
           names[n], found->counts & 63, (found->counts >> 8) & 63, c->t / 1000, c->sync_count,
           c->async_count);
    if (c->has_best && !c->clique) {
      double seen = found->last_corr / 65536.0, error = fabs(seen - c->step);
      if (error > worst_step_error) worst_step_error = error;
      if (error > TOL_STEP)
        fail("%s LAST_CORR %.2f ns at %.3f us, the model steps %.2f ns", names[n], seen, c->t / 1000,
             c->step);
    }
  }
}

void flk_poll(int n, long long cycle, int status, int last_corr, int counts) {
  link_node_t *node = &nodes[n];
  now_cycle = cycle;
  if (node->in_reset) return;
  if (node->poll_n == MAX_POLLS) {
    memmove(node->polls, node->polls + MAX_POLLS / 2, sizeof(poll_t) * MAX_POLLS / 2);
    node->poll_n -= MAX_POLLS / 2;
    node->poll_checked = node->poll_checked > MAX_POLLS / 2 ? node->poll_checked - MAX_POLLS / 2 : 0;
  }
  node->polls[node->poll_n].t = timer_at(n, cycle);
  node->polls[node->poll_n].state = status & 7;
  node->polls[node->poll_n].last_corr = last_corr;
  node->polls[node->poll_n].counts = counts;
  node->poll_n++;
}

// PRECISION AND PERIODIC CHECKS
// Returns 1 once the precision window is over.
int flk_check(long long cycle, const long long *sample_time, const int *sample_valid) {
  int n, m, all = 1;
  now_cycle = cycle;
  if (verbose && cycle % 100000 == 0) {
    struct timespec t;
    clock_gettime(CLOCK_MONOTONIC, &t);
    printf("progress cycle %lld, %.0f s\n", cycle,
           (t.tv_sec - wall_start.tv_sec) + 1e-9 * (t.tv_nsec - wall_start.tv_nsec));
  }
  for (n = 0; n < NODES; n++) {
    if (nodes[n].in_reset) continue;
    fsy_advance(n, timer_at(n, cycle));
    match_sent(n);
    check_polls(n);
  }
  for (n = 0; n < NODES; n++)
    if (!nodes[n].faulty && !sample_valid[n]) all = 0;
  if (sync_cycle < 0 && all) {
    sync_cycle = cycle;
    printf("SYNC all fault-free nodes at cycle %lld (%.1f us)\n", cycle, cycle * CYCLE_NS / 1000);
  }
  for (n = 0; n < NODES; n++) {
    int state;
    double t, lag, error, before;
    if (nodes[n].in_reset || !sample_valid[n]) continue;
    state = fsy_state(n);
    t = fsy_now(n);
    if (state != FSY_SYNC && state != FSY_STABLE) continue;

    if (fsy_next_correction(n) - t <= CP_LEAD) continue;

    lag = SAMPLE_LAG * nodes[n].period / TWO28;
    error = (double)(sample_time[n] - fsy_sync_time_before(n, lag));
    if (t <= fsy_last_step_late(n) + lag) {
      before = error + fsy_last_step(n);
      if (fabs(before) < fabs(error)) {
        if (fabs(error) > TOL_TIME && t - fsy_last_step_time(n) > worst_step_lag)
          worst_step_lag = t - fsy_last_step_time(n);
        error = before;
      }
    }
    checks_time++;
    if (fabs(error) > worst_model_time) worst_model_time = fabs(error);
    if (error < time_low) time_low = error;
    if (error > time_high) time_high = error;
    if (fabs(error) > TOL_TIME)
      fail("%s o_sync_time %lld, %.0f ns from the model", names[n], sample_time[n], error);
  }
  if (sync_cycle < 0) return 0;
  if (cycle > sync_cycle + window_cycles) return 1;
  for (n = 0; n < NODES; n++) {
    if (nodes[n].faulty) continue;
    if (!sample_valid[n]) {
      fail("%s lost o_sync_valid inside the precision window", names[n]);
      continue;
    }
    for (m = n + 1; m < NODES; m++) {
      double d;
      if (nodes[m].faulty || !sample_valid[m]) continue;
      d = fabs((double)((sample_time[n] - label[n]) - (sample_time[m] - label[m])));
      if (d > worst_precision) worst_precision = d;
      if (d > PRECISION)
        fail("precision %s-%s %.0f ns above 1 us", names[n], names[m], d);
    }
  }
  precision_samples++;
  return 0;
}

// END OF TEST
void flk_final_node(int n, int clique_count, int loss_count, int drop_port, int reason, int count) {
  link_node_t *node = &nodes[n];
  (void)loss_count;
  if (reason < 0) {
    if (clique_count != fsy_clique_count(n))
      fail("%s CLIQUE_COUNT %d, the model counts %d", names[n], clique_count, fsy_clique_count(n));
    if (loss_count != fsy_loss_count(n))
      fail("%s LOSS_COUNT %d, the model counts %d", names[n], loss_count, fsy_loss_count(n));
    return;
  }
  if (count != node->drops[drop_port][reason])
    fail("%s port %d drop counter %d reads %d, the model counts %d", names[n], drop_port, reason, count,
         node->drops[drop_port][reason]);
}

int flk_state_seen(int n, int state, int dut) {
  link_node_t *node = &nodes[n];
  int i;
  if (dut) {
    for (i = 0; i < node->poll_n; i++)
      if (node->polls[i].state == state) return 1;
    return 0;
  }
  for (i = 0; i < node->history_n; i++)
    if (node->history[i].to == state) return 1;
  return 0;
}
int flk_model_drops(int n, int p, int reason) { return nodes[n].drops[p][reason]; }
long long flk_sync_cycle(void) { return sync_cycle; }
long long flk_max_cs_tc(void) { return max_tc_cs_relay; }
double flk_worst_precision(void) { return worst_precision; }
int flk_precision_samples(void) { return precision_samples; }
long long flk_tc_checks(int n) { return checks_tc_node[n]; }
void flk_set_label(int n, long long offset) { label[n] = offset; }

int flk_report(long long cycles) {
  struct timespec end;
  double seconds;
  clock_gettime(CLOCK_MONOTONIC, &end);
  seconds = (end.tv_sec - wall_start.tv_sec) + 1e-9 * (end.tv_nsec - wall_start.tv_nsec);
  printf("SIM SPEED %.0f cluster cycles/s (%lld cycles in %.1f s)\n", cycles / seconds, cycles, seconds);
  printf("PRECISION worst %.0f ns over %d samples\n", worst_precision, precision_samples);
  printf("MODEL checks: %lld PCFs (worst dispatch error %.1f ns), %lld corrections (worst step error %.1f ns, %lld skipped), %lld states, %lld times (worst %.1f ns)\n",
         checks_ref, worst_ref_error, checks_corr, worst_step_error, skipped_corr, checks_state,
         checks_time, worst_model_time);
  if (checks_time) printf("TIME o_sync_time less the model from %.1f to %.1f ns\n", time_low, time_high);
  printf("STEP seen on o_sync_time up to %.0f ns after the model's step\n", worst_step_lag);
  printf("TC %lld engine PCFs, smallest margin to the limit %.0f ns\n", checks_tc,
         checks_tc ? worst_tc_margin : 0.0);
  printf("LINK frames delivered %lld, dropped by the link %lld, refused at the first beat %lld\n",
         frames_delivered, frames_dropped, frames_refused);
  return failures;
}

const char *flk_first_failure(void) { return first_failure; }

int flk_failures(void) { return failures; }

void flk_fail(const char *text) { fail("%s", text); }

#ifdef __cplusplus
}
#endif

#include "fl_sync_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// REGISTER OFFSETS
#define R_CTRL 0x008
#define R_NODE 0x00C
#define R_PCF_ETYPE 0x010
#define R_MASTER_MASK 0x024
#define R_PERIOD 0x028
#define R_PCF_PORTS 0x02C
#define R_OBS_WINDOW 0x040
#define R_DMAX 0x044
#define R_TCO 0x048
#define R_PI 0x04C
#define R_CYCLE_LEN 0x050
#define R_CLUSTER_LEN 0x054
#define R_DISPATCH 0x058
#define R_CA_OFFSET 0x05C
#define R_CS_PERIOD 0x060
#define R_LISTEN_TIMEOUT 0x064
#define R_CA_TIMEOUT 0x068
#define R_THRESH 0x06C
#define R_RATE 0x070
#define R_RATE_LIMIT 0x074
#define R_PQ_LIMIT 0x078
#define R_CLIQUE_COUNT 0x0CC
#define R_LOSS_COUNT 0x0D0
#define R_SW_STEP 0x0EC
#define R_PORT_BASE 0x100

// DROP REASONS
#define WHY_PCF_SOURCE 6
#define WHY_PCF_INVALID 15
#define WHY_PCF_TC 16
#define WHY_PQ_FULL 17
#define WHY_NO_PROCESS 18

#define PQ_DEPTH 32
#define PQ_LAG 256.0
#define NUM_PROC 4
#define MAX_POINTS 32
#define MAX_RECORDS 256
#define MAX_RESULTS 16
#define NEVER 1e300
#define EDGE_GUARD 8.0  // ns; decisions this close to an edge are flagged
#define TX_SLACK 6000.0 // ns a dispatched PCF may wait in the egress queue
#define TIMER_SLACK 1000.0
#define STEP_LAND_SM 320.0  // latest landing of an engine step after its decision, ns
#define STEP_LAND_CM 64.0
#define SW_STEP_LAND 2      // cycles, four to o_sync_time less its two output registers

typedef struct {
  int used;
  int released;
  int port;
  int type;
  int cycle;
  uint32_t memb;
  int64_t ctime;
  double tr;
  double tp;
} record_t;

typedef struct {
  int busy;
  int type;
  int cycle;
  int64_t ctime;
  double tp1;
  int window;
  int got[4];
  int k;
  double offset[MAX_POINTS];
  uint32_t memb;
  uint32_t opener;
} process_t;

typedef struct {
  int valid;
  int type;
  int cycle;
  uint32_t memb;
  int64_t ctime;
  double tcp;
} result_t;

typedef struct {
  int valid;
  int cycle;
  uint32_t memb;
  int64_t ctime;
  double tp;
  double ctp;  // cycle time of tp
} point_t;

typedef struct {
  uint32_t reg[64];
  uint32_t static_delay[8];

  // synchronized clock
  double anchor_t;
  double anchor_ct;
  int cycle;
  int64_t ctime;
  int64_t trim;
  double last_step_t;
  double last_step;
  double last_step_late;  // latest instant the core may land the last step
  double now;

  // protocol
  int state;
  int from_state;
  double state_t;
  double listen_deadline;
  double cs_next;
  double ca_send;
  double ca_ref;
  double ca_deadline;
  int64_t dispatch_done;
  int64_t corr_done;
  int64_t skip_ctime;
  int64_t last_in_ctime;
  int stable_run;
  int loss_run;
  int clique_count;
  int loss_count;
  int ambiguous;

  point_t best;
  point_t async_best;
  uint32_t async_memb;

  record_t rec[MAX_RECORDS];
  int rec_top;  // one past the highest record in use
  process_t proc[NUM_PROC];
  result_t res[MAX_RESULTS];
} node_t;

static node_t nodes[FSY_MAX_NODES];
static int node_ready[FSY_MAX_NODES];
static fsy_listener listener_fn;
static void *listener_ctx;

static const uint32_t reset_values[][2] = {
    {0x000, 0x464C5454}, {0x004, 0x00010000}, {0x008, 0x00000013}, {0x010, 0x0000891D},
    {0x024, 0xFFFFFFFF}, {0x028, 0x25A5A5A6}, {0x040, 1000},       {0x044, 30000},
    {0x048, 1000},       {0x04C, 1000},       {0x050, 100000},     {0x054, 8},
    {0x058, 1000},       {0x05C, 1000},       {0x060, 100000},     {0x064, 300000},
    {0x068, 300000},     {0x06C, 0x04020201}, {0x070, 4},          {0x078, 8},
};

// FIELD ACCESS
static uint32_t reg(node_t *n, int addr) { return n->reg[addr >> 2]; }
static int role(node_t *n) { return reg(n, R_CTRL) & 3; }
static int high_integrity(node_t *n) { return (reg(n, R_CTRL) >> 2) & 1; }
static int fault_f(node_t *n) { return (reg(n, R_CTRL) >> 4) & 3; }
static int engine_en(node_t *n) { return (reg(n, R_CTRL) >> 8) & 1; }
static int sm_index(node_t *n) { return reg(n, R_NODE) & 31; }
static int domain(node_t *n) { return (reg(n, R_NODE) >> 8) & 0xFF; }
static int priority(node_t *n) { return (reg(n, R_NODE) >> 16) & 0xFF; }
static double obs(node_t *n) { return reg(n, R_OBS_WINDOW); }
static double dmax(node_t *n) { return reg(n, R_DMAX); }
static double tco(node_t *n) { return reg(n, R_TCO); }
static double pi_ns(node_t *n) { return reg(n, R_PI); }
static double cycle_len(node_t *n) { return reg(n, R_CYCLE_LEN); }
static int cluster_len(node_t *n) {
  int value = reg(n, R_CLUSTER_LEN) & 0x1FF;
  return value ? value : 1;
}
static int int_threshold(node_t *n) { return reg(n, R_THRESH) & 63; }
static int stable_threshold(node_t *n) { return (reg(n, R_THRESH) >> 8) & 63; }
static int stable_cycles(node_t *n) { return (reg(n, R_THRESH) >> 16) & 0xFF; }
static int loss_cycles(node_t *n) { return (reg(n, R_THRESH) >> 24) & 0xFF; }
static int pq_limit(node_t *n) { return reg(n, R_PQ_LIMIT) & 63; }
static uint32_t mask(node_t *n) { return reg(n, R_MASTER_MASK); }
static int synced(node_t *n) { return n->state == FSY_SYNC || n->state == FSY_STABLE; }

static double ts(node_t *n) {
  double base = reg(n, R_DISPATCH) + (fault_f(n) + 1) * obs(n) + tco(n);
  return base + (role(n) == FSY_ROLE_CM ? dmax(n) : 2.0 * dmax(n));
}

static int bits(uint32_t value) { return __builtin_popcount(value); }

static node_t *get(int index) {
  if (index < 0 || index >= FSY_MAX_NODES) {
    fprintf(stderr, "fsy: bad node %d\n", index);
    abort();
  }
  if (!node_ready[index]) fsy_reset(index);
  return &nodes[index];
}

static int node_id(node_t *n) { return (int)(n - nodes); }

// EVENTS
static void emit(node_t *n, fsy_event *event) {
  event->node = node_id(n);
  if (listener_fn) listener_fn(event, listener_ctx);
}

static void note(node_t *n, double t, const char *text) {
  fsy_event event;
  memset(&event, 0, sizeof event);
  event.kind = FSY_EV_NOTE;
  event.t = t;
  event.text = text;
  emit(n, &event);
}

static void drop(node_t *n, double t, int port, int reason) {
  fsy_event event;
  memset(&event, 0, sizeof event);
  event.kind = FSY_EV_DROP;
  event.t = t;
  event.ports = port;
  event.reason = reason;
  emit(n, &event);
}

static void send(node_t *n, double t, int type, int cycle, int64_t ctime, uint32_t memb, double ref,
                 double deadline, int optional) {
  fsy_event event;
  memset(&event, 0, sizeof event);
  event.kind = FSY_EV_TX;
  event.t = t;
  event.t_late = deadline;
  event.type = type;
  event.cycle = cycle;
  event.ctime = ctime;
  event.memb = memb;
  event.ref = ref;
  event.ports = reg(n, R_PCF_PORTS) & 0xFF;
  event.optional = optional;
  emit(n, &event);
}

// Timer-driven PCFs get extra slack, because a core may count its timeouts coarser.
static void send_timed(node_t *n, double t, int type) {
  fsy_event event;
  memset(&event, 0, sizeof event);
  event.kind = FSY_EV_TX;
  event.t = t;
  event.t_late = t + TX_SLACK + TIMER_SLACK;
  event.type = type;
  event.memb = 1u << sm_index(n);
  event.ref = t;
  event.ports = reg(n, R_PCF_PORTS) & 0xFF;
  event.slack = TIMER_SLACK;
  emit(n, &event);
}

// SYNCHRONIZED CLOCK
static double rate(node_t *n) {
  double period = reg(n, R_PERIOD);
  return (period + (double)n->trim) / period;
}

static double ct_at(node_t *n, double t) { return n->anchor_ct + (t - n->anchor_t) * rate(n); }

static void set_ct(node_t *n, double t, double ct) {
  double len = cycle_len(n);
  int cl = cluster_len(n);
  while (ct >= len) {
    ct -= len;
    n->cycle = (n->cycle + 1) % cl;
    n->ctime += (int64_t)len;
  }
  while (ct < 0) {
    ct += len;
    n->cycle = (n->cycle + cl - 1) % cl;
    n->ctime -= (int64_t)len;
  }
  n->anchor_t = t;
  n->anchor_ct = ct;
}

static double period_ns(node_t *n) { return reg(n, R_PERIOD) / 268435456.0; }

static double engine_land(node_t *n, double t) {
  return t + (role(n) == FSY_ROLE_CM ? STEP_LAND_CM : STEP_LAND_SM);
}

// Steps taken at one instant add up, so the clock before them stays known.
static void note_step(node_t *n, double t, double step, double late) {
  if (n->last_step_t == t) {
    n->last_step += step;
    if (late > n->last_step_late) n->last_step_late = late;
    return;
  }
  n->last_step_t = t;
  n->last_step = step;
  n->last_step_late = late;
}

static void step_clock(node_t *n, double t, double step, double late) {
  set_ct(n, t, ct_at(n, t) + step);
  note_step(n, t, step, late);
}

// STATES
static void clear_window(node_t *n) {
  n->best.valid = 0;
  n->async_best.valid = 0;
  n->async_memb = 0;
}

static void set_state(node_t *n, double t, int next, double early, double late) {
  fsy_event event;
  int previous = n->state;
  memset(&event, 0, sizeof event);
  event.kind = FSY_EV_STATE;
  event.t = t;
  event.t_early = early;
  event.t_late = late;
  event.from = previous;
  event.to = next;
  if (next != previous) n->from_state = previous;
  n->state = next;
  n->state_t = t;
  n->ca_send = NEVER;
  n->ca_deadline = NEVER;
  n->listen_deadline = NEVER;
  n->cs_next = NEVER;
  if (next == FSY_INTEGRATE && role(n) == FSY_ROLE_SM)
    n->listen_deadline = t + reg(n, R_LISTEN_TIMEOUT);
  if (next == FSY_COLD_START && role(n) == FSY_ROLE_SM) {
    send_timed(n, t, FSY_CS);
    n->cs_next = t + reg(n, R_CS_PERIOD);
  }
  if (next == FSY_CA_WAIT) n->ca_deadline = t + reg(n, R_CA_TIMEOUT);
  if (next != FSY_SYNC && next != FSY_STABLE) {
    n->stable_run = 0;
    n->loss_run = 0;
    clear_window(n);
  }
  emit(n, &event);
}

static void discard_ca(node_t *n) {
  int i;
  for (i = 0; i < NUM_PROC; i++)
    if (n->proc[i].busy && n->proc[i].type == FSY_CA) n->proc[i].busy = 0;
  for (i = 0; i < MAX_RESULTS; i++)
    if (n->res[i].valid && n->res[i].type == FSY_CA) n->res[i].valid = 0;
}

// Integrate (or align, with cycle 0 and cluster time 0) so that tp lies at TS.
static void integrate(node_t *n, double t, double tp, int cycle, int64_t ctime) {
  int was = n->state;
  double before = (double)n->ctime + ct_at(n, t);
  n->cycle = cycle;
  n->ctime = ctime;
  set_ct(n, t, ts(n) + (t - tp));
  note_step(n, t, (double)n->ctime + n->anchor_ct - before, engine_land(n, t));
  n->skip_ctime = ctime;
  n->dispatch_done = INT64_MIN;
  n->corr_done = INT64_MIN;
  n->stable_run = 0;
  n->loss_run = 0;
  clear_window(n);
  if (role(n) == FSY_ROLE_CM && was == FSY_COLD_START) discard_ca(n);
  set_state(n, t, FSY_SYNC, t - 100.0, t + 2000.0);
}

// ACCEPTANCE
static void use_point(node_t *n, double t, double tp, int cycle, int64_t ctime, uint32_t memb) {
  double ctp = ct_at(n, t) - (t - tp);
  double lo = ts(n) - pi_ns(n);
  double hi = ts(n) + pi_ns(n);
  point_t point;
  point.valid = 1;
  point.cycle = cycle;
  point.memb = memb;
  point.ctime = ctime;
  point.tp = tp;
  point.ctp = ctp;
  if (cycle == n->cycle && ctime == n->ctime &&
      (fabs(ctp - lo) < EDGE_GUARD || fabs(ctp - hi) < EDGE_GUARD)) {
    n->ambiguous = 1;
    note(n, t, "acceptance window edge");
  }
  if (cycle == n->cycle && ctime == n->ctime && ctp >= lo && ctp <= hi) {
    if (!n->best.valid || bits(memb) > bits(n->best.memb)) n->best = point;
    return;
  }
  n->async_memb |= memb;
  if (!n->async_best.valid || bits(memb) > bits(n->async_best.memb)) n->async_best = point;
}

static void correction_point(node_t *n, double t) {
  fsy_event event;
  int hi_mode = high_integrity(n);
  uint32_t best_memb = n->best.valid ? n->best.memb : 0;
  memset(&event, 0, sizeof event);
  n->corr_done = n->ctime;
  event.kind = FSY_EV_CORR;
  event.t = t;
  event.cycle = n->cycle;
  event.ctime = n->ctime;
  if (n->skip_ctime == n->ctime) {
    event.evaluated = 0;
    clear_window(n);
    emit(n, &event);
    return;
  }
  event.evaluated = 1;
  event.has_best = n->best.valid;
  event.sync_count = bits(best_memb & mask(n));
  event.async_count = bits(n->async_memb & mask(n) & ~best_memb);
  event.ambiguous = n->ambiguous;
  n->ambiguous = 0;
  if (n->best.valid) {
    double step = ts(n) - n->best.ctp;
    int64_t limit = reg(n, R_RATE_LIMIT);
    int64_t delta = (int64_t)floor(step * 65536.0) >> (reg(n, R_RATE) & 31);
    event.step = step;
    step_clock(n, t, step, engine_land(n, t));
    n->trim += delta;
    if (n->trim > limit) n->trim = limit;
    if (n->trim < -limit) n->trim = -limit;
    if (role(n) == FSY_ROLE_CM && !hi_mode)
      send(n, t, FSY_IN, n->best.cycle, n->best.ctime, n->best.memb, n->best.tp, t + TX_SLACK, 0);
  }
  event.clique = event.sync_count < event.async_count;
  event.loss = event.sync_count < int_threshold(n);
  emit(n, &event);

  if (event.clique) {
    n->clique_count++;
    if (hi_mode) {
      point_t chosen = n->async_best;
      if (chosen.valid && bits(chosen.memb) >= int_threshold(n)) {
        note(n, t, "integrate on asynchronous point");
        integrate(n, t, chosen.tp, chosen.cycle, chosen.ctime);
      } else {
        set_state(n, t, FSY_INTEGRATE, t - 100.0, t + 2000.0);
      }
    } else if (role(n) == FSY_ROLE_SM) {
      set_state(n, t, FSY_COLD_START, t - 100.0, t + 2000.0);
    } else {
      set_state(n, t, FSY_INTEGRATE, t - 100.0, t + 2000.0);
    }
    clear_window(n);
    return;
  }

  n->loss_run = event.loss ? n->loss_run + 1 : 0;
  if (n->loss_run >= loss_cycles(n)) {
    n->loss_count++;
    set_state(n, t, FSY_INTEGRATE, t - 100.0, t + 2000.0);
    clear_window(n);
    return;
  }
  if (event.sync_count >= stable_threshold(n)) {
    n->stable_run++;
    if (n->state == FSY_SYNC && n->stable_run >= stable_cycles(n))
      set_state(n, t, FSY_STABLE, t - 100.0, t + 2000.0);
  } else {
    n->stable_run = 0;
    if (n->state == FSY_STABLE) set_state(n, t, FSY_SYNC, t - 100.0, t + 2000.0);
  }
  clear_window(n);
}

// COMPRESSION
static void close_process(node_t *n, process_t *p) {
  double s[MAX_POINTS];
  int i, j, d, f = fault_f(n);
  double tcc;
  for (i = 0; i < p->k; i++) s[i] = p->offset[i];
  for (i = 1; i < p->k; i++)
    for (j = i; j > 0 && s[j - 1] > s[j]; j--) {
      double swap = s[j];
      s[j] = s[j - 1];
      s[j - 1] = swap;
    }
  d = (p->k - 1) / 2;
  if (d > f) d = f;
  tcc = (s[d] + s[p->k - 1 - d]) / 2.0;
  for (i = 0; i < MAX_RESULTS; i++)
    if (!n->res[i].valid) break;
  if (i == MAX_RESULTS) {
    fprintf(stderr, "fsy: node %d result list full\n", node_id(n));
    abort();
  }
  n->res[i].valid = 1;
  n->res[i].type = p->type;
  n->res[i].cycle = p->cycle;
  n->res[i].ctime = p->ctime;
  n->res[i].memb = p->memb;
  n->res[i].tcp = p->tp1 + (f + 1) * obs(n) + tco(n) + tcc;
  p->busy = 0;
}

static void compress(node_t *n, double t, record_t *r) {
  int i, free_slot = -1;
  process_t *p;
  for (i = 0; i < NUM_PROC; i++) {
    p = &n->proc[i];
    if (!p->busy) {
      if (free_slot < 0) free_slot = i;
      continue;
    }
    if (p->type == r->type && p->cycle == r->cycle && p->ctime == r->ctime) {
      if (fabs(r->tp - (p->tp1 + p->window * obs(n))) < EDGE_GUARD ||
          (p->window > 1 && fabs(r->tp - (p->tp1 + (p->window - 1) * obs(n))) < EDGE_GUARD)) {
        n->ambiguous = 1;
        note(n, t, "observation window edge");
      }
      if (p->memb & r->memb) return;
      if (p->k < MAX_POINTS) p->offset[p->k++] = r->tp - p->tp1;
      p->got[p->window]++;
      p->memb |= r->memb;
      return;
    }
  }
  for (i = 0; i < NUM_PROC; i++)
    if (n->proc[i].busy && (n->proc[i].opener & r->memb)) free_slot = -1;
  if (free_slot < 0) {
    drop(n, t, r->port, WHY_NO_PROCESS);
    return;
  }
  p = &n->proc[free_slot];
  memset(p, 0, sizeof *p);
  p->busy = 1;
  p->type = r->type;
  p->cycle = r->cycle;
  p->ctime = r->ctime;
  p->tp1 = r->tp;
  p->window = 1;
  p->got[1] = 1;
  p->k = 1;
  p->offset[0] = 0.0;
  p->memb = r->memb;
  p->opener = r->memb;
}

static void window_end(node_t *n, process_t *p) {
  int last = fault_f(n) + 1;
  if ((p->window == 1 && p->k < 2) || (p->window >= 2 && p->got[p->window] == 0) ||
      p->window >= last) {
    close_process(n, p);
    return;
  }
  p->window++;
}

static void result_ready(node_t *n, double t, result_t *r) {
  int thr = int_threshold(n);
  int hi_mode = high_integrity(n);
  r->valid = 0;
  if (r->type == FSY_IN) {
    if (n->state == FSY_INTEGRATE || n->state == FSY_COLD_START) {
      send(n, t, FSY_IN, r->cycle, r->ctime, r->memb, r->tcp, t + TX_SLACK, 0);
      if (bits(r->memb) >= thr) integrate(n, t, r->tcp, r->cycle, r->ctime);
    } else if (synced(n)) {
      if (hi_mode) send(n, t, FSY_IN, r->cycle, r->ctime, r->memb, r->tcp, t + TX_SLACK, 0);
      use_point(n, t, r->tcp, r->cycle, r->ctime, r->memb);
    }
    return;
  }
  if (r->type == FSY_CA && n->state == FSY_COLD_START) {
    if (bits(r->memb) >= thr) {
      send(n, t, FSY_CA, 0, 0, r->memb, r->tcp, t + TX_SLACK, 0);
      integrate(n, t, r->tcp, 0, 0);
    } else {
      // The specification does not say whether a CA below the threshold leaves.
      send(n, t, FSY_CA, 0, 0, r->memb, r->tcp, t + TX_SLACK, 1);
    }
  }
}

// RELEASE OF A PERMANENT RECORD
static void release_sm(node_t *n, double t, record_t *r) {
  int thr = int_threshold(n);
  int is_sm = role(n) == FSY_ROLE_SM;
  switch (r->type) {
    case FSY_IN:
      if (n->state == FSY_INTEGRATE || (is_sm && n->state == FSY_COLD_START)) {
        if (bits(r->memb) >= thr) integrate(n, t, r->tp, r->cycle, r->ctime);
      } else if (synced(n)) {
        use_point(n, t, r->tp, r->cycle, r->ctime, r->memb);
      }
      break;
    case FSY_CS:
      if (!is_sm || (n->state != FSY_INTEGRATE && n->state != FSY_COLD_START)) break;
      if (high_integrity(n) && (r->memb & (1u << sm_index(n)))) break;
      set_state(n, t, FSY_CA_WAIT, t - 100.0, t + 2000.0);
      n->ca_send = r->tp + reg(n, R_CA_OFFSET);
      n->ca_ref = NEVER;
      break;
    case FSY_CA:
      if (is_sm && n->state == FSY_CA_WAIT && n->ca_ref < NEVER && bits(r->memb) >= thr) {
        double expect = n->ca_ref + 2.0 * dmax(n) + (fault_f(n) + 1) * obs(n) + tco(n);
        if (fabs(fabs(r->tp - expect) - pi_ns(n)) < EDGE_GUARD) {
          n->ambiguous = 1;
          note(n, t, "CA window edge");
        }
        if (fabs(r->tp - expect) <= pi_ns(n)) integrate(n, t, r->tp, 0, 0);
      }
      break;
  }
}

static void release_cm(node_t *n, double t, record_t *r) {
  int next = (n->cycle + 1) % cluster_len(n);
  switch (r->type) {
    case FSY_IN:
      if (n->state == FSY_INTEGRATE || n->state == FSY_COLD_START ||
          (synced(n) && (r->cycle == n->cycle || r->cycle == next)))
        compress(n, t, r);
      break;
    case FSY_CA:
      if (n->state == FSY_COLD_START) compress(n, t, r);
      break;
  }
}

static void release(node_t *n, double t, record_t *r) {
  r->released = 1;
  if (n->state == FSY_DISABLED) return;
  if (role(n) == FSY_ROLE_CM)
    release_cm(n, t, r);
  else
    release_sm(n, t, r);
}

// EVENT LOOP
enum { EV_NONE, EV_WINDOW, EV_RELEASE, EV_RESULT, EV_WRAP, EV_DISPATCH, EV_CORR, EV_LISTEN, EV_CS,
       EV_CA_SEND, EV_CA_TIMEOUT };

static double crossing(node_t *n, double target) {
  double ct = ct_at(n, n->now);
  if (ct >= target) return NEVER;
  return n->now + (target - ct) / rate(n);
}

static void run_event(node_t *n, int kind, int index, double t) {
  switch (kind) {
    case EV_WINDOW:
      window_end(n, &n->proc[index]);
      break;
    case EV_RELEASE:
      release(n, t, &n->rec[index]);
      break;
    case EV_RESULT:
      result_ready(n, t, &n->res[index]);
      break;
    case EV_WRAP:
      n->anchor_t = t;
      n->anchor_ct = cycle_len(n);
      set_ct(n, t, cycle_len(n));
      break;
    case EV_DISPATCH:
      n->dispatch_done = n->ctime;
      if (high_integrity(n) && n->last_in_ctime == n->ctime) break;
      n->last_in_ctime = n->ctime;
      send(n, t, FSY_IN, n->cycle, n->ctime, 1u << sm_index(n), t, t + TX_SLACK, 0);
      break;
    case EV_CORR:
      correction_point(n, t);
      break;
    case EV_LISTEN:
      set_state(n, t, FSY_COLD_START, t - 100.0, t + 2000.0);
      break;
    case EV_CS:
      send_timed(n, t, FSY_CS);
      n->cs_next = t + reg(n, R_CS_PERIOD);
      break;
    case EV_CA_SEND:
      send(n, t, FSY_CA, 0, 0, 1u << sm_index(n), t, t + TX_SLACK, 0);
      n->ca_ref = t;
      n->ca_send = NEVER;
      break;
    case EV_CA_TIMEOUT:
      set_state(n, t, n->from_state, t - 100.0, t + 2000.0);
      break;
  }
}

static void consider(double t, int kind, int index, double *best_t, int *best_kind,
                     int *best_index) {
  if (t < *best_t) {
    *best_t = t;
    *best_kind = kind;
    *best_index = index;
  }
}

void fsy_advance(int node, double t) {
  node_t *n = get(node);
  long guard = 0;
  if (t < n->now) return;
  for (;;) {
    double when = NEVER;
    int kind = EV_NONE, index = 0, i;
    for (i = 0; i < NUM_PROC; i++)
      if (n->proc[i].busy)
        consider(n->proc[i].tp1 + n->proc[i].window * obs(n), EV_WINDOW, i, &when, &kind, &index);
    for (i = 0; i < n->rec_top; i++)
      if (n->rec[i].used && !n->rec[i].released)
        consider(n->rec[i].tp, EV_RELEASE, i, &when, &kind, &index);
    for (i = 0; i < MAX_RESULTS; i++)
      if (n->res[i].valid) consider(n->res[i].tcp, EV_RESULT, i, &when, &kind, &index);
    if (n->state != FSY_DISABLED) {
      consider(crossing(n, cycle_len(n)), EV_WRAP, 0, &when, &kind, &index);
      if (synced(n)) {
        if (role(n) == FSY_ROLE_SM && n->dispatch_done != n->ctime)
          consider(crossing(n, reg(n, R_DISPATCH)), EV_DISPATCH, 0, &when, &kind, &index);
        if (n->corr_done != n->ctime)
          consider(crossing(n, ts(n) + pi_ns(n)), EV_CORR, 0, &when, &kind, &index);
      }
      consider(n->listen_deadline, EV_LISTEN, 0, &when, &kind, &index);
      consider(n->cs_next, EV_CS, 0, &when, &kind, &index);
      consider(n->ca_send, EV_CA_SEND, 0, &when, &kind, &index);
      consider(n->ca_deadline, EV_CA_TIMEOUT, 0, &when, &kind, &index);
    }
    if (kind == EV_NONE || when >= t) break;
    if (when < n->now) when = n->now;
    n->now = when;
    run_event(n, kind, index, when);
    if (++guard > 1000000) {
      fprintf(stderr, "fsy: node %d event loop stuck at %.1f\n", node, n->now);
      abort();
    }
  }
  n->now = t;
}

// REGISTERS
void fsy_set_listener(fsy_listener listener, void *context) {
  listener_fn = listener;
  listener_ctx = context;
}

void fsy_reset(int node) {
  node_t *n;
  size_t i;
  if (node < 0 || node >= FSY_MAX_NODES) return;
  n = &nodes[node];
  memset(n, 0, sizeof *n);
  for (i = 0; i < sizeof reset_values / sizeof reset_values[0]; i++)
    n->reg[reset_values[i][0] >> 2] = reset_values[i][1];
  n->state = FSY_DISABLED;
  n->from_state = FSY_INTEGRATE;
  n->listen_deadline = NEVER;
  n->cs_next = NEVER;
  n->ca_send = NEVER;
  n->ca_ref = NEVER;
  n->ca_deadline = NEVER;
  n->dispatch_done = INT64_MIN;
  n->corr_done = INT64_MIN;
  n->skip_ctime = INT64_MIN;
  n->last_in_ctime = INT64_MIN;
  n->last_step_t = -NEVER;
  n->last_step_late = -NEVER;
  node_ready[node] = 1;
}

void fsy_write(int node, int addr, int data, double t) {
  node_t *n = get(node);
  uint32_t value = (uint32_t)data;
  int was_on, now_on;
  fsy_advance(node, t);
  if (addr >= R_PORT_BASE && addr < R_PORT_BASE + 8 * 32) {
    if (((addr - R_PORT_BASE) & 31) == 0) n->static_delay[(addr - R_PORT_BASE) >> 5] = value;
    return;
  }
  if (addr == R_SW_STEP) {
    step_clock(n, t, (double)(int32_t)value, t + SW_STEP_LAND * period_ns(n));
    return;
  }
  if (addr == R_CLIQUE_COUNT) {
    n->clique_count = 0;
    return;
  }
  if (addr == R_LOSS_COUNT) {
    n->loss_count = 0;
    return;
  }
  if (addr < 0 || addr >= 0xC0) return;
  was_on = engine_en(n) && role(n) != FSY_ROLE_STANDALONE;
  n->reg[addr >> 2] = value;
  now_on = engine_en(n) && role(n) != FSY_ROLE_STANDALONE;
  if (!was_on && now_on) set_state(n, t, FSY_INTEGRATE, t - 100.0, t + 2000.0);
  if (was_on && !now_on) set_state(n, t, FSY_DISABLED, t - 100.0, t + 2000.0);
}

// INPUT
static uint64_t be(const unsigned char *p, int len) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < len; i++) value = (value << 8) | p[i];
  return value;
}

void fsy_rx(int node, int port, double tr, int vl_kind, int sm_bit, const unsigned char *frame,
            int len) {
  node_t *n = get(node);
  int type, cycle, is_sm_side, held_port = 0, held_all = 0, i, slot = -1;
  uint32_t memb;
  double limit, dt, tp;
  if (len < 48) return;
  fsy_advance(node, tr);
  if (n->state == FSY_DISABLED) return;
  is_sm_side = role(n) == FSY_ROLE_SM || role(n) == FSY_ROLE_SC;
  if ((is_sm_side && vl_kind != 2) || (role(n) == FSY_ROLE_CM && vl_kind != 1)) return;

  // checks in fate-table order
  type = frame[24] >> 4;
  cycle = (int)be(frame + 14, 4);
  memb = (uint32_t)be(frame + 18, 4);
  if (be(frame + 12, 2) != (reg(n, R_PCF_ETYPE) & 0xFFFF) || (frame[24] & 0x0F) ||
      (type != FSY_IN && type != FSY_CS && type != FSY_CA) || frame[23] != domain(n) ||
      frame[22] != priority(n) || (uint32_t)cycle >= (uint32_t)cluster_len(n) || memb == 0 ||
      (type == FSY_CS && bits(memb) != 1)) {
    drop(n, tr, port, WHY_PCF_INVALID);
    return;
  }
  if ((vl_kind == 1 && memb != (1u << sm_bit)) || (vl_kind == 2 && (memb & ~mask(n)))) {
    drop(n, tr, port, WHY_PCF_SOURCE);
    return;
  }
  limit = (type == FSY_CS && is_sm_side) ? 2.0 * dmax(n) : dmax(n);
  dt = (double)be(frame + 32, 8) / 65536.0;
  if (dt > limit) {
    drop(n, tr, port, WHY_PCF_TC);
    return;
  }
  tp = tr + limit - dt;

  // A CM relays a CS at once, without waiting for its permanence point.
  if (type == FSY_CS && role(n) == FSY_ROLE_CM) {
    if (n->state == FSY_INTEGRATE || n->state == FSY_COLD_START) {
      send(n, tr, FSY_CS, 0, 0, memb, tr - dt, tr + TX_SLACK, 0);
      if (n->state == FSY_INTEGRATE)
        set_state(n, tr, FSY_COLD_START, tr - 100.0, tp + PQ_LAG + 2000.0);
    }
    return;
  }

  // permanence queue, each record held from arrival to release plus the lag
  while (n->rec_top > 0 && !n->rec[n->rec_top - 1].used) n->rec_top--;
  for (i = 0; i < MAX_RECORDS; i++) {
    record_t *r = &n->rec[i];
    if (r->used && r->released && r->tp + PQ_LAG <= tr) r->used = 0;
    if (!r->used) {
      if (slot < 0) slot = i;
      continue;
    }
    held_all++;
    if (r->port == port) held_port++;
  }
  if (held_all >= PQ_DEPTH || held_port >= pq_limit(n) || slot < 0) {
    drop(n, tr, port, WHY_PQ_FULL);
    return;
  }
  n->rec[slot].used = 1;
  n->rec[slot].released = 0;
  if (slot >= n->rec_top) n->rec_top = slot + 1;
  n->rec[slot].port = port;
  n->rec[slot].type = type;
  n->rec[slot].cycle = cycle;
  n->rec[slot].memb = memb;
  n->rec[slot].ctime = (int64_t)be(frame + 40, 8);
  n->rec[slot].tr = tr;
  n->rec[slot].tp = tp;
}

// OBSERVERS
int fsy_state(int node) { return get(node)->state; }
int fsy_cycle(int node) { return get(node)->cycle; }
int64_t fsy_cluster_time(int node) { return get(node)->ctime; }
double fsy_cycle_time(int node) {
  node_t *n = get(node);
  return ct_at(n, n->now);
}
int64_t fsy_sync_time(int node) {
  node_t *n = get(node);
  return n->ctime + (int64_t)floor(ct_at(n, n->now));
}
double fsy_now(int node) { return get(node)->now; }
double fsy_last_step_time(int node) { return get(node)->last_step_t; }
double fsy_last_step(int node) { return get(node)->last_step; }
double fsy_last_step_late(int node) { return get(node)->last_step_late; }
int64_t fsy_sync_time_before(int node, double lag) {
  node_t *n = get(node);
  return n->ctime + (int64_t)floor(ct_at(n, n->now - lag));
}
double fsy_next_correction(int node) {
  node_t *n = get(node);
  if (!synced(n) || n->corr_done == n->ctime) return NEVER;
  return crossing(n, ts(n) + pi_ns(n));
}
int fsy_clique_count(int node) { return get(node)->clique_count; }
int fsy_loss_count(int node) { return get(node)->loss_count; }

const char *fsy_state_name(int state) {
  static const char *names[] = {"DISABLED", "INTEGRATE", "COLD_START", "CA_WAIT", "SYNC", "STABLE"};
  return state >= 0 && state <= 5 ? names[state] : "?";
}

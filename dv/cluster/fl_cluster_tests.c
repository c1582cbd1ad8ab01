#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../model/fl_sync_model.h"
#include "fl_cluster.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NODES FLK_NODES
#define CM1 FLK_CM1
#define CM2 FLK_CM2
#define SM1 FLK_SM1
#define SM2 FLK_SM2
#define SM3 FLK_SM3
#define SM4 FLK_SM4
#define INT_CYCLE FLK_INT_CYCLE
#define CHECK_CYCLES 400  // checker period, below 1 us
#define POLL_CYCLES 850

// REGISTERS
#define REG_ID 0x000
#define REG_CTRL 0x008
#define REG_NODE 0x00C
#define REG_MARKER 0x014
#define REG_PCF_VL 0x018
#define REG_SRC_MAC_LO 0x01C
#define REG_SRC_MAC_HI 0x020
#define REG_MASTER_MASK 0x024
#define REG_PERIOD 0x028
#define REG_PCF_PORTS 0x02C
#define REG_OBS_WINDOW 0x040
#define REG_DMAX 0x044
#define REG_TCO 0x048
#define REG_PI 0x04C
#define REG_CYCLE_LEN 0x050
#define REG_CLUSTER_LEN 0x054
#define REG_DISPATCH 0x058
#define REG_CA_OFFSET 0x05C
#define REG_CS_PERIOD 0x060
#define REG_LISTEN_TIMEOUT 0x064
#define REG_CA_TIMEOUT 0x068
#define REG_THRESH 0x06C
#define REG_RATE 0x070
#define REG_RATE_LIMIT 0x074
#define REG_PQ_LIMIT 0x078
#define REG_STATUS 0x0C0
#define REG_LAST_CORR 0x0C4
#define REG_MEMB_COUNTS 0x0C8
#define REG_CLIQUE_COUNT 0x0CC
#define REG_LOSS_COUNT 0x0D0
#define REG_SW_STEP 0x0EC
#define REG_RATE_TRIM 0x0F0
#define REG_PORT_BASE 0x100
#define REG_DROP_BASE 0x400
#define WIN_VL 0x10000
#define WIN_POL 0x34000

// CLUSTER SETTINGS
#define P_NS 1000
#define DMAX_NS 30000
#define TCO_NS 1000
#define PI_NS 1000
#define CYCLE_NS 100000
#define DISPATCH_NS 2000
#define CA_OFFSET_NS 1000
#define CS_PERIOD_NS 100000
#define LISTEN_NS 300000
#define LISTEN_COLD_NS 20000  // power-up listen time-out of the experiments
#define CA_TIMEOUT_NS 200000
#define THRESH 0x04030302  // loss 4, stable cycles 3, stable 3, integrate 2
#define TS_SM (DISPATCH_NS + 2 * DMAX_NS + 2 * P_NS + TCO_NS)
#define TS_CM (DISPATCH_NS + DMAX_NS + 2 * P_NS + TCO_NS)
#define MARKER 0xABCDEF01u
#define NODE_FIELDS ((5 << 16) | (3 << 8))  // priority 5, domain 3
#define FAULT_STEP (-21 * 50)
#define OFFSET_NS 3000000000LL  // 3,750 cluster cycles

// RATE CORRECTION
// SHIFT 5 gives each node a loop gain of 42,500 x 2^-17 = 0.32 of a step per integration
// cycle. An SM and its CM correct against each other, so their rate difference sees twice
// that. SHIFT 4 would make it 1.3, and because the IN is measured about half a cycle before
// the correction point such a loop rings for many cycles. SHIFT 3 diverges.
#define RATE_SHIFT 5
#define NOMINAL_PERIOD (268435456.0 * (1e9 / 425e6))  // 2^-28 ns
// The cluster rate lies inside the 5e-4 spread of the oscillators, so a trim of 5e-4 of the
// period lets any node follow it.
#define RATE_LIMIT 315806
#define RATE_SETTLED 5e-5  // 5 ns of drift per integration cycle
// A trim E off the model's moves o_sync_time E x 42,500 x 2^-28 ns from the model in one
// integration cycle, so E is held to what keeps that within the 4 ns of the clock check.
#define TRIM_TOLERANCE 25264
#define RATE_READ_NS 85000  // cycle time of the trim reads, clear of every correction
#define RATE_FIRST 4        // integration cycles 1 to 4 against the last 8
#define RATE_LAST 8
#define SETTLED_CYCLES 16
#define MAX_WINDOW 64

// APB OPERATION TAGS
// Tags from TAG_CLIQUE on are the final reads.
enum {
  TAG_NONE, TAG_ID, TAG_STATUS, TAG_CORR, TAG_COUNTS, TAG_MEMBERS, TAG_TRIM, TAG_STEP, TAG_CLIQUE,
  TAG_LOSS, TAG_DROP
};

// ACTIONS
enum {
  A_RESET = 1,
  A_RELEASE,
  A_FAULTY,
  A_STEP,
  A_WAIT_VALID,
  A_MEMBERS,
  A_CS_TC,
  A_BABBLE,
  A_FORGE_NEXT,
  A_FORGE_RANDOM,
  A_LYING_CM,
  A_LYING_DROPS,
  A_REARM,
  A_WAIT_SYNC,
  A_STRAY_CS,
  A_SEEN_COLD_START,
  A_ENABLE_ALL,
  A_CHECK_OFFSET,
  A_RATE_READ
};

typedef struct {
  int write, addr, data, tag, extra;
} apb_op_t;

#define APB_DEPTH 256
typedef struct {
  apb_op_t op[APB_DEPTH];
  int head, count;
  int busy;
  apb_op_t current;
  int polling;
  long long next_poll;
  int poll_status, poll_corr;
  int final_clique;
  int shown_state;
  int hold_reset;
  int in_reset;
  int enable_after_config;
  int was_valid;
  long long first_valid;
  long long time;
  int valid;
} core_t;

typedef struct {
  int used;
  long long at;
  int kind, node, a;
  long long b;
} action_t;

#define MAX_ACTIONS 256
static core_t core[NODES];
static action_t actions[MAX_ACTIONS];
static char test_name[64];
static int verbose;
static int high_integrity;
static int test_kind;
static int min_delay = 500, max_delay = 25000;
static long long window;
static long long sync_deadline;
static long long max_cycles;
static long long sync_seen = -1;
static long long sync_base;  // cluster integration cycle at the first SYNC of all
static int watched = -1;
static int watch_phase;  // 1 until the node leaves the precision, 2 until it is back
static int faults;
static long long fault_cycle[4], fault_left[4], fault_back[4];
static double fault_worst[4];
static long long final_at = -1;
static int final_pending = -1;
static int finished;
static char verdict[320];
static uint64_t rng = 88172645463325252ull;
static const char *names[NODES] = {"CM1", "CM2", "SM1", "SM2", "SM3", "SM4"};
static const double rho[NODES] = {-2.5e-4, -0.5e-4, -1.5e-4, 0.5e-4, 1.5e-4, 2.5e-4};

enum {
  T_EXP1, T_EXP2, T_EXP3, T_EXP4, T_EXP5, T_EXP6, T_STAGGERED, T_RELAYED, T_BABBLING, T_LYING_TIME,
  T_LYING_CM, T_REMNANT, T_CM_REJOIN, T_COLD_START, T_EXP5_STANDARD, T_CLOCK_OFFSET, T_RATE
};

// The watchdog ends a test that is not in SYNC by sync_by, or that runs past its
// last scripted event after SYNC plus the checked cycles and 100 us for the final reads.
typedef struct {
  const char *name;
  int experiment;
  int high_integrity;
  int listen_ns;  // LISTEN_TIMEOUT until the cluster first reaches SYNC
  int window;     // integration cycles checked after SYNC
  int span;       // integration cycles from SYNC to the end of the script
  int sync_by;    // us
  int rate;       // rate correction on
} test_t;

static const test_t tests[] = {
    {"exp1", 1, 0, LISTEN_COLD_NS, 32, 32, 600, 0},
    {"exp2", 1, 0, LISTEN_COLD_NS, 32, 32, 600, 0},
    {"exp3", 1, 0, LISTEN_COLD_NS, 32, 32, 600, 0},
    {"exp4", 1, 0, LISTEN_COLD_NS, 32, 32, 600, 0},
    {"exp5", 1, 1, LISTEN_COLD_NS, 32, 32, 600, 0},
    {"exp6", 1, 1, LISTEN_COLD_NS, 32, 32, 600, 0},
    {"staggered_power_up", 0, 0, LISTEN_NS, 12, 12, 1500, 0},
    {"relayed_cs_two_hops", 0, 0, LISTEN_NS, 12, 12, 1500, 0},
    {"babbling_sm", 0, 0, LISTEN_NS, 12, 12, 1500, 0},
    {"lying_cluster_time", 0, 0, LISTEN_NS, 12, 12, 1500, 0},
    {"lying_cm", 0, 0, LISTEN_NS, 12, 12, 1500, 0},
    {"remnant", 0, 0, LISTEN_NS, 12, 42, 1500, 0},
    {"cm_rejoin", 0, 0, LISTEN_NS, 12, 12, 1500, 0},
    {"cold_start", 0, 0, LISTEN_NS, 4, 4, 1500, 0},
    {"exp5_standard", 1, 0, LISTEN_COLD_NS, 32, 32, 600, 0},
    {"clock_offset_seconds", 0, 0, LISTEN_COLD_NS, 12, 12, 600, 0},
    {"rate_correction", 1, 0, LISTEN_COLD_NS, 32, 32, 600, 1},
};
#define TEST_COUNT ((int)(sizeof tests / sizeof tests[0]))

static long long us(double value) { return (long long)(value * 425.0 + 0.5); }

static unsigned draw(unsigned range) {
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return (unsigned)(rng % range);
}

// Integration cycle of the cluster, counted from the one in which all nodes first were in SYNC.
static long long cluster_cycle(void) {
  int n;
  for (n = 0; n < NODES; n++)
    if (!flk_faulty(n) && core[n].valid) return core[n].time / CYCLE_NS - sync_base;
  return -1;
}

// RATE TRIM RECORD
static int trim_read[NODES][MAX_WINDOW];
static int step_read[NODES][MAX_WINDOW];  // LAST_CORR, ns x 2^16
static int read_done[NODES][MAX_WINDOW];
static long long model_trim[NODES];
static int model_known[NODES];
static int model_sampled[NODES];
static double model_clock[NODES], model_now[NODES];
static int trim_largest[NODES];
static long long trim_checks, trim_worst_error;
static long long rule_checks;
static double step_worst_error;
static double settled_worst;
static int settled_samples;

static uint32_t period_of(int n) { return (uint32_t)(NOMINAL_PERIOD * (1.0 + rho[n]) + 0.5); }

// Rate of node n's synchronized clock against true time, less one.
static double clock_rate(int n, int trim) {
  return (period_of(n) + (double)trim) / NOMINAL_PERIOD - 1.0;
}

// The model does not export its trim, so it is taken from the slope of the model's clock
// between two checks with no step in between.
static void model_rates(void) {
  int n;
  for (n = 0; n < NODES; n++) {
    double now, clock;
    if (core[n].in_reset) {
      model_sampled[n] = 0;
      model_known[n] = 0;
      continue;
    }
    now = fsy_now(n);
    clock = (double)fsy_cluster_time(n) + fsy_cycle_time(n);
    if (model_sampled[n] && now > model_now[n] && fsy_last_step_time(n) < model_now[n]) {
      double slope = (clock - model_clock[n]) / (now - model_now[n]);
      model_trim[n] = llround((slope - 1.0) * period_of(n));
      model_known[n] = 1;
    }
    model_sampled[n] = 1;
    model_clock[n] = clock;
    model_now[n] = now;
  }
}

static void trim_seen(int n, int value) {
  long long k = cluster_cycle(), error;
  char text[200];
  if (abs(value) > RATE_LIMIT) {
    snprintf(text, sizeof text, "%s RATE_TRIM %d beyond the limit of %d", names[n], value,
             RATE_LIMIT);
    flk_fail(text);
  }
  if (abs(value) > trim_largest[n]) trim_largest[n] = abs(value);

  if (!model_known[n]) {
    snprintf(text, sizeof text, "%s RATE_TRIM read with no model trim to compare", names[n]);
    flk_fail(text);
  } else {
    error = llabs(value - model_trim[n]);
    trim_checks++;
    if (error > trim_worst_error) trim_worst_error = error;
    if (error > TRIM_TOLERANCE) {
      snprintf(text, sizeof text, "%s RATE_TRIM %d, the model has %lld", names[n], value,
               model_trim[n]);
      flk_fail(text);
    }
  }
  if (k >= 0 && k < MAX_WINDOW) {
    trim_read[n][k] = value;
    read_done[n][k] |= 1;
  }
}

// One correction lies between the reads of two cycles, so the trim must have moved by
// exactly this cycle's LAST_CORR shifted right, within the limit.
static void step_seen(int n, int value) {
  long long k = cluster_cycle(), expected;
  char text[200];
  if (k < 0 || k >= MAX_WINDOW) return;
  step_read[n][k] = value;
  read_done[n][k] |= 2;
  if (k < 1) return;
  if (fsy_now(n) - fsy_last_step_time(n) < CYCLE_NS) {
    double error = fabs(value / 65536.0 - fsy_last_step(n));
    if (error > step_worst_error) step_worst_error = error;
  }
  if (read_done[n][k - 1] != 3 || !(read_done[n][k] & 1)) return;
  expected = trim_read[n][k - 1] + (long long)floor(value / (double)(1 << RATE_SHIFT));
  if (expected > RATE_LIMIT) expected = RATE_LIMIT;
  if (expected < -RATE_LIMIT) expected = -RATE_LIMIT;
  rule_checks++;
  if (trim_read[n][k] != expected) {
    snprintf(text, sizeof text, "%s RATE_TRIM %d after a step of %d x 2^-16 ns from %d, "
             "expected %lld", names[n], trim_read[n][k], value, trim_read[n][k - 1], expected);
    flk_fail(text);
  }
}

static void settled_precision(void) {
  long long k = cluster_cycle();
  int n, m;
  if (k < tests[test_kind].window - SETTLED_CYCLES || k >= tests[test_kind].window) return;
  for (n = 0; n < NODES; n++) {
    if (!core[n].valid) return;
    for (m = n + 1; m < NODES; m++) {
      double d = (double)llabs(core[n].time - core[m].time);
      if (d > settled_worst) settled_worst = d;
    }
  }
  settled_samples++;
}

// APB QUEUES
static void apb_push(int n, int write, int addr, int data, int tag, int extra) {
  core_t *c = &core[n];
  apb_op_t *op;
  if (c->count == APB_DEPTH) {
    flk_fail("APB queue full");
    return;
  }
  op = &c->op[(c->head + c->count) % APB_DEPTH];
  op->write = write;
  op->addr = addr;
  op->data = data;
  op->tag = tag;
  op->extra = extra;
  c->count++;
}

static void wr(int n, int addr, int data) { apb_push(n, 1, addr, data, TAG_NONE, 0); }
static void rd(int n, int addr, int tag, int extra) { apb_push(n, 0, addr, 0, tag, extra); }
static void wr64(int n, int addr, uint64_t value) {
  wr(n, addr, (int)(uint32_t)value);
  wr(n, addr + 4, (int)(uint32_t)(value >> 32));
}

int flk_apb_request(int n, long long cycle, int *write, int *addr, int *data) {
  core_t *c = &core[n];
  (void)cycle;
  if (c->hold_reset || c->in_reset || c->busy || !c->count) return 0;
  c->current = c->op[c->head];
  c->head = (c->head + 1) % APB_DEPTH;
  c->count--;
  c->busy = 1;
  *write = c->current.write;
  *addr = c->current.addr;
  *data = c->current.data;
  return 1;
}

static void final_read_done(void) {
  if (final_pending > 0) final_pending--;
}

void flk_apb_done(int n, long long cycle, int rdata, int error) {
  core_t *c = &core[n];
  apb_op_t *op = &c->current;
  char text[160];
  if (!c->busy) return;
  c->busy = 0;
  if (error == 2) {
    if (op->tag >= TAG_CLIQUE) final_read_done();
    return;
  }
  if (error) {
    snprintf(text, sizeof text, "%s APB %s 0x%05x answered with an error", names[n],
             op->write ? "write" : "read", op->addr);
    flk_fail(text);
  }
  if (op->write) {
    if (!error) flk_apb_write(n, op->addr, op->data, cycle);
    return;
  }
  switch (op->tag) {
    case TAG_ID:
      if ((uint32_t)rdata != 0x464C5454u) {
        snprintf(text, sizeof text, "%s ID reads 0x%08x", names[n], rdata);
        flk_fail(text);
      }
      break;
    case TAG_STATUS:
      c->poll_status = rdata;
      if (n == watched && (rdata & 7) != c->shown_state) {
        printf("%.1f us %s STATUS state %d, integration cycle %lld\n", cycle * FLK_CYCLE_NS / 1000,
               names[n], rdata & 7, cluster_cycle());
        c->shown_state = rdata & 7;
      }
      break;
    case TAG_CORR:
      c->poll_corr = rdata;
      break;
    case TAG_COUNTS:
      if (c->polling) flk_poll(n, cycle, c->poll_status, c->poll_corr, rdata);
      break;
    case TAG_TRIM:
      trim_seen(n, rdata);
      break;
    case TAG_STEP:
      step_seen(n, rdata);
      break;
    case TAG_MEMBERS:
      if ((rdata & 63) != op->extra) {
        snprintf(text, sizeof text, "%s sync count %d, expected all %d members", names[n], rdata & 63,
                 op->extra);
        flk_fail(text);
      }
      break;
    case TAG_CLIQUE:
      c->final_clique = rdata;
      final_read_done();
      break;
    case TAG_LOSS:
      if (n == watched) printf("%s CLIQUE_COUNT %d, LOSS_COUNT %d\n", names[n], c->final_clique, rdata);
      flk_final_node(n, c->final_clique, rdata, 0, -1, 0);
      final_read_done();
      break;
    case TAG_DROP:
      flk_final_node(n, 0, 0, op->extra >> 8, op->extra & 255, rdata);
      final_read_done();
      break;
  }
}

// CONFIGURATION
static int pcf_vl(int n) { return n < SM1 ? 0x2200 + n : 0x1100 + n - SM1; }

static int ctrl_of(int n) { return (n < SM1 ? 2 : 0) | (high_integrity << 2) | (1 << 4); }

static uint64_t vl_entry(int in_port, int kind, int sm_bit, int tag, int policer) {
  return 1ull | (1ull << 1) | ((uint64_t)in_port << 3) | ((uint64_t)kind << 6) |
         ((uint64_t)sm_bit << 8) | ((uint64_t)tag << 16) | ((uint64_t)policer << 40);
}

static void configure(int n) {
  int cm = n < SM1, p, bank;
  int ports = cm ? 4 : 2;
  wr(n, REG_CTRL, ctrl_of(n));
  wr(n, REG_NODE, NODE_FIELDS | (cm ? 0 : n - SM1));
  wr(n, REG_MARKER, (int)MARKER);
  wr(n, REG_PCF_VL, pcf_vl(n));
  wr(n, REG_SRC_MAC_LO, 0x0A000000 + n);
  wr(n, REG_SRC_MAC_HI, 0x0002);
  wr(n, REG_MASTER_MASK, 0xF);
  wr(n, REG_PERIOD, (int)period_of(n));
  wr(n, REG_PCF_PORTS, cm ? 0x0F : 0x03);
  wr(n, REG_OBS_WINDOW, P_NS);
  wr(n, REG_DMAX, DMAX_NS);
  wr(n, REG_TCO, TCO_NS);
  wr(n, REG_PI, PI_NS);
  wr(n, REG_CYCLE_LEN, CYCLE_NS);
  wr(n, REG_CLUSTER_LEN, 8);
  wr(n, REG_DISPATCH, DISPATCH_NS);
  wr(n, REG_CA_OFFSET, CA_OFFSET_NS);
  wr(n, REG_CS_PERIOD, CS_PERIOD_NS);
  wr(n, REG_LISTEN_TIMEOUT, sync_seen < 0 ? tests[test_kind].listen_ns : LISTEN_NS);
  wr(n, REG_CA_TIMEOUT, CA_TIMEOUT_NS);
  wr(n, REG_THRESH, THRESH);
  wr(n, REG_RATE, tests[test_kind].rate ? RATE_SHIFT : 4);
  wr(n, REG_RATE_LIMIT, tests[test_kind].rate ? RATE_LIMIT : 0);
  wr(n, REG_PQ_LIMIT, 8);
  for (p = 0; p < ports; p++) wr(n, REG_PORT_BASE + 32 * p, flk_link_delay_ns(n, p));

  // PCF VLs, each source with a generous policer of its own
  for (p = 0; p < ports; p++) {
    int source = cm ? SM1 + p : p;
    int vl = pcf_vl(source);
    wr64(n, WIN_VL + 8 * (vl & 0xFFF), vl_entry(p, cm ? 1 : 2, cm ? p : 0, vl >> 12, p));
    for (bank = 0; bank < 2; bank++) wr64(n, WIN_POL + 0x2000 * bank + 8 * p, (1000000ull << 32) | 100);
  }
  rd(n, REG_ID, TAG_ID, 0);
}

static void enable(int n) {
  wr(n, REG_CTRL, ctrl_of(n) | 0x100);
  core[n].polling = 1;
}

// RESETS
static void hold_reset(int n) {
  core[n].hold_reset = 1;
  core[n].polling = 0;
  core[n].count = 0;
  if (verbose) printf("%s held in reset\n", names[n]);
}

static void release_reset(int n, int enable_after) {
  core[n].hold_reset = 0;
  core[n].enable_after_config = enable_after;
}

int flk_reset_bits(long long cycle) {
  int n, bits = 0;
  for (n = 0; n < NODES; n++) {
    core_t *c = &core[n];
    if (c->hold_reset != c->in_reset) {
      c->in_reset = c->hold_reset;
      flk_reset(n, cycle + 1, c->in_reset);
      if (!c->in_reset) {
        c->count = 0;
        configure(n);
        if (c->enable_after_config) enable(n);
      }
    }
    if (!c->in_reset) bits |= 1 << n;
  }
  return bits;
}

// SCHEDULE
static void at(long long when, int kind, int node, int a, long long b) {
  int i;
  for (i = 0; i < MAX_ACTIONS; i++)
    if (!actions[i].used) break;
  if (i == MAX_ACTIONS) {
    flk_fail("action table full");
    return;
  }
  actions[i].used = 1;
  actions[i].at = when;
  actions[i].kind = kind;
  actions[i].node = node;
  actions[i].a = a;
  actions[i].b = b;
}

static long long cycle_time(int n) { return core[n].time % CYCLE_NS; }

// Cycles until node n's synchronized clock shows cycle time target.
static long long cycles_to(int n, int target) {
  long long ahead = ((long long)target - cycle_time(n) + CYCLE_NS) % CYCLE_NS;
  return (long long)(ahead / FLK_CYCLE_NS);
}

static void omission(long long sync, int source, int receivers, int at_cycle) {
  long long from = sync + at_cycle * INT_CYCLE;
  flk_rule(FLK_DROP, source, receivers, 0, from, from + INT_CYCLE, 0);
}

static void silent_restarts(long long first, int n) {
  int i;
  at(first, A_FAULTY, n, 1, 0);
  for (i = 0; i < 5; i++) {
    at(first + i * us(80), A_RESET, n, 0, 0);
    at(first + i * us(80) + us(50), A_RELEASE, n, 1, 0);
  }
  at(first + 4 * us(80) + us(50) + 1, A_WAIT_VALID, n, 0, first + 4 * us(80) + 6 * INT_CYCLE);
}

static void correction_faults(long long sync, int n, int recover) {
  int i;
  for (i = 0; i < 3; i++) at(sync + (12 + 2 * i) * INT_CYCLE, A_STEP, n, recover, 0);
}

// Runs once all fault-free nodes are first in SYNC.
static void on_sync(long long s) {
  int n;
  switch (test_kind) {
    case T_EXP2:
      silent_restarts(s + us(40), SM2);
      break;
    case T_EXP3:
      omission(s, SM2, 1 << CM1, 22);
      omission(s, CM1, (1 << SM3) | (1 << SM4), 27);
      break;
    case T_EXP4:
      correction_faults(s, SM3, 0);
      break;
    case T_EXP5:
      omission(s, SM2, 1 << CM1, 22);
      omission(s, CM1, (1 << SM3) | (1 << SM4), 27);
      correction_faults(s, SM3, 1);
      break;
    case T_EXP5_STANDARD:
      omission(s, SM2, 1 << CM1, 22);
      omission(s, CM1, (1 << SM3) | (1 << SM4), 27);
      correction_faults(s, SM3, 0);
      break;
    case T_CLOCK_OFFSET:
      // SM4 joins through links that add OFFSET_NS to the cluster time it hears and take it
      // off what it sends, so its clock runs seconds ahead while the cluster agrees.
      flk_rule(FLK_CTIME, CM1, 1 << SM4, 0, 0, (long long)1 << 62, OFFSET_NS);
      flk_rule(FLK_CTIME, CM2, 1 << SM4, 0, 0, (long long)1 << 62, OFFSET_NS);
      flk_rule(FLK_CTIME, SM4, (1 << CM1) | (1 << CM2), 0, 0, (long long)1 << 62, -OFFSET_NS);
      flk_set_label(SM4, OFFSET_NS);
      at(s, A_RELEASE, SM4, 1, 0);
      at(s + 1, A_WAIT_VALID, SM4, 0, s + 6 * INT_CYCLE);
      at(s + 8 * INT_CYCLE, A_CHECK_OFFSET, SM4, 0, 0);
      break;
    case T_EXP6:
      silent_restarts(s + us(40), SM1);
      correction_faults(s, SM3, 1);
      omission(s, SM2, 1 << CM1, 22);
      omission(s, SM4, 1 << CM2, 27);
      break;
    case T_STAGGERED:
      at(s + 2 * INT_CYCLE, A_MEMBERS, 0, 4, 0);
      break;
    case T_RELAYED:
      at(s, A_CS_TC, 0, 0, 0);
      at(s + 2 * INT_CYCLE, A_MEMBERS, 0, 4, 0);
      break;
    case T_BABBLING:
      at(s + 2 * INT_CYCLE, A_BABBLE, SM3, 0, s + 11 * INT_CYCLE);
      break;
    case T_LYING_TIME:
      flk_rule(FLK_CTIME, SM2, 1 << CM1, 2, s + 2 * INT_CYCLE, (long long)1 << 62, (long long)1 << 40);
      at(s + 4 * INT_CYCLE, A_FAULTY, CM1, 1, 0);
      at(s + 4 * INT_CYCLE, A_RESET, CM1, 0, 0);
      at(s + 4 * INT_CYCLE + us(20), A_RELEASE, CM1, 1, 0);
      at(s + 4 * INT_CYCLE + us(21), A_WAIT_VALID, CM1, 0, s + 8 * INT_CYCLE);
      break;
    case T_LYING_CM:
      for (n = 0; n < 6; n++) at(s + (2 + n) * INT_CYCLE, A_LYING_CM, CM2, 0, 0);
      at(s + 9 * INT_CYCLE, A_LYING_DROPS, 0, 6, 0);
      break;
    case T_REMNANT:
      for (n = 0; n < NODES; n++) at(s + 3 * INT_CYCLE, A_FAULTY, n, 1, 0);
      for (n = SM2; n <= SM4; n++) {
        at(s + 3 * INT_CYCLE, A_RESET, n, 0, 0);
        at(s + 3 * INT_CYCLE + us(20), A_RELEASE, n, 1, 0);
      }
      at(s + 3 * INT_CYCLE + us(20), A_REARM, 0, 0, 8 * INT_CYCLE);
      at(s + 3 * INT_CYCLE + us(21), A_WAIT_SYNC, 0, 0, s + 33 * INT_CYCLE);
      break;
    case T_CM_REJOIN:
      at(s + 3 * INT_CYCLE, A_FAULTY, CM2, 1, 0);
      at(s + 3 * INT_CYCLE, A_RESET, CM2, 0, 0);
      at(s + 3 * INT_CYCLE + us(20), A_RELEASE, CM2, 1, 0);
      at(s + 3 * INT_CYCLE + us(40), A_STRAY_CS, SM4, 1, 0);
      at(s + 3 * INT_CYCLE + us(41), A_WAIT_VALID, CM2, 0, s + 7 * INT_CYCLE);
      at(s + 7 * INT_CYCLE, A_SEEN_COLD_START, CM2, 0, 0);
      break;
    case T_RATE:
      for (n = 0; n < NODES; n++)
        at(s, A_RATE_READ, n, 0, s + tests[test_kind].window * INT_CYCLE);
      break;
  }
}

// One action; returns 0 when it must be tried again at the next cycle.
static int run_action(action_t *a, long long cycle) {
  int n = a->node, p, k;
  char text[160];
  switch (a->kind) {
    case A_RESET:
      hold_reset(n);
      return 1;
    case A_RELEASE:
      release_reset(n, a->a);
      return 1;
    case A_FAULTY:
      flk_set_faulty(n, a->a);
      if (verbose) printf("%s %s\n", names[n], a->a ? "marked faulty" : "back in the precision check");
      return 1;
    case A_STEP:
      // Just after the node's correction point, so the step is taken at once.
      if (cycle_time(n) < TS_SM + PI_NS + 5000 || cycle_time(n) > TS_SM + PI_NS + 6000) return 0;
      printf("%s SW_STEP %d ns at cycle %lld, integration cycle %lld\n", names[n], FAULT_STEP, cycle,
             cluster_cycle());
      flk_set_faulty(n, 1);
      wr(n, REG_SW_STEP, FAULT_STEP);
      if (faults < 4) {
        fault_cycle[faults] = cluster_cycle();
        fault_left[faults] = -1;
        fault_back[faults] = -1;
        fault_worst[faults] = 0.0;
        faults++;
      }
      watched = n;
      watch_phase = 1;
      if (a->a) at(cycle + us(100), A_FAULTY, n, 0, 0);
      return 1;
    case A_WAIT_VALID:
      if (core[n].valid) {
        flk_set_faulty(n, 0);
        printf("%s back in SYNC at cycle %lld\n", names[n], cycle);
        return 1;
      }
      if (cycle < a->b) return 0;
      snprintf(text, sizeof text, "%s did not come back to SYNC", names[n]);
      flk_fail(text);
      return 1;
    case A_MEMBERS:
      for (k = 0; k < NODES; k++) rd(k, REG_MEMB_COUNTS, TAG_MEMBERS, a->a);
      return 1;
    case A_CS_TC:
      if (flk_max_cs_tc() <= DMAX_NS) {
        snprintf(text, sizeof text, "largest relayed CS TC %lld ns, not above Dmax", flk_max_cs_tc());
        flk_fail(text);
      } else {
        printf("largest relayed CS TC %lld ns, Dmax %d ns\n", flk_max_cs_tc(), DMAX_NS);
      }
      return 1;
    case A_BABBLE:
      // An IN for the next cycle just before the node's own, then two with made-up cycles.
      if (cycle >= a->b) return 1;
      at(cycle + cycles_to(n, DISPATCH_NS - 500), A_FORGE_NEXT, n, 0, 0);
      at(cycle + cycles_to(n, 20000 + draw(15000)), A_FORGE_RANDOM, n, 0, 0);
      at(cycle + cycles_to(n, 45000 + draw(40000)), A_FORGE_RANDOM, n, 0, 0);
      at(cycle + INT_CYCLE, A_BABBLE, n, 0, a->b);
      return 1;
    case A_FORGE_NEXT: {
      long long ctime = core[n].time / CYCLE_NS * CYCLE_NS;
      int number = (int)((ctime / CYCLE_NS + 1) % 8);
      for (p = 0; p < 2; p++) flk_forge(n, p, 2, number, 1 << (n - SM1), ctime + CYCLE_NS, cycle);
      return 1;
    }
    case A_FORGE_RANDOM: {
      long long ctime = core[n].time / CYCLE_NS * CYCLE_NS;
      int number = (int)((ctime / CYCLE_NS + 2 + draw(6)) % 8);
      for (p = 0; p < 2; p++)
        flk_forge(n, p, 2, number, 1 << (n - SM1), (long long)draw(1000) * CYCLE_NS, cycle);
      return 1;
    }
    case A_LYING_CM: {
      long long ctime;
      int number;
      if (cycle_time(n) < TS_CM || cycle_time(n) > TS_CM + 1000) return 0;
      ctime = core[n].time / CYCLE_NS * CYCLE_NS;
      number = (int)((ctime / CYCLE_NS) % 8);
      for (p = 0; p < 4; p++) {
        flk_forge(n, p, 2, number, -1, ctime, cycle);
        flk_forge(n, p, 2, number, 5, ctime + ((long long)1 << 40), cycle);
      }
      return 1;
    }
    case A_LYING_DROPS:
      for (k = SM1; k <= SM4; k++)
        if (flk_model_drops(k, 1, 6) != a->a) {
          snprintf(text, sizeof text, "%s counted %d PCF_SOURCE drops, %d were forged", names[k],
                   flk_model_drops(k, 1, 6), a->a);
          flk_fail(text);
        }
      return 1;
    case A_REARM:
      flk_rearm(a->b);
      for (k = 0; k < NODES; k++) flk_set_faulty(k, 0);
      return 1;
    case A_WAIT_SYNC:
      if (flk_sync_cycle() >= 0) {
        printf("cluster back in SYNC at cycle %lld\n", flk_sync_cycle());
        return 1;
      }
      if (cycle < a->b) return 0;
      flk_fail("the cluster did not recover");
      finished = 1;
      return 1;
    case A_STRAY_CS:
      flk_forge(n, a->a, 4, 0, 1 << (n - SM1), 0, cycle);
      return 1;
    case A_SEEN_COLD_START:
      if (!flk_state_seen(n, 2, 0) || !flk_state_seen(n, 2, 1)) {
        snprintf(text, sizeof text, "%s did not pass COLD_START on the stray CS", names[n]);
        flk_fail(text);
      }
      return 1;
    case A_ENABLE_ALL:
      for (k = 0; k < NODES; k++)
        if (core[k].count || core[k].busy) return 0;
      for (k = 0; k < NODES; k++) enable(k);
      return 1;
    case A_CHECK_OFFSET: {
      double ahead = core[n].time - cycle * FLK_CYCLE_NS;
      printf("%s synchronized clock %.6f s ahead of its free-running timer\n", names[n], ahead * 1e-9);
      if (!core[n].valid || ahead < 1e9) {
        snprintf(text, sizeof text, "%s o_sync_time %lld, not seconds ahead in SYNC", names[n],
                 core[n].time);
        flk_fail(text);
      }
      return 1;
    }
    case A_RATE_READ:
      if (cycle >= a->b) return 1;
      if (!core[n].valid || cycle_time(n) < RATE_READ_NS || cycle_time(n) > RATE_READ_NS + 2000)
        return 0;
      rd(n, REG_RATE_TRIM, TAG_TRIM, 0);
      rd(n, REG_LAST_CORR, TAG_STEP, 0);
      at(cycle + INT_CYCLE - us(10), A_RATE_READ, n, 0, a->b);
      return 1;
  }
  return 1;
}

// ENTRY POINTS
void flk_init(const char *test, int seed, int verbosity) {
  int n;
  snprintf(test_name, sizeof test_name, "%s", test);
  verbose = verbosity;
  rng ^= (uint64_t)seed * 0x9E3779B97F4A7C15ull;
  test_kind = -1;
  for (n = 0; n < TEST_COUNT; n++)
    if (!strcmp(test, tests[n].name)) test_kind = n;
  if (test_kind < 0) {
    snprintf(verdict, sizeof verdict, "TEST FAIL unknown test %s", test);
    finished = 1;
    return;
  }
  high_integrity = tests[test_kind].high_integrity;
  window = tests[test_kind].window * INT_CYCLE;
  sync_deadline = us(tests[test_kind].sync_by);
  max_cycles = sync_deadline;
  if (test_kind == T_RELAYED) min_delay = 15500;
  flk_link_init(seed, min_delay, max_delay, verbosity);
  flk_set_window(window);
  printf("test %s, seed %d, %s integrity\n", test, seed, high_integrity ? "high" : "standard");
  for (n = 0; n < NODES; n++) {
    int p;
    core[n].hold_reset = 1;
    core[n].in_reset = 1;
    core[n].first_valid = -1;
    for (p = 0; p < (n < SM1 ? 4 : 2); p++)
      printf("link %s port %d delay %d ns\n", names[n], p, flk_link_delay_ns(n, p));
  }

  // power-up
  if (test_kind == T_CLOCK_OFFSET) {
    for (n = CM1; n <= SM3; n++) at(8, A_RELEASE, n, 1, 0);
    flk_set_faulty(SM4, 1);
  } else if (test_kind == T_STAGGERED) {
    for (n = CM1; n <= SM1; n++) at(8, A_RELEASE, n, 1, 0);
    for (n = SM2; n <= SM4; n++) at(8 + us(150 + 10 * (n - SM2)), A_RELEASE, n, 1, 0);
  } else {
    for (n = 0; n < NODES; n++) at(8, A_RELEASE, n, 0, 0);
    at(16, A_ENABLE_ALL, 0, 0, 0);
  }
}

void flk_sample(int n, long long time_ns, int valid) {
  core[n].time = time_ns;
  core[n].valid = valid;
}

// RECOVERY OF A FAULTY NODE
static void watch_recovery(void) {
  int m, inside;
  double worst = 0.0;
  if (watched < 0 || !watch_phase || core[watched].in_reset) return;
  for (m = 0; m < NODES; m++) {
    double d;
    if (m == watched || flk_faulty(m) || !core[m].valid) continue;
    d = (double)llabs(core[watched].time - core[m].time);
    if (d > worst) worst = d;
  }
  if (worst > fault_worst[faults - 1]) fault_worst[faults - 1] = worst;
  inside = core[watched].valid && worst <= 1000.0;
  if (watch_phase == 1 && !inside) {
    fault_left[faults - 1] = cluster_cycle();
    watch_phase = 2;
  } else if (watch_phase == 2 && inside) {
    fault_back[faults - 1] = cluster_cycle();
    watch_phase = 0;
  }
}

// RESULTS
static double mean_step(int n, int from, int to) {
  double sum = 0.0;
  int k;
  for (k = from; k <= to; k++) sum += fabs(step_read[n][k] / 65536.0);
  return sum / (to - from + 1);
}

// Every node must end within RATE_SETTLED of the cluster's mean rate, its trim clear of the
// limit. A node that started further away must also take smaller steps at the end than in
// the first cycles after SYNC.
static void report_rate(void) {
  double cluster[MAX_WINDOW], worst = 0.0;
  int n, k, end = -1;
  char text[200];
  for (k = 0; k < MAX_WINDOW; k++) {
    for (n = 0; n < NODES; n++)
      if (read_done[n][k] != 3) break;
    if (n == NODES) end = k;
  }
  if (end < RATE_FIRST + RATE_LAST) {
    snprintf(text, sizeof text, "trim reads in only %d integration cycles", end + 1);
    flk_fail(text);
    return;
  }
  for (k = end - RATE_LAST + 1; k <= end; k++) {
    cluster[k] = 0.0;
    for (n = 0; n < NODES; n++) cluster[k] += clock_rate(n, trim_read[n][k]) / NODES;
    for (n = 0; n < NODES; n++) {
      double away = fabs(clock_rate(n, trim_read[n][k]) - cluster[k]);
      if (away > worst) worst = away;
      if (away > RATE_SETTLED) {
        snprintf(text, sizeof text, "%s rate %.2e from the cluster's in integration cycle %d",
                 names[n], away, k);
        flk_fail(text);
      }
    }
  }

  for (n = 0; n < NODES; n++) {
    double start = fabs(clock_rate(n, 0) - cluster[end]);
    double first = mean_step(n, 1, RATE_FIRST), last = mean_step(n, end - RATE_LAST + 1, end);
    printf("RATE %s drift %+.1e: trim %d at the end, largest %d, limit %d; rate %.1e from the "
           "cluster's at the end, %.1e at the start; mean step %.1f ns in cycles 1 to %d, %.1f ns "
           "in the last %d\n",
           names[n], rho[n], trim_read[n][end], trim_largest[n], RATE_LIMIT,
           fabs(clock_rate(n, trim_read[n][end]) - cluster[end]), start, first, RATE_FIRST, last,
           RATE_LAST);
    if (abs(trim_read[n][end]) >= RATE_LIMIT) {
      snprintf(text, sizeof text, "%s trim %d held at the limit", names[n], trim_read[n][end]);
      flk_fail(text);
    }
    if (start > RATE_SETTLED && last >= first) {
      snprintf(text, sizeof text, "%s steps did not shrink (%.1f ns, then %.1f ns)", names[n],
               first, last);
      flk_fail(text);
    }
  }
  printf("RESULT %s: cluster rate %+.2e, every node within %.1e of it over integration cycles %d "
         "to %d, limit %.0e; worst pairwise offset %.0f ns over the last %d integration cycles; "
         "%lld RATE_TRIM reads within %lld of the model, %lld against the trim rule; steps within "
         "%.4f ns of the model\n",
         test_name, cluster[end], worst, end - RATE_LAST + 1, end, RATE_SETTLED, settled_worst,
         SETTLED_CYCLES, trim_checks, trim_worst_error, rule_checks, step_worst_error);
  if (!rule_checks) flk_fail("no trim read pairs for the trim rule");
  if (!settled_samples) flk_fail("no precision samples in the last cycles");
}

static void report_result(void) {
  char back[160] = "";
  int i, used = 0;
  for (i = 0; i < faults; i++) {
    printf("FAULT %d: %s SW_STEP %d ns in integration cycle %lld, largest offset %.0f ns, ", i + 1,
           names[watched], FAULT_STEP, fault_cycle[i], fault_worst[i]);
    if (fault_left[i] < 0)
      printf("never outside the precision\n");
    else if (fault_back[i] < 0)
      printf("outside the precision from integration cycle %lld, not back\n", fault_left[i]);
    else
      printf("outside the precision from integration cycle %lld, back in integration cycle %lld\n",
             fault_left[i], fault_back[i]);
    if (fault_back[i] >= 0)
      used += snprintf(back + used, sizeof back - used, "%s%lld", used ? ", " : "", fault_back[i]);
    else
      used += snprintf(back + used, sizeof back - used, "%s%s", used ? ", " : "",
                       fault_left[i] < 0 ? "never out" : "not back");
  }
  if (tests[test_kind].experiment) {
    printf("RESULT %s: worst pairwise offset %.0f ns among fault-free nodes over %d integration "
           "cycles, limit 1000 ns, %s",
           test_name, flk_worst_precision(), tests[test_kind].window,
           flk_worst_precision() <= 1000.0 && flk_precision_samples() > 0 ? "met" : "missed");
    if (faults)
      printf(", faulty %s back within precision in integration cycle %s", names[watched], back);
    printf("\n");
  }
  if (tests[test_kind].rate) report_rate();
  if (test_kind == T_CLOCK_OFFSET) {
    printf("RESULT %s: %lld PCFs of SM4 sent with TC within the limit\n", test_name, flk_tc_checks(SM4));
    if (flk_tc_checks(SM4) < 10) flk_fail("too few PCFs of SM4 for the TC check");
  }
}

static void start_final(void) {
  int n, p, r;
  static const int reasons[3] = {6, 15, 16};  // PCF_SOURCE, PCF_INVALID, PCF_TC
  final_pending = 0;
  for (n = 0; n < NODES; n++) {
    if (core[n].in_reset) continue;
    core[n].polling = 0;
    rd(n, REG_CLIQUE_COUNT, TAG_CLIQUE, 0);
    rd(n, REG_LOSS_COUNT, TAG_LOSS, 0);
    final_pending += 2;
    for (p = 0; p < (n < SM1 ? 4 : 2); p++)
      for (r = 0; r < 3; r++) {
        rd(n, REG_DROP_BASE + 128 * p + 4 * reasons[r], TAG_DROP, (p << 8) | reasons[r]);
        final_pending++;
      }
  }
}

int flk_tick(long long cycle) {
  long long times[NODES];
  int valid[NODES];
  int n, i;
  if (finished) return 1;

  for (n = 0; n < NODES; n++) {
    core_t *c = &core[n];
    if (c->valid != c->was_valid) {
      printf("%.1f us %s o_sync_valid %d\n", cycle * FLK_CYCLE_NS / 1000, names[n], c->valid);
      if (c->valid && c->first_valid < 0) c->first_valid = cycle;
      c->was_valid = c->valid;
    }
  }

  for (i = 0; i < MAX_ACTIONS; i++)
    if (actions[i].used && actions[i].at <= cycle) {
      action_t copy = actions[i];
      actions[i].used = 0;
      if (!run_action(&copy, cycle)) {
        actions[i] = copy;
        actions[i].used = 1;
      }
    }

  if (cycle % CHECK_CYCLES == 0) {
    int over;
    for (n = 0; n < NODES; n++) {
      times[n] = core[n].time;
      valid[n] = core[n].valid;
      if (core[n].polling && !core[n].in_reset && !core[n].count && !core[n].busy &&
          cycle >= core[n].next_poll) {
        rd(n, REG_STATUS, TAG_STATUS, 0);
        rd(n, REG_LAST_CORR, TAG_CORR, 0);
        rd(n, REG_MEMB_COUNTS, TAG_COUNTS, 0);
        core[n].next_poll = cycle + POLL_CYCLES;
      }
    }
    over = flk_check(cycle, times, valid);
    if (tests[test_kind].rate) {
      model_rates();
      if (sync_seen >= 0) settled_precision();
    }
    watch_recovery();
    if (sync_seen < 0 && flk_sync_cycle() >= 0) {
      sync_seen = flk_sync_cycle();
      sync_base = core[SM1].time / CYCLE_NS;
      max_cycles = sync_seen + tests[test_kind].span * INT_CYCLE + us(100);
      on_sync(sync_seen);
    }
    if (over && final_at < 0) final_at = cycle + us(60);
  }

  if (final_at >= 0 && cycle >= final_at && final_pending < 0) start_final();
  if (final_pending == 0) finished = 1;
  if (cycle >= max_cycles) {
    snprintf(verdict, sizeof verdict, "TEST FAIL watchdog at cycle %lld, %s", cycle,
             sync_seen < 0 ? "the cluster never reached SYNC" : "the final reads did not finish");
    flk_fail(verdict);
    flk_report(cycle);
    return 1;
  }
  if (!finished) return 0;

  report_result();

  for (n = 0; n < NODES; n++)
    printf("%s first o_sync_valid at %.1f us\n", names[n],
           core[n].first_valid < 0 ? -1.0 : core[n].first_valid * FLK_CYCLE_NS / 1000);
  if (flk_report(cycle) == 0)
    snprintf(verdict, sizeof verdict, "TEST PASS");
  else
    snprintf(verdict, sizeof verdict, "TEST FAIL %s", flk_first_failure());
  return 1;
}

const char *flk_verdict(void) { return verdict; }

#ifdef __cplusplus
}
#endif

/* Reference model of compression: processes, observation windows, FTA and tcp. */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;

#define NUM_PROC 4
#define MAX_PTS 32
#define PERM_LAG_NS 256
#define CLOSE_MARGIN_NS 96
#define TYPE_IN 0x2
#define TYPE_CA 0x8

enum { R_IGNORED = 0, R_JOINED = 1, R_OPENED = 2, R_DUPLICATE = 3, R_DROPPED = 4 };

typedef struct {
  int live;
  int type;
  int cycle;
  uint64_t ctime;
  u128 tp1;
  int win; /* current window, from 1 */
  int got; /* current window holds a point */
  int cnt;
  uint32_t memb;
  int opener;
  uint64_t ofs[MAX_PTS]; /* from tp1, 2^-16 ns */
} proc_t;

typedef struct {
  int type;
  int cycle;
  uint32_t memb;
  uint64_t ctime;
  int count;
  u128 tcp;
  int64_t close_cyc;
  int open; /* still to be seen at the DUT */
} expect_t;

static const u128 TIME_MASK = (((u128)1) << 80) - 1;

static proc_t procs[NUM_PROC];
static expect_t *expects;
static int num_expects;
static int cap_expects;
static int first_open; /* oldest entry that may still be open */
static int64_t now_cyc;

static int cfg_f = 1;
static uint32_t cfg_p = 1000;
static uint32_t cfg_tco = 1000;
static int cfg_len = 256;
static int cfg_enabled = 1;

static u128 make_time(unsigned long long lo, unsigned int hi) {
  return ((((u128)(hi & 0xffffu)) << 64) | (u128)lo);
}

static int cmp_u64(const void *a, const void *b) {
  uint64_t x = *(const uint64_t *)a;
  uint64_t y = *(const uint64_t *)b;
  return (x > y) - (x < y);
}

static void close_proc(proc_t *p) {
  uint64_t s[MAX_PTS];
  int d;
  uint64_t tcc;
  uint64_t span;
  expect_t *e;

  memcpy(s, p->ofs, sizeof(uint64_t) * (size_t)p->cnt);
  qsort(s, (size_t)p->cnt, sizeof(uint64_t), cmp_u64);
  d = (p->cnt - 1) / 2;
  if (d > cfg_f) d = cfg_f;
  tcc = (s[d] + s[p->cnt - 1 - d]) >> 1;
  span = (uint64_t)(cfg_f + 1) * cfg_p + cfg_tco;

  if (num_expects == cap_expects) {
    cap_expects = cap_expects ? 2 * cap_expects : 1024;
    expects = (expect_t *)realloc(expects, sizeof(expect_t) * (size_t)cap_expects);
  }
  e = &expects[num_expects++];
  e->type = p->type;
  e->cycle = p->cycle;
  e->memb = p->memb;
  e->ctime = p->ctime;
  e->count = p->cnt;
  e->tcp = (p->tp1 + ((u128)span << 16) + (u128)tcc) & TIME_MASK;
  e->close_cyc = now_cyc;
  e->open = 1;
  p->live = 0;
}

/* tau lies at or beyond the end of window w of p */
static int past_end(const proc_t *p, u128 tau, int w) {
  if (tau < p->tp1) return 0;
  return (tau - p->tp1) >= (((u128)w * cfg_p) << 16);
}

/* Decide every window end that lies at or before tau */
static void decide_ends(u128 tau) {
  int i;
  for (i = 0; i < NUM_PROC; i++) {
    proc_t *p = &procs[i];
    int can_adv;
    if (!p->live || !past_end(p, tau, p->win)) continue;
    can_adv = (p->win < cfg_f + 1) && (p->win == 1 ? p->cnt >= 2 : p->got);
    if (can_adv && !past_end(p, tau, p->win + 1)) {
      p->win++;
      p->got = 0;
    } else {
      close_proc(p);
    }
  }
}

static void probe_at(u128 free_time) {
  u128 lag = ((u128)(PERM_LAG_NS + CLOSE_MARGIN_NS)) << 16;
  if (free_time >= lag) decide_ends(free_time - lag);
}

void cm_config(int f, unsigned int p_ns, unsigned int tco_ns, int cluster_len, int enabled) {
  cfg_f = f > 2 ? 2 : f;
  cfg_p = p_ns;
  cfg_tco = tco_ns;
  cfg_len = cluster_len;
  cfg_enabled = enabled;
}

void cm_reset(void) {
  int i;
  memset(procs, 0, sizeof(procs));
  for (i = first_open; i < num_expects; i++) expects[i].open = 0;
  first_open = num_expects;
}

void cm_probe(long long cyc, unsigned long long free_lo, unsigned int free_hi) {
  now_cyc = cyc;
  probe_at(make_time(free_lo, free_hi));
}

int cm_record(long long cyc, int port, int type, int cycle, unsigned int memb,
              unsigned long long ctime, unsigned long long tp_lo, unsigned int tp_hi,
              unsigned long long free_lo, unsigned int free_hi, int synced, int cur_cycle) {
  u128 tp = make_time(tp_lo, tp_hi);
  int next_cycle;
  int bit;
  int i;
  int nlive = 0;
  proc_t *slot = NULL;
  (void)port;

  now_cyc = cyc;
  next_cycle = (cur_cycle + 1 == cfg_len) ? 0 : ((cur_cycle + 1) & 0xff);
  if (!cfg_enabled || (type != TYPE_IN && type != TYPE_CA) || memb == 0 ||
      (memb & (memb - 1)) != 0 ||
      (synced && type == TYPE_IN && cycle != cur_cycle && cycle != next_cycle)) {
    probe_at(make_time(free_lo, free_hi));
    return R_IGNORED;
  }

  decide_ends(tp);

  for (i = 0; i < NUM_PROC; i++) {
    proc_t *p = &procs[i];
    if (p->live && p->type == type && p->cycle == cycle && p->ctime == ctime) {
      if (p->memb & memb) return R_DUPLICATE;
      p->ofs[p->cnt++] = (uint64_t)(tp - p->tp1);
      p->memb |= memb;
      p->got = 1;
      return R_JOINED;
    }
  }

  bit = __builtin_ctz(memb);
  for (i = 0; i < NUM_PROC; i++) {
    if (procs[i].live) {
      nlive++;
      if (procs[i].opener == bit) return R_DROPPED;
    } else if (!slot) {
      slot = &procs[i];
    }
  }
  if (nlive >= NUM_PROC || !slot) return R_DROPPED;

  memset(slot, 0, sizeof(*slot));
  slot->live = 1;
  slot->type = type;
  slot->cycle = cycle;
  slot->ctime = ctime;
  slot->tp1 = tp;
  slot->win = 1;
  slot->got = 1;
  slot->cnt = 1;
  slot->memb = memb;
  slot->opener = bit;
  slot->ofs[0] = 0;
  return R_OPENED;
}

/* Find an open expectation equal to a DUT output; returns its close cycle or -1 */
long long cm_match(int type, int cycle, unsigned int memb, unsigned long long ctime, int count,
                   unsigned long long tcp_lo, unsigned int tcp_hi) {
  u128 tcp = make_time(tcp_lo, tcp_hi);
  int i;
  for (i = first_open; i < num_expects; i++) {
    expect_t *e = &expects[i];
    if (e->open && e->type == type && e->cycle == cycle && e->memb == memb && e->ctime == ctime &&
        e->count == count && e->tcp == tcp) {
      e->open = 0;
      while (first_open < num_expects && !expects[first_open].open) first_open++;
      return (long long)e->close_cyc;
    }
  }
  return -1;
}

/* Number of expectations older than limit cycles; the first is printed */
int cm_overdue(long long cyc, int limit) {
  int i;
  int n = 0;
  for (i = first_open; i < num_expects; i++) {
    expect_t *e = &expects[i];
    if (e->open && cyc - e->close_cyc > limit) {
      if (n == 0) {
        printf("model: expected compressed PCF type %x cycle %d memb %08x count %d, closed at "
               "cycle %lld, not seen\n",
               e->type, e->cycle, e->memb, e->count, (long long)e->close_cyc);
      }
      n++;
    }
  }
  return n;
}

void cm_print_open(void) {
  int i;
  for (i = first_open; i < num_expects; i++) {
    expect_t *e = &expects[i];
    if (e->open) {
      printf("model: open expectation type %x cycle %d memb %08x count %d tcp %016llx.%04x\n",
             e->type, e->cycle, e->memb, e->count, (unsigned long long)(e->tcp >> 16),
             (unsigned int)(e->tcp & 0xffff));
    }
  }
}

int cm_live(void) {
  int i;
  int n = 0;
  for (i = 0; i < NUM_PROC; i++) n += procs[i].live;
  return n;
}

int cm_unmatched(void) {
  int i;
  int n = 0;
  for (i = first_open; i < num_expects; i++) n += expects[i].open;
  return n;
}

int cm_closed_total(void) { return num_expects; }

#ifdef __cplusplus
}
#endif

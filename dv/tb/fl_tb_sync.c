#include "../model/fl_sync_model.h"

#ifdef __cplusplus
extern "C" {
#endif

void ftb_sync_listen(void);
int ftb_sync_lost(void);
int ftb_sync_next(int *kind, double *t, double *t_late, int *type, int *cycle, int *memb,
                  long long *ctime, double *ref, int *port, int *reason, int *from, int *to,
                  double *step, int *evaluated, int *sync_count, int *async_count);
long long ftb_sync_time_before(int node, double lag);
double ftb_sync_step_late(int node);

#ifdef __cplusplus
}
#endif

// EVENT QUEUE
// The model reports through one listener, so the events wait here for the testbench.
#define QUEUE_DEPTH 4096

static fsy_event queue[QUEUE_DEPTH];
static int head;
static int count;
static int lost;

static void keep(const fsy_event *event, void *context) {
  (void)context;
  if (count == QUEUE_DEPTH) {
    lost++;
    return;
  }
  queue[(head + count) % QUEUE_DEPTH] = *event;
  count++;
}

void ftb_sync_listen(void) {
  head = 0;
  count = 0;
  lost = 0;
  fsy_set_listener(keep, 0);
}

int ftb_sync_lost(void) { return lost; }

int ftb_sync_next(int *kind, double *t, double *t_late, int *type, int *cycle, int *memb,
                  long long *ctime, double *ref, int *port, int *reason, int *from, int *to,
                  double *step, int *evaluated, int *sync_count, int *async_count) {
  const fsy_event *e;
  if (count == 0) return 0;
  e = &queue[head];
  head = (head + 1) % QUEUE_DEPTH;
  count--;
  *kind = e->kind;
  *t = e->t;
  *t_late = e->t_late;
  *type = e->type;
  *cycle = e->cycle;
  *memb = (int)e->memb;
  *ctime = (long long)e->ctime;
  *ref = e->ref;
  *port = e->ports;
  *reason = e->reason;
  *from = e->from;
  *to = e->to;
  *step = e->step;
  *evaluated = e->evaluated;
  *sync_count = e->sync_count;
  *async_count = e->async_count;
  return 1;
}

// OBSERVERS WITH PLAIN DPI TYPES
long long ftb_sync_time_before(int node, double lag) {
  return (long long)fsy_sync_time_before(node, lag);
}
double ftb_sync_step_late(int node) { return fsy_last_step_late(node); }

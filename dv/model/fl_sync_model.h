#ifndef FL_SYNC_MODEL_H
#define FL_SYNC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FSY_MAX_NODES 8

// PROTOCOL STATES
#define FSY_DISABLED 0
#define FSY_INTEGRATE 1
#define FSY_COLD_START 2
#define FSY_CA_WAIT 3
#define FSY_SYNC 4
#define FSY_STABLE 5

// PCF TYPES, AS IN BITS 7:4 OF BYTE 24
#define FSY_IN 0x2
#define FSY_CS 0x4
#define FSY_CA 0x8

// ROLES
#define FSY_ROLE_SM 0
#define FSY_ROLE_SC 1
#define FSY_ROLE_CM 2
#define FSY_ROLE_STANDALONE 3

// EVENT KINDS
#define FSY_EV_STATE 1
#define FSY_EV_CORR 2
#define FSY_EV_TX 3
#define FSY_EV_NOTE 4
#define FSY_EV_DROP 5

// Every time is free-running ns of the node, counted from its reset.
typedef struct {
  int kind;
  int node;
  double t;         // when the model took the decision
  double t_early;   // STATE: earliest instant the core may show it
  double t_late;    // STATE: latest instant; TX: send deadline
  int from, to;     // STATE
  int type;         // TX
  int cycle;
  uint32_t memb;
  int64_t ctime;
  double ref;       // TX: dispatch point the TC is counted from
  int ports;
  int optional;     // TX that the specification leaves open
  double slack;     // TX: extra tolerance on ref, for timer-driven PCFs
  double step;      // CORR
  int evaluated;
  int has_best;
  int sync_count;
  int async_count;
  int clique;
  int loss;
  int ambiguous;
  int reason;       // DROP: fate code
  const char *text; // NOTE
} fsy_event;

typedef void (*fsy_listener)(const fsy_event *event, void *context);

// REGISTER MIRROR AND TIME
void fsy_set_listener(fsy_listener listener, void *context);
void fsy_reset(int node);
void fsy_write(int node, int addr, int data, double t);
void fsy_advance(int node, double t);

// A PCF HANDED TO THE ENGINE BY THE PARSER
// vl_kind and sm_bit come from the VL entry the frame matched; tc is 48.16 ns.
void fsy_rx(int node, int port, double tr, int vl_kind, int sm_bit, const unsigned char *frame,
            int len);

// OBSERVERS
int fsy_state(int node);
int fsy_cycle(int node);
int64_t fsy_cluster_time(int node);
double fsy_cycle_time(int node);
int64_t fsy_sync_time(int node);
double fsy_now(int node);
double fsy_last_step_time(int node);
double fsy_last_step(int node);
double fsy_last_step_late(int node);
int64_t fsy_sync_time_before(int node, double lag);
double fsy_next_correction(int node);
int fsy_clique_count(int node);
int fsy_loss_count(int node);
const char *fsy_state_name(int state);

#ifdef __cplusplus
}
#endif

#endif

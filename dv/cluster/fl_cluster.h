#ifndef FL_CLUSTER_H
#define FL_CLUSTER_H

#ifdef __cplusplus
extern "C" {
#endif

#define FLK_NODES 6
#define FLK_CM1 0
#define FLK_CM2 1
#define FLK_SM1 2
#define FLK_SM2 3
#define FLK_SM3 4
#define FLK_SM4 5

#define FLK_CYCLE_NS (1e9 / 425e6)
#define FLK_INT_CYCLE 42500LL  // clock cycles in one 100 us integration cycle

// LINK RULES
#define FLK_DROP 1
#define FLK_CTIME 2

// link model and checker
void flk_link_init(int seed, int min_delay_ns, int max_delay_ns, int verbosity);
int flk_link_delay_ns(int n, int p);
void flk_set_window(long long cycles);
void flk_rearm(long long cycles);
void flk_set_faulty(int n, int faulty);
int flk_faulty(int n);
void flk_rule(int action, int src, int dst_mask, int type, long long from, long long to,
              long long delta);
void flk_reset(int n, long long cycle, int asserted);
void flk_apb_write(int n, int addr, int data, long long cycle);
void flk_forge(int n, int p, int type, int cycle_no, int memb, long long ctime, long long cycle);
void flk_poll(int n, long long cycle, int status, int last_corr, int counts);
int flk_check(long long cycle, const long long *times, const int *valid);
long long flk_tc_checks(int n);
void flk_set_label(int n, long long offset);
double flk_worst_precision(void);
int flk_precision_samples(void);
void flk_final_node(int n, int clique_count, int loss_count, int port, int reason, int count);
int flk_model_drops(int n, int p, int reason);
int flk_state_seen(int n, int state, int dut);
long long flk_sync_cycle(void);
long long flk_max_cs_tc(void);
int flk_report(long long cycles);
const char *flk_first_failure(void);
int flk_failures(void);
void flk_fail(const char *text);

#ifdef __cplusplus
}
#endif

#endif

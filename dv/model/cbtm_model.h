#ifndef CBTM_MODEL_H
#define CBTM_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Global register selectors for cbtm_model_set_global */
#define CBTM_MODEL_OVERHEAD 0
#define CBTM_MODEL_RELEASE_LEAD 1
#define CBTM_MODEL_LOOKAHEAD 2
#define CBTM_MODEL_SHARED_LIMIT 3
#define CBTM_MODEL_PAUSE_MAP 4

/* Reject reasons */
#define CBTM_REJ_QUEUE 1
#define CBTM_REJ_DISABLED 2
#define CBTM_REJ_LENGTH 3
#define CBTM_REJ_DEPTH 4
#define CBTM_REJ_SHARED 5

/* Cycle numbers count from 0 at the first cycle with rst_n sampled high, and
   now = NOW_AT_RESET + 5,000 * cycle modulo 2^48. */
void cbtm_model_init(int num_queues, int num_groups, int num_classes, int num_descriptors,
                     uint64_t now_at_reset);
uint64_t cbtm_model_now(uint64_t cycle);

/* Configuration, called when the write response returns OKAY. The commit
   calls return 1 when the specification requires SLVERR. */
void cbtm_model_set_global(int which, uint64_t value, uint64_t cycle);
int cbtm_model_queue_commit_refused(uint64_t sustain, uint64_t peak, uint32_t burst,
                                    uint32_t control, uint32_t limit);
int cbtm_model_group_commit_refused(uint64_t sustain, uint64_t peak, uint32_t burst);
void cbtm_model_queue_commit(int queue, uint64_t sustain, uint64_t peak, uint32_t burst,
                             uint32_t control, uint32_t limit, uint64_t cycle);
void cbtm_model_group_commit(int group, uint64_t sustain, uint64_t peak, uint32_t burst,
                             int enable, uint64_t cycle);
int cbtm_model_queue_gen(int queue);
uint64_t cbtm_model_queue_eligible(int queue);

/* Cycle in which the next commit write was accepted, the earliest cycle in
   which that commit can take effect */
void cbtm_model_commit_issued(uint64_t cycle);

/* GROUP_STATUS read of a group, address handshake in ar_cycle and data in
   r_cycle, after the write responses of its commits. Returns 1 when the
   value is allowed. */
int cbtm_model_group_status_check(int group, uint32_t value, uint64_t ar_cycle, uint64_t r_cycle);

/* Port events */
void cbtm_model_cycle(uint64_t cycle, int pause, int stop, int stalled);
void cbtm_model_enqueue(uint32_t queue, uint32_t length, uint32_t handle, uint64_t cycle);
void cbtm_model_reject(uint64_t tdata, uint64_t cycle);
void cbtm_model_present(uint64_t data_lo, uint64_t data_hi, uint64_t user_lo, uint64_t user_hi,
                        uint64_t cycle);
void cbtm_model_departure(int queue, uint64_t dep_time, uint64_t cycle);

/* Counters: which is 0 bytes, 1 drops, 2 late. The check returns 1 when the
   value is allowed for a read whose address handshake was in addr_cycle and
   data handshake in data_cycle. A clear runs from first_cycle, the later of
   its AW and W handshakes, to response_cycle, its write response. */
uint64_t cbtm_model_counter_expected(int queue, int which);
int cbtm_model_counter_check(int queue, int which, uint64_t value, uint64_t addr_cycle, uint64_t data_cycle);
void cbtm_model_counter_clear(int queue, uint64_t first_cycle, uint64_t response_cycle);

/* End of test: every accepted descriptor departed, every reject seen, and
   drop counter reads checked again with every reject known. */
void cbtm_model_final(uint64_t cycle);

/* Results */
uint64_t cbtm_model_errors(void);
uint64_t cbtm_model_departures(void);
uint64_t cbtm_model_rejects(int reason);
uint64_t cbtm_model_late(void);
uint64_t cbtm_model_order_checks(void);
int cbtm_model_last_gen(int queue);
uint64_t cbtm_model_wire_bytes(void);
uint64_t cbtm_model_bound_errors(void);
uint64_t cbtm_model_counter_checks(void);
uint64_t cbtm_model_group_order_checks(void);
uint64_t cbtm_model_group_status_checks(void);
uint64_t cbtm_model_idle_errors(void);
void cbtm_model_quiet(int quiet);

/* Admission test and delay bound, in wire bytes. A flow stands for count
   queues with the same contract, class and range of wire lengths. */
void cbtm_model_adm_clear(void);
void cbtm_model_adm_add(int count, int cls, uint64_t sustain, uint64_t peak, uint32_t burst,
                        int wire_min, int wire_max);
double cbtm_model_adm_delay_bound(int flow, double slack);
int cbtm_model_adm_admitted(void);
int cbtm_model_adm_timely(int overhead);

/* Arithmetic helpers, exported for the self-test */
uint64_t cbtm_model_tau(uint64_t sustain, uint32_t burst);
uint64_t cbtm_model_debt(uint64_t sustain);

#ifdef __cplusplus
}
#endif

#endif

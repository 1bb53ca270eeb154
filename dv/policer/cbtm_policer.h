/* Contract policer for stamped departures, called from the testbench over DPI. */
#ifndef CBTM_POLICER_H
#define CBTM_POLICER_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Violation codes returned by cbtm_policer_departure */
#define CBTM_POLICER_OK 0
#define CBTM_POLICER_QUEUE_SUSTAIN 1
#define CBTM_POLICER_QUEUE_PEAK 2
#define CBTM_POLICER_GROUP_SUSTAIN 4
#define CBTM_POLICER_GROUP_PEAK 8
#define CBTM_POLICER_UNKNOWN_GEN 16

void cbtm_policer_reset(int num_queues, int num_groups);

/* Times are unwrapped ticks: the caller extends each 48-bit port time
   against its own cycle count, so no window or wrap applies here. */

/* A contract becomes known under a generation. Intervals are ticks per byte
   with 16 fraction bits, burst in bytes. applied_after is a time no later
   than the moment the commit took effect. */
void cbtm_policer_queue_contract(int queue, int gen, uint64_t sustain, uint64_t peak,
                                 uint32_t burst, int64_t applied_after);
void cbtm_policer_group_contract(int group, int gen, uint64_t sustain, uint64_t peak,
                                 uint32_t burst, int enable, int64_t applied_after);

/* One departure at time a of wire_len bytes. Returns a bit set of violation
   codes. */
int cbtm_policer_departure(int queue, int group, int queue_gen, int group_gen,
                           int64_t departure, int wire_len);

uint64_t cbtm_policer_checked(void);
uint64_t cbtm_policer_violations(void);

/* Nonzero prints every violation and unchecked departure on stderr. */
void cbtm_policer_verbose(int on);

#ifdef __cplusplus
}
#endif

#endif

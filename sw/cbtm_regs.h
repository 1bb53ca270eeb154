#ifndef CBTM_REGS_H
#define CBTM_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define CBTM_REG_ID               0x0000u
#define CBTM_REG_NUM_QUEUES       0x0004u
#define CBTM_REG_NUM_GROUPS       0x0008u
#define CBTM_REG_NUM_CLASSES      0x000Cu
#define CBTM_REG_NUM_DESCRIPTORS  0x0010u
#define CBTM_REG_STATUS           0x0020u
#define CBTM_REG_OVERHEAD         0x0024u
#define CBTM_REG_RELEASE_LEAD     0x0028u
#define CBTM_REG_LOOKAHEAD        0x002Cu
#define CBTM_REG_PAUSE_MAP        0x0030u
#define CBTM_REG_SHARED_LIMIT     0x0034u
#define CBTM_REG_DESC_IN_USE      0x0038u
#define CBTM_REG_IRQ_STATUS       0x0040u
#define CBTM_REG_IRQ_ENABLE       0x0044u

/* QUEUE WINDOW */
#define CBTM_REG_QUEUE_SELECT     0x0100u
#define CBTM_REG_QUEUE_SUSTAIN_LO 0x0104u
#define CBTM_REG_QUEUE_SUSTAIN_HI 0x0108u
#define CBTM_REG_QUEUE_PEAK_LO    0x010Cu
#define CBTM_REG_QUEUE_PEAK_HI    0x0110u
#define CBTM_REG_QUEUE_BURST      0x0114u
#define CBTM_REG_QUEUE_CONTROL    0x0118u
#define CBTM_REG_QUEUE_LIMIT      0x011Cu
#define CBTM_REG_QUEUE_COMMIT     0x0120u
#define CBTM_REG_QUEUE_STATUS     0x0124u

/* GROUP WINDOW */
#define CBTM_REG_GROUP_SELECT     0x0200u
#define CBTM_REG_GROUP_SUSTAIN_LO 0x0204u
#define CBTM_REG_GROUP_SUSTAIN_HI 0x0208u
#define CBTM_REG_GROUP_PEAK_LO    0x020Cu
#define CBTM_REG_GROUP_PEAK_HI    0x0210u
#define CBTM_REG_GROUP_BURST      0x0214u
#define CBTM_REG_GROUP_CONTROL    0x0218u
#define CBTM_REG_GROUP_COMMIT     0x0220u
#define CBTM_REG_GROUP_STATUS     0x0224u

/* COUNTER WINDOW */
/* A read of BYTES_LO captures the high word that BYTES_HI returns, so read
   BYTES_LO first. */
#define CBTM_REG_COUNTER_SELECT   0x0300u
#define CBTM_REG_COUNTER_BYTES_LO 0x0304u
#define CBTM_REG_COUNTER_BYTES_HI 0x0308u
#define CBTM_REG_COUNTER_DROPS    0x030Cu
#define CBTM_REG_COUNTER_LATE     0x0310u
#define CBTM_REG_COUNTER_CLEAR    0x0314u

/* FIELDS */
#define CBTM_ID_VALUE                 0x43420100u
#define CBTM_STATUS_READY             (1u << 0)
#define CBTM_OVERHEAD_MASK            0xFFu
#define CBTM_SHARED_LIMIT_MASK        0x1FFFFu
#define CBTM_DESC_IN_USE_MASK         0x1FFFFu
#define CBTM_SELECT_MASK              0xFFFFu

#define CBTM_PAUSE_MAP_SHIFT(p)       (3u * (p))
#define CBTM_PAUSE_MAP_MASK(p)        (0x7u << CBTM_PAUSE_MAP_SHIFT(p))

#define CBTM_IRQ_LATE                 (1u << 0)
#define CBTM_IRQ_REJECT               (1u << 1)
#define CBTM_IRQ_REFUSED_COMMIT       (1u << 2)
#define CBTM_IRQ_ALL                  0x7u

#define CBTM_INTERVAL_HI_MASK         0xFFu
#define CBTM_BURST_MASK               0x1FFFFFFu
#define CBTM_LIMIT_MASK               0x1FFFFu

#define CBTM_CONTROL_ENABLE           (1u << 0)
#define CBTM_CONTROL_CLASS_SHIFT      4
#define CBTM_CONTROL_CLASS_MASK       (0x7u << CBTM_CONTROL_CLASS_SHIFT)
#define CBTM_CONTROL_GROUP_SHIFT      16
#define CBTM_CONTROL_GROUP_MASK       (0x1FFu << CBTM_CONTROL_GROUP_SHIFT)

#define CBTM_QUEUE_STATUS_PENDING     (1u << 0)
#define CBTM_QUEUE_STATUS_GEN_SHIFT   8
#define CBTM_QUEUE_STATUS_GEN_MASK    (0xFFu << CBTM_QUEUE_STATUS_GEN_SHIFT)

#define CBTM_GROUP_STATUS_PENDING     (1u << 0)
#define CBTM_GROUP_STATUS_GEN_SHIFT   8
#define CBTM_GROUP_STATUS_GEN_MASK    (0xFFu << CBTM_GROUP_STATUS_GEN_SHIFT)

/* CONTRACT LIMITS */
/* Intervals are ticks per byte in 24.16 fixed point. A tick is 1/64 of a
   byte-time at 200 Gb/s. */
#define CBTM_INTERVAL_FRAC_BITS       16
#define CBTM_INTERVAL_MIN             (UINT64_C(64) << CBTM_INTERVAL_FRAC_BITS)
#define CBTM_INTERVAL_MAX             (UINT64_C(12800000) << CBTM_INTERVAL_FRAC_BITS)
#define CBTM_BURST_MAX                (UINT32_C(1) << 24)

/* 64 ticks per byte at 200 Gb/s, times 2^16 */
#define CBTM_INTERVAL_RATE_PRODUCT    (UINT64_C(200000000000) * 64u * 65536u)

/* Interval for a rate in bits per second, rounded to the nearest step.
   Rates from 1 Mb/s to 200 Gb/s give intervals the commit accepts. */
static inline uint64_t cbtm_interval_from_rate(uint64_t bits_per_second)
{
    return (CBTM_INTERVAL_RATE_PRODUCT + bits_per_second / 2u) / bits_per_second;
}

#endif

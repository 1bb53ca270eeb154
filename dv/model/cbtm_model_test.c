#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cbtm_model.h"

#define RATE(x) ((uint64_t)(x) << 16) /* whole ticks per byte */
#define T48 (UINT64_C(1) << 48)

static int failures;

static void expect_u64(const char *what, uint64_t seen, uint64_t expected) {
  if (seen != expected) {
    printf("FAIL %s: %llu, expected %llu\n", what, (unsigned long long)seen, (unsigned long long)expected);
    failures++;
  }
}

static void expect_true(const char *what, int cond) {
  if (!cond) {
    printf("FAIL %s\n", what);
    failures++;
  }
}

static void present(int queue, uint32_t handle, int len, int cls, uint64_t stamp, uint64_t eligible, uint64_t due,
                    int gen, int group_gen, int group, uint64_t cycle) {
  uint64_t data_lo = handle | ((uint64_t)len << 32) | ((uint64_t)queue << 48);
  uint64_t data_hi = (uint64_t)cls | (stamp << 16);
  uint64_t user_lo = eligible | (due << 48);
  uint64_t user_hi = (due >> 16) | ((uint64_t)gen << 32) | ((uint64_t)group_gen << 40) | ((uint64_t)group << 48);
  cbtm_model_present(data_lo, data_hi, user_lo, user_hi, cycle);
}

static void reject(uint32_t queue, int reason, uint32_t handle, uint64_t cycle) {
  cbtm_model_reject((uint64_t)queue | ((uint64_t)reason << 16) | ((uint64_t)handle << 32), cycle);
}

/* PEAK-LIMITED QUEUE
   I_s = I_p = 64.0, B = 0, so tau = 0 and delta = 0. Reset leaves the bucket
   full, and the commit at cycle 1 keeps it so. Packet 0x100 (64 bytes,
   w = 84) arrives at cycle 10, A = 50,000 + 95,000 = 145,000: E = D = A. It
   is presented at cycle 25 (now 125,000) with p = 145,000 and departs there.
   Feedback: S = 145,000 + 84 * 64 = 150,376 = E_st. Packet 0x101 (1,500
   bytes) arrived at cycle 11, A = 150,000: E = max(150,376, 150,000) =
   150,376 = D. At cycle 26 wire_free = 150,376, so p = a = 150,376. */
static void test_peak_limited(void) {
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(1, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(1, 64, 0x100, 10);
  cbtm_model_enqueue(1, 1500, 0x101, 11);
  present(1, 0x100, 64, 0, 145000, 145000, 145000, 1, 0, 0, 25);
  cbtm_model_departure(1, 145000, 25);
  present(1, 0x101, 1500, 0, 150376, 150376, 150376, 1, 0, 0, 26);
  cbtm_model_departure(1, 150376, 26);

  /* BURST AND PEAK
     Queue 2: I_s = 640.0, I_p = 64.0, B = 3,000, class 1.
     tau = 3,000 * 640 = 1,920,000, and the bucket is full. Packet 0x200
     (w = 1,520) at cycle 100, A = 595,000: E = 595,000, S* = A - tau,
     D = E + max(A - tau + tau - E, 0) = E. P_s = 972,800 and P_p = 97,280.
     It departs at cycle 120, a = 600,000 (wire_free 247,656 is behind).
     Feedback: S = a - tau + P_s = -347,200, F = max(a + 97,280, -347,200) =
     697,280, delta = min(875,520, tau) = 875,520. Packet 0x201 arrived at
     cycle 110, A = 645,000: E = max(697,280, 645,000) = 697,280,
     S* = max(-347,200, A - tau) = -347,200,
     D = E + max(-347,200 + 1,920,000 - 697,280, 875,520) = E + 875,520
     = 1,572,800. At cycle 121 wire_free = 697,280 = p = a. */
  cbtm_model_queue_commit(2, RATE(640), RATE(64), 3000, 0x11, 16, 1);
  cbtm_model_enqueue(2, 1500, 0x200, 100);
  cbtm_model_enqueue(2, 1500, 0x201, 110);
  present(2, 0x200, 1500, 1, 600000, 595000, 595000, 1, 0, 0, 120);
  cbtm_model_departure(2, 600000, 120);
  present(2, 0x201, 1500, 1, 697280, 697280, 1572800, 1, 0, 0, 121);
  cbtm_model_departure(2, 697280, 121);
  expect_u64("tau of 640.0 and 3,000 bytes", cbtm_model_tau(RATE(640), 3000), 1920000);
  expect_u64("debt limit of 640.0", cbtm_model_debt(RATE(640)), 378306560);
  expect_u64("recurrence errors", cbtm_model_errors(), 0);
  expect_u64("late departures", cbtm_model_late(), 0);
  cbtm_model_final(200);
  expect_u64("final check", cbtm_model_errors(), 0);
}

/* WRAP
   NOW_AT_RESET = 2^48 - 300,000. Packet 0x300 arrives at cycle 4 (now
   2^48 - 280,000, A = 2^48 - 185,000), so E = D = A. It is presented at
   cycle 6 (now 2^48 - 270,000) with p = A and departs there. Feedback:
   S = E_st = A + 5,376. Packet 0x301 arrives at cycle 60, when now has
   wrapped to 0, so A = 95,000 = E = D = p = a. */
static void test_wrap(void) {
  uint64_t before = cbtm_model_errors();
  cbtm_model_init(256, 64, 4, 4096, T48 - 300000);
  cbtm_model_queue_commit(3, RATE(64), RATE(64), 0, 0x1, 16, 0);
  cbtm_model_enqueue(3, 64, 0x300, 4);
  present(3, 0x300, 64, 0, T48 - 185000, T48 - 185000, T48 - 185000, 1, 0, 0, 6);
  cbtm_model_departure(3, T48 - 185000, 6);
  cbtm_model_enqueue(3, 64, 0x301, 60);
  present(3, 0x301, 64, 0, 95000, 95000, 95000, 1, 0, 0, 60);
  cbtm_model_departure(3, 95000, 60);
  cbtm_model_final(70);
  expect_u64("wrap errors", cbtm_model_errors() - before, 0);
  expect_u64("wrap late", cbtm_model_late(), 0);
}

/* PENDING COMMIT
   Queue 5 at 64.0 holds 0x500 and 0x501 (A = 145,000 and 150,000). 0x500 is
   presented at cycle 40 (p = now = 200,000), then 128.0 is committed at
   cycle 41 and stays pending. The departure at cycle 42 has a = max(200,000,
   210,000) = 210,000 and is charged under generation 1: S = E_st = 215,376.
   The commit then applies (tau unchanged at 0, no clamp) and 0x501 is
   formed under generation 2 with E = D = 215,376. At cycle 43 wire_free =
   215,376. */
static void test_pending_commit(void) {
  uint64_t before = cbtm_model_errors();
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(5, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(5, 64, 0x500, 10);
  cbtm_model_enqueue(5, 64, 0x501, 11);
  present(5, 0x500, 64, 0, 200000, 145000, 145000, 1, 0, 0, 40);
  cbtm_model_queue_commit(5, RATE(128), RATE(128), 0, 0x1, 16, 41);
  expect_u64("generation while pending", (uint64_t)cbtm_model_queue_gen(5), 1);
  cbtm_model_departure(5, 210000, 42);
  expect_u64("generation after the departure", (uint64_t)cbtm_model_queue_gen(5), 2);
  present(5, 0x501, 64, 0, 215376, 215376, 215376, 2, 0, 0, 43);
  cbtm_model_departure(5, 215376, 43);
  cbtm_model_final(50);
  expect_u64("pending commit errors", cbtm_model_errors() - before, 0);
}

/* LATENESS
   At 64.0 with B = 0 and a full bucket, a packet with E = A = 145,000 is
   late when a > max(ceil(S) + tau, E) + 64 * 9,236 = 736,104. Departing at
   cycle 147 (735,000) is on time, at cycle 148 (740,000) late. */
static void test_late(void) {
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(7, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(7, 64, 0x700, 10);
  present(7, 0x700, 64, 0, 735000, 145000, 145000, 1, 0, 0, 147);
  cbtm_model_departure(7, 735000, 147);
  expect_u64("on time", cbtm_model_late(), 0);

  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_quiet(1);
  cbtm_model_queue_commit(6, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(6, 64, 0x600, 10);
  present(6, 0x600, 64, 0, 740000, 145000, 145000, 1, 0, 0, 148);
  cbtm_model_departure(6, 740000, 148);
  cbtm_model_quiet(0);
  expect_u64("late", cbtm_model_late(), 1);
}

/* REJECTS
   With no departures the depth count is exact: queue 9 has limit 2, so its
   third descriptor must be rejected with reason 4. */
static void test_rejects(void) {
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(9, RATE(64), RATE(64), 0, 0x1, 2, 1);
  cbtm_model_enqueue(300, 100, 0x900, 10);
  cbtm_model_enqueue(8, 100, 0x901, 11);
  cbtm_model_enqueue(9, 63, 0x902, 12);
  cbtm_model_enqueue(9, 100, 0x903, 13);
  cbtm_model_enqueue(9, 100, 0x904, 14);
  cbtm_model_enqueue(9, 9217, 0x905, 15);
  cbtm_model_enqueue(9, 100, 0x906, 16);
  reject(300, 1, 0x900, 20);
  reject(8, 2, 0x901, 21);
  reject(9, 3, 0x902, 22);
  reject(9, 3, 0x905, 23);
  reject(9, 4, 0x906, 24);
  expect_u64("reject errors", cbtm_model_errors(), 0);

  /* wrong reason */
  cbtm_model_quiet(1);
  cbtm_model_enqueue(9, 100, 0x907, 30);
  reject(9, 5, 0x907, 31);
  cbtm_model_quiet(0);
  expect_u64("wrong reason caught", cbtm_model_errors(), 1);
  expect_u64("refused commit, I_p > I_s", (uint64_t)cbtm_model_queue_commit_refused(RATE(64), RATE(65), 0, 1, 1), 1);
  expect_u64("refused commit, I_s below 64.0", (uint64_t)cbtm_model_queue_commit_refused(RATE(64) - 1, RATE(63), 0, 1, 1), 1);
  expect_u64("refused commit, class 4", (uint64_t)cbtm_model_queue_commit_refused(RATE(64), RATE(64), 0, 0x41, 1), 1);
  expect_u64("refused commit, limit", (uint64_t)cbtm_model_queue_commit_refused(RATE(64), RATE(64), 0, 1, 4097), 1);
  expect_u64("accepted commit, B = 2^24", (uint64_t)cbtm_model_queue_commit_refused(RATE(64), RATE(64), 1u << 24, 1, 4096), 0);
}

/* LIMITS UNTIL DEPARTURE
   Queue 1 has limit 2. Its first descriptor is presented in cycle 25 and
   departs in cycle 40, so it still counts for enqueues up to cycle 40, which
   must be rejected, and no longer for one in cycle 42. The enqueue of cycle
   43 finds two descriptors again and is caught when it is taken. */
static void test_limit_until_departure(void) {
  uint64_t before;
  cbtm_model_init(256, 64, 4, 4096, 0);
  before = cbtm_model_errors();
  cbtm_model_queue_commit(1, RATE(64), RATE(64), 0, 0x1, 2, 1);
  cbtm_model_enqueue(1, 64, 0x100, 10);
  cbtm_model_enqueue(1, 64, 0x101, 11);
  present(1, 0x100, 64, 0, 145000, 145000, 145000, 1, 0, 0, 25);
  cbtm_model_enqueue(1, 64, 0x102, 26);
  reject(1, 4, 0x102, 30);
  cbtm_model_departure(1, 200000, 40);
  cbtm_model_enqueue(1, 64, 0x103, 40);
  reject(1, 4, 0x103, 41);
  cbtm_model_enqueue(1, 64, 0x104, 42);
  expect_u64("limit until departure errors", cbtm_model_errors() - before, 0);
  cbtm_model_quiet(1);
  cbtm_model_enqueue(1, 64, 0x105, 43);
  cbtm_model_enqueue(300, 64, 0x106, 44);
  reject(300, 1, 0x106, 48);
  cbtm_model_quiet(0);
  expect_u64("accept over the limit caught", cbtm_model_errors() - before, 1);
}

/* WRONG DUE DATE AND PRIORITY
   Queue 10 (class 0) and queue 11 (class 1) both arrive at cycle 10 with
   E = 145,000. Presenting queue 11 at cycle 300 while queue 10 has waited
   since cycle 10 breaks strict priority (slack 38 + 48 cycles). */
static void test_negative(void) {
  uint64_t before = cbtm_model_errors();
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_quiet(getenv("MODEL_VERBOSE") == NULL);
  cbtm_model_queue_commit(10, RATE(64), RATE(64), 0, 0x01, 16, 1);
  cbtm_model_queue_commit(11, RATE(64), RATE(64), 0, 0x11, 16, 1);
  cbtm_model_enqueue(10, 64, 0xA00, 10);
  cbtm_model_enqueue(11, 64, 0xB00, 10);
  present(11, 0xB00, 64, 1, 1500000, 145000, 145000, 1, 0, 0, 300);
  expect_u64("priority violation caught", cbtm_model_errors() - before, 1);
  cbtm_model_departure(11, 1500000, 300);
  present(10, 0xA00, 64, 0, 1505376, 145000, 145001, 1, 0, 0, 301);
  expect_u64("wrong D caught", cbtm_model_errors() - before, 2);
  cbtm_model_quiet(0);
}

/* ADMISSION
   Two 100 Gb/s queues (I_s = I_p = 128.0, B = 0, w = 84) in one class:
   W(t) = 64 * (84 + t / 128) = 5,376 + t / 2 (+1 of rounding), so
   d(0) = max over D of [W(D) - 5,376 + W(D) - D] = 5,378, which exceeds
   delta = 0 (not admitted), and with one blocking frame of 5,376 ticks the
   lateness bound of 10,754 is within 591,104 (timely). A third queue takes
   the rates past the link and the bound is unbounded. */
static void test_admission(void) {
  double bound;
  cbtm_model_adm_clear();
  cbtm_model_adm_add(2, 0, RATE(128), RATE(128), 0, 84, 84);
  bound = cbtm_model_adm_delay_bound(0, 0);
  expect_true("delay bound of two 100 Gb/s queues", fabs(bound - 5378.0) < 0.5);
  expect_u64("not admitted", (uint64_t)cbtm_model_adm_admitted(), 0);
  expect_u64("timely", (uint64_t)cbtm_model_adm_timely(0), 1);
  cbtm_model_adm_clear();
  cbtm_model_adm_add(3, 0, RATE(128), RATE(128), 0, 84, 84);
  expect_true("overloaded bound", isinf(cbtm_model_adm_delay_bound(0, 0)));
  expect_u64("overloaded not timely", (uint64_t)cbtm_model_adm_timely(0), 0);

  /* Eight queues at 1/16 of the link, I_p = 64.0, B = 1,520, frames of 84
     to 1,520 wire bytes: seven of them can release 1,520-byte frames at once,
     7 * 64 * 1,520 = 680,960 > 591,104, so timeliness is not guaranteed. With
     B = 84 and 84-byte frames it is. */
  cbtm_model_adm_clear();
  cbtm_model_adm_add(8, 0, RATE(1024), RATE(64), 1520, 84, 1520);
  cbtm_model_adm_add(1, 1, RATE(1024), RATE(64), 1520, 84, 1520);
  expect_true("finite bound", !isinf(cbtm_model_adm_delay_bound(0, 0)));
  expect_u64("bursts of jumbo frames not timely", (uint64_t)cbtm_model_adm_timely(0), 0);
  cbtm_model_adm_clear();
  cbtm_model_adm_add(8, 0, RATE(1024), RATE(64), 84, 84, 84);
  cbtm_model_adm_add(1, 1, RATE(1024), RATE(64), 84, 84, 84);
  expect_u64("small bursts timely", (uint64_t)cbtm_model_adm_timely(0), 1);
}

/* COMMIT ON AN IDLE QUEUE
   Queue 2 at 640.0, peak 64.0, B = 3,000 (tau = 1,920,000) sends 0x200
   (w = 1,520) at a = 600,000: S = -347,200, E_st = 697,280 and
   delta = 875,520. B = 1,000 (tau' = 640,000) is committed in cycle 150
   while the queue is idle: S' = S + tau - tau' = 932,800 (the debt limit
   750,000 + 378,306,560 does not bind), E_st is raised to 932,800 and delta
   is limited to 640,000. 0x201 arrives in cycle 200, A = 1,095,000:
   E = A, S* = max(932,800, A - tau') = 932,800 and
   D = E + max(932,800 + 640,000 - E, 640,000) = 1,735,000. */
static void test_idle_commit(void) {
  uint64_t before = cbtm_model_errors();
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(2, RATE(640), RATE(64), 3000, 0x1, 16, 1);
  cbtm_model_enqueue(2, 1500, 0x200, 100);
  present(2, 0x200, 1500, 0, 600000, 595000, 595000, 1, 0, 0, 120);
  cbtm_model_departure(2, 600000, 120);
  cbtm_model_queue_commit(2, RATE(640), RATE(64), 1000, 0x1, 16, 150);
  cbtm_model_enqueue(2, 1500, 0x201, 200);
  present(2, 0x201, 1500, 0, 1095000, 1095000, 1735000, 2, 0, 0, 219);
  cbtm_model_departure(2, 1095000, 219);
  cbtm_model_final(300);
  expect_u64("idle commit errors", cbtm_model_errors() - before, 0);
}

/* SPARSE PACKET BEHIND A JUMBO FRAME
   Queue 30 (class 0, 64.0) takes a jumbo frame (w = 9,236, 591,104 ticks of
   wire) at cycle 1,020, A = 5,100,000 + 95,000 = 5,195,000, presented and
   departing at cycle 1,039 with a = 5,195,000. Queue 31 (class 1, 1,280.0)
   takes a 64-byte packet one cycle later, A = 5,200,000 = E = D. It waits
   for the wire and departs at cycle 1,040 with a = 5,195,000 + 591,104 =
   5,786,104. The late threshold is E + 64 * 9,236 = 5,791,104, so it is on
   time by 5,000 ticks. Taking A at the handshake (5,105,000) would put the
   threshold at 5,696,104 and make it late. */
static void test_arrival_offset(void) {
  uint64_t before = cbtm_model_errors();
  const uint64_t jumbo_a = 1020 * 5000 + 95000;
  const uint64_t sparse_a = 1021 * 5000 + 95000;
  const uint64_t sparse_dep = jumbo_a + 64 * 9236;
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(30, RATE(64), RATE(64), 0, 0x01, 16, 1);
  cbtm_model_queue_commit(31, RATE(1280), RATE(64), 0, 0x11, 16, 1);
  cbtm_model_enqueue(30, 9216, 0x3000, 1020);
  cbtm_model_enqueue(31, 64, 0x3100, 1021);
  present(30, 0x3000, 9216, 0, jumbo_a, jumbo_a, jumbo_a, 1, 0, 0, 1039);
  cbtm_model_departure(30, jumbo_a, 1039);
  present(31, 0x3100, 64, 1, sparse_dep, sparse_a, sparse_a, 1, 0, 0, 1040);
  cbtm_model_departure(31, sparse_dep, 1040);
  cbtm_model_final(1100);
  expect_true("threshold with the offset", sparse_dep <= sparse_a + 64 * 9236);
  expect_true("threshold without the offset", sparse_dep > sparse_a - 95000 + 64 * 9236);
  expect_u64("sparse after jumbo errors", cbtm_model_errors() - before, 0);
  expect_u64("sparse after jumbo late", cbtm_model_late(), 0);
}

/* FULL BUCKET
   1 Mb/s (I_s = 12,800,000.0), B = 2^24 bytes, I_p = 64.0, jumbo frames
   (w = 9,236): tau = 2^24 * 12,800,000, P_s = 9,236 * 12,800,000 and
   P_p = 591,104, which is also the wire time. From a full bucket the burst
   runs at line rate, a_k = a_0 + k P_p, while the bucket point
   S_k = a_0 - tau + k P_s stays at or behind a_k, that is for
   k <= tau / (P_s - P_p), 1,817 packets and more than 2^24 wire bytes.
   Packet 1,817 waits for E = S_1817. Due dates follow
   D_k = E_k + min(max(a_0 + k P_s - E_k, delta), H) with delta = P_s - P_p,
   and the first packet has max(0, delta_st): 0 after reset, P_s - P_p
   after an earlier burst. */
typedef __int128 wide;

#define SUSTAIN_1M UINT64_C(12800000)
#define JUMBO 9216
#define JUMBO_WIRE 9236
#define BURST_PACKETS 1818
#define HORIZON ((wide)1 << 45)

static uint64_t port(wide t) { return (uint64_t)t & (T48 - 1); }

static void run_full_burst(int queue, uint32_t handle, uint64_t now_at_reset, uint64_t first_cycle,
                           int after_reset, uint64_t *last_cycle, wide *last_a) {
  const wide tau = (wide)(UINT64_C(1) << 24) * SUSTAIN_1M;
  const wide prod_s = (wide)JUMBO_WIRE * SUSTAIN_1M;
  const wide prod_p = (wide)JUMBO_WIRE * 64;
  const wide a0 = (wide)now_at_reset + (wide)first_cycle * 5000 + 95000;
  const wide line_count = 1 + tau / (prod_s - prod_p);
  uint64_t hs = 0;
  int enq = 0, k;
  expect_u64("packets at line rate", (uint64_t)line_count, 1817);
  expect_true("burst covers 16 MiB", line_count * JUMBO_WIRE >= (wide)1 << 24);
  expect_true("burst within 16 MiB plus one packet", (line_count - 1) * JUMBO_WIRE < (wide)1 << 24);

  for (k = 0; k < BURST_PACKETS; k++) {
    wide eligible = k < line_count ? a0 + k * prod_p : a0 - tau + k * prod_s;
    wide slack = k == 0 ? (after_reset ? 0 : prod_s - prod_p) : a0 + k * prod_s - eligible;
    wide due;
    uint64_t cycle = (uint64_t)((eligible - (wide)now_at_reset) / 5000);
    if (k > 0 && slack < prod_s - prod_p) slack = prod_s - prod_p;
    due = eligible + (slack < HORIZON ? slack : HORIZON);
    if (cycle < hs) cycle = hs;
    while (enq < BURST_PACKETS && first_cycle + (uint64_t)enq <= cycle) {
      cbtm_model_enqueue((uint32_t)queue, JUMBO, handle + (uint32_t)enq, first_cycle + (uint64_t)enq);
      enq++;
    }
    present(queue, handle + (uint32_t)k, JUMBO, 0, port(eligible), port(eligible), port(due), 1, 0, 0, cycle);
    cbtm_model_departure(queue, port(eligible), cycle);
    hs = cycle;
    *last_a = eligible;
  }
  *last_cycle = hs;
}

static void test_full_bucket(void) {
  const uint64_t now_at_reset = 0;
  const wide prod_s = (wide)JUMBO_WIRE * SUSTAIN_1M;
  uint64_t before = cbtm_model_errors();
  uint64_t last_cycle, second;
  wide last_a;
  cbtm_model_init(256, 64, 4, 4096, now_at_reset);
  cbtm_model_queue_commit(20, RATE(SUSTAIN_1M), RATE(64), UINT32_C(1) << 24, 0x1, 4096, 1);
  run_full_burst(20, 0x20000, now_at_reset, 10, 1, &last_cycle, &last_a);
  expect_u64("burst after reset errors", cbtm_model_errors() - before, 0);

  /* Long idle: the second burst starts 300,000,000 ticks before 2^49, more
     than a whole 48-bit range after the first, and crosses the wrap at
     about its 507th packet. */
  second = ((UINT64_C(1) << 49) - 300000000 - now_at_reset) / 5000;
  expect_true("idle refills the bucket", (wide)second * 5000 + 95000 >= last_a + 2 * prod_s +
                                                                      ((wide)1 << 24) * SUSTAIN_1M);
  expect_true("idle longer than the time range", (wide)second * 5000 - last_a > (wide)T48);
  run_full_burst(20, 0x30000, now_at_reset, second, 0, &last_cycle, &last_a);
  cbtm_model_final(last_cycle + 10);
  expect_u64("burst after idle and wrap errors", cbtm_model_errors() - before, 0);
  expect_u64("full bucket late", cbtm_model_late(), 0);
  expect_u64("full bucket bound", cbtm_model_bound_errors(), 0);
}

/* COUNTERS
   Queue 40 at 64.0: three 64-byte packets (w = 84) depart in cycles 29, 30
   and 31, and a 63-byte descriptor enqueued in cycle 13 is dropped. A read
   counts every event at least 64 cycles before its address handshake and
   none after its data handshake. Clears run from cycles 300 to 302 and 600
   to 610, and a fourth packet departs in cycle 469. */
static void counter_expect(const char *what, int which, uint64_t value, uint64_t addr, uint64_t data, int allowed) {
  uint64_t before = cbtm_model_errors();
  int seen;
  cbtm_model_quiet(!allowed);
  seen = cbtm_model_counter_check(40, which, value, addr, data);
  cbtm_model_quiet(0);
  expect_u64(what, (uint64_t)seen, (uint64_t)allowed);
  expect_u64(what, cbtm_model_errors() - before, allowed ? 0 : 1);
}

static void test_counters(void) {
  uint64_t before;
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(40, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(40, 64, 0x4000, 10);
  cbtm_model_enqueue(40, 64, 0x4001, 11);
  cbtm_model_enqueue(40, 64, 0x4002, 12);
  cbtm_model_enqueue(40, 63, 0x4003, 13);
  reject(40, 3, 0x4003, 15);
  present(40, 0x4000, 64, 0, 145000, 145000, 145000, 1, 0, 0, 29);
  cbtm_model_departure(40, 145000, 29);
  present(40, 0x4001, 64, 0, 150376, 150376, 150376, 1, 0, 0, 30);
  cbtm_model_departure(40, 150376, 30);
  present(40, 0x4002, 64, 0, 155752, 155752, 155752, 1, 0, 0, 31);
  cbtm_model_departure(40, 155752, 31);
  before = cbtm_model_errors();

  /* Read at 94 and 96: cycles 29 and 30 are in, 31 may be */
  counter_expect("bytes 168 in flight", 0, 168, 94, 96, 1);
  counter_expect("bytes 252 in flight", 0, 252, 94, 96, 1);
  counter_expect("bytes 84 too low", 0, 84, 94, 96, 0);
  counter_expect("bytes 336 too high", 0, 336, 94, 96, 0);
  counter_expect("drops 0 near the event", 1, 0, 60, 61, 1);
  counter_expect("drops 1 near the event", 1, 1, 60, 61, 1);
  counter_expect("drops 2 too high", 1, 2, 60, 61, 0);
  counter_expect("drops 1 settled", 1, 1, 100, 101, 1);
  counter_expect("drops 0 settled", 1, 0, 100, 101, 0);
  counter_expect("late 0", 2, 0, 100, 101, 1);
  counter_expect("late 1", 2, 1, 100, 101, 0);
  expect_u64("expected bytes", cbtm_model_counter_expected(40, 0), 252);
  expect_u64("expected drops", cbtm_model_counter_expected(40, 1), 1);

  cbtm_model_counter_clear(40, 300, 302);
  counter_expect("bytes after clear", 0, 0, 400, 401, 1);
  counter_expect("bytes not cleared", 0, 252, 400, 401, 0);
  counter_expect("drops after clear", 1, 0, 400, 401, 1);

  cbtm_model_enqueue(40, 64, 0x4004, 450);
  present(40, 0x4004, 64, 0, 2345000, 2345000, 2345000, 1, 0, 0, 469);
  cbtm_model_departure(40, 2345000, 469);
  expect_u64("expected bytes after clear", cbtm_model_counter_expected(40, 0), 84);

  /* A read inside a clear may see the count before or after it */
  cbtm_model_counter_clear(40, 600, 610);
  counter_expect("bytes cleared during read", 0, 0, 605, 606, 1);
  counter_expect("bytes kept during read", 0, 84, 605, 606, 1);
  counter_expect("bytes doubled during read", 0, 168, 605, 606, 0);
  counter_expect("bytes wrapped below", 0, UINT64_MAX, 605, 606, 0);
  expect_u64("expected bytes after second clear", cbtm_model_counter_expected(40, 0), 0);
  expect_u64("counter checks", cbtm_model_counter_checks(), 18);
  cbtm_model_final(700);
  expect_u64("counter reads refused", cbtm_model_errors() - before, 8);
}

/* LATE COUNTER
   Queue 6 departs late in cycle 148 (see LATENESS). */
static void test_late_counter(void) {
  uint64_t before;
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_quiet(1);
  cbtm_model_queue_commit(6, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(6, 64, 0x600, 10);
  present(6, 0x600, 64, 0, 740000, 145000, 145000, 1, 0, 0, 148);
  cbtm_model_departure(6, 740000, 148);
  before = cbtm_model_errors();
  expect_u64("late read 1", (uint64_t)cbtm_model_counter_check(6, 2, 1, 300, 301), 1);
  expect_u64("late read 0", (uint64_t)cbtm_model_counter_check(6, 2, 0, 300, 301), 0);
  expect_u64("late read 1 in flight", (uint64_t)cbtm_model_counter_check(6, 2, 1, 200, 201), 1);
  expect_u64("late read 0 in flight", (uint64_t)cbtm_model_counter_check(6, 2, 0, 200, 201), 1);
  expect_u64("bytes read", (uint64_t)cbtm_model_counter_check(6, 0, 84, 300, 301), 1);
  cbtm_model_quiet(0);
  expect_u64("late counter errors", cbtm_model_errors() - before, 1);
}

/* COMMIT AGAINST A WAITING ENTRY
   Queue 50 at 640.0 (B = 0, w = 1,520, P = 972,800). 0x5000 departs in cycle
   29 at 145,000: S = E_st = 1,117,800. The entry of 0x5001 (A = 150,000) is
   then formed under generation 1 with E = D = 1,117,800. 64.0 is committed
   in cycle 100 while it waits, so the commit is pending. 0x5001 is presented
   in cycle 223 with generation 1 and its old E and D, and is charged under
   640.0: S = E_st = 2,090,600. The commit then applies (no clamp, L' =
   37,830,656), and 0x5002 is formed under generation 2 with E = D =
   2,090,600, presented in cycle 418 after wire_free = 1,215,080. */
static void test_commit_waiting(void) {
  uint64_t before = cbtm_model_errors();
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(50, RATE(640), RATE(640), 0, 0x1, 16, 1);
  cbtm_model_enqueue(50, 1500, 0x5000, 10);
  cbtm_model_enqueue(50, 1500, 0x5001, 11);
  cbtm_model_enqueue(50, 1500, 0x5002, 12);
  present(50, 0x5000, 1500, 0, 145000, 145000, 145000, 1, 0, 0, 29);
  cbtm_model_departure(50, 145000, 29);
  cbtm_model_queue_commit(50, RATE(64), RATE(64), 0, 0x1, 16, 100);
  expect_u64("generation while waiting", (uint64_t)cbtm_model_queue_gen(50), 1);
  present(50, 0x5001, 1500, 0, 1117800, 1117800, 1117800, 1, 0, 0, 223);
  cbtm_model_departure(50, 1117800, 223);
  expect_u64("generation after the departure", (uint64_t)cbtm_model_queue_gen(50), 2);
  present(50, 0x5002, 1500, 0, 2090600, 2090600, 2090600, 2, 0, 0, 418);
  cbtm_model_departure(50, 2090600, 418);
  cbtm_model_final(500);
  expect_u64("commit against a waiting entry", cbtm_model_errors() - before, 0);
  expect_u64("waiting entry bound", cbtm_model_bound_errors(), 0);
}

/* 2 L BOUND
   Queue 60 at 1 Mb/s (I_s = I_p = 12,800,000.0, B = 0) sends a jumbo frame
   at 145,000, so E_st = 145,000 + 118,220,800,000 (peak term). 64.0 is
   committed while the queue is idle (cycle 100): S' is clamped to
   500,000 + L' with L' = 37,830,656, but E_st is only ever raised, so the
   next packet (cycle 200) gets E = D = 118,220,945,000 under generation 2.
   Its E lies 118,219,845,000 ticks after formation (taken as 20 cycles
   after its enqueue), far beyond 2 L' = 75,661,312 but within 2 L of the
   1 Mb/s contract that charged the last departure (15,132,262,400,000),
   which the bound takes as its L. */
static void test_bound(void) {
  const uint64_t eligible = 145000 + UINT64_C(118220800000);
  uint64_t far;
  uint64_t before = cbtm_model_errors();
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(60, RATE(SUSTAIN_1M), RATE(SUSTAIN_1M), 0, 0x1, 16, 1);
  cbtm_model_enqueue(60, 9216, 0x6000, 10);
  present(60, 0x6000, 9216, 0, 145000, 145000, 145000, 1, 0, 0, 29);
  cbtm_model_departure(60, 145000, 29);
  cbtm_model_quiet(1);
  cbtm_model_queue_commit(60, RATE(64), RATE(64), 0, 0x1, 16, 100);
  cbtm_model_enqueue(60, 64, 0x6001, 200);
  present(60, 0x6001, 64, 0, eligible, eligible, eligible, 2, 0, 0, eligible / 5000);
  cbtm_model_departure(60, eligible, eligible / 5000);
  cbtm_model_quiet(0);
  expect_u64("bound under the earlier contract", cbtm_model_bound_errors(), 0);
  expect_u64("no error after a rate rise", cbtm_model_errors() - before, 0);

  /* An E three debt limits of 64.0 past formation breaks the bound. */
  far = 145000 + 3 * UINT64_C(37830656);
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(61, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(61, 64, 0x6100, 10);
  cbtm_model_quiet(1);
  present(61, 0x6100, 64, 0, far, far, far, 1, 0, 0, 29);
  cbtm_model_quiet(0);
  expect_u64("bound reported", cbtm_model_bound_errors(), 1);
}

/* ORDER AMONG QUEUES OF ENABLED GROUPS
   Group 5 is enabled at 64.0 with a 16 MiB burst. Queue 72 (class 2) of the
   group departs in cycle 24 at 120,000, which applies the group commit and
   leaves E_g = 125,376. Queue 70 (class 0, group 5) arrives in cycle 10
   with D = 145,000, and queue 71 (class 0, group 6, disabled) in cycle 11
   with D = 150,000. Queue 71 is presented in cycle 300 while queue 70 has
   waited since cycle 96 with the earlier due date, which breaks the order.
   A second waiting entry of the group and class (queue 74) makes no
   difference, because the group can send both within R, so neither may
   park. The same overtaking is legal when the group changed within the
   order window (a group commit in cycle 250), when the group is far from
   eligible (1 Mb/s peak, E_g = 120,000 + 84 * 12,800,000), and when one
   entry's charge exceeds R (1 Mb/s sustained, 64.0 peak, charge
   84 * 12,800,000), because its entries may park. A 9,216-byte frame of
   class 1 in the group (queue 75, charge 591,104, above R) leaves the
   overtaking an error, because the charges of a lower class do not count
   toward the projection of class 0. */
static uint64_t group_order_case(int variant) {
  uint64_t before;
  uint64_t group_peak = variant == 3 ? RATE(SUSTAIN_1M) : RATE(64);
  uint64_t group_sustain = variant == 3 || variant == 4 ? RATE(SUSTAIN_1M) : RATE(64);
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_group_commit(5, group_sustain, group_peak, UINT32_C(1) << 24, 1, 1);
  cbtm_model_queue_commit(72, RATE(64), RATE(64), 0, 0x50021, 16, 1);
  cbtm_model_queue_commit(70, RATE(64), RATE(64), 0, 0x50001, 16, 1);
  cbtm_model_queue_commit(71, RATE(64), RATE(64), 0, 0x60001, 16, 1);
  cbtm_model_queue_commit(74, RATE(64), RATE(64), 0, 0x50001, 16, 1);
  cbtm_model_queue_commit(75, RATE(64), RATE(64), 0, 0x50011, 16, 1);
  cbtm_model_enqueue(72, 64, 0x7200, 5);
  cbtm_model_enqueue(70, 64, 0x7000, 10);
  cbtm_model_enqueue(71, 64, 0x7100, 11);
  if (variant == 2) cbtm_model_enqueue(74, 64, 0x7400, 12);
  if (variant == 5) cbtm_model_enqueue(75, 9216, 0x7500, 12);
  present(72, 0x7200, 64, 2, 120000, 120000, 120000, 1, 1, 5, 24);
  cbtm_model_departure(72, 120000, 24);
  if (variant == 1) cbtm_model_group_commit(5, group_sustain, group_peak, UINT32_C(1) << 24, 1, 250);
  before = cbtm_model_errors();
  cbtm_model_quiet(1);
  present(71, 0x7100, 64, 0, 1500000, 150000, 150000, 1, 0, 6, 300);
  cbtm_model_quiet(0);
  return cbtm_model_errors() - before;
}

static void test_group_order(void) {
  expect_u64("overtaking in an eligible group", group_order_case(0), 1);
  expect_u64("overtaking after a group commit", group_order_case(1), 0);
  expect_u64("overtaking with two entries of the group waiting", group_order_case(2), 1);
  expect_u64("overtaking under the group stamp floor", group_order_case(3), 0);
  expect_u64("overtaking while the group charges exceed R", group_order_case(4), 0);
  expect_u64("overtaking while a lower class of the group holds charges above R", group_order_case(5), 1);
}

/* PARKED LIST ORDER
   Group 7 has a 1 Mb/s sustained rate, so the charge of one 64-byte entry
   (84 * 12,800,000 ticks) exceeds R and its entries may park. Queue 82
   (class 2) departs in cycle 24 at 120,000 and shows the group commit
   applied. With a 64.0 peak and a 16 MiB burst E_g becomes 125,376, so no
   command of the group can bounce. Queue 80 (class 1) arrives in cycle 10
   with D = 145,000 and reaches the limiter by cycle 96. Queue 81 (class 1)
   arrives in cycle 200 with D = 1,095,000 and cannot reach it before
   cycle 200. Its list is FIFO, so presenting queue 81 first is an error.
   Queue 80 first is legal, and so is queue 81 first with a 1 Mb/s peak,
   because E_g then lies 215,040 cycles ahead and queue 80 may have
   bounced. With R = 50,000 queue 81 first is legal too, because E - R of
   queue 80 (cycle 19) comes after its enqueue, so it may have waited in the
   queue wheel for any time. */
static uint64_t list_case(int variant) {
  uint64_t before, cycle;
  uint64_t peak = variant == 2 ? RATE(SUSTAIN_1M) : RATE(64);
  uint64_t group_eligible = variant == 2 ? 120000 + UINT64_C(84) * SUSTAIN_1M : 125376;
  cbtm_model_init(256, 64, 4, 4096, 0);
  if (variant == 3) cbtm_model_set_global(CBTM_MODEL_RELEASE_LEAD, 50000, 1);
  cbtm_model_group_commit(7, RATE(SUSTAIN_1M), peak, UINT32_C(1) << 24, 1, 1);
  cbtm_model_queue_commit(80, RATE(64), RATE(64), 0, 0x70011, 16, 1);
  cbtm_model_queue_commit(81, RATE(64), RATE(64), 0, 0x70011, 16, 1);
  cbtm_model_queue_commit(82, RATE(64), RATE(64), 0, 0x70021, 16, 1);
  cbtm_model_enqueue(82, 64, 0x8200, 5);
  cbtm_model_enqueue(80, 64, 0x8000, 10);
  present(82, 0x8200, 64, 2, 120000, 120000, 120000, 1, 1, 7, 24);
  cbtm_model_departure(82, 120000, 24);
  for (cycle = 25; cycle <= 200; cycle++) cbtm_model_cycle(cycle, 0, 0, 0);
  cbtm_model_enqueue(81, 64, 0x8100, 200);
  for (cycle = 201; cycle <= 219; cycle++) cbtm_model_cycle(cycle, 0, 0, 0);
  before = cbtm_model_errors();
  cbtm_model_quiet(1);
  if (variant == 1) {
    present(80, 0x8000, 64, 1, 1095000, 145000, 145000, 1, 1, 7, 219);
    cbtm_model_departure(80, 1095000, 219);
    cbtm_model_cycle(220, 0, 0, 0);
    present(81, 0x8100, 64, 1, 1100376, 1095000, 1095000, 1, 1, 7, 220);
  } else {
    cbtm_model_cycle(220, 0, 0, 0);
    uint64_t stamp = group_eligible > 1100000 ? group_eligible : 1100000;
    present(81, 0x8100, 64, 1, stamp, 1095000, 1095000, 1, 1, 7, 220);
  }
  cbtm_model_quiet(0);
  return cbtm_model_errors() - before;
}

static void test_list_order(void) {
  expect_u64("parked list overtaken", list_case(0), 1);
  expect_u64("parked list in order", list_case(1), 0);
  expect_u64("parked list after a possible bounce", list_case(2), 0);
  expect_u64("parked list behind an entry that may wait in the wheel", list_case(3), 0);
  expect_true("group list checks counted", cbtm_model_group_order_checks() > 0);
}

/* GROUP_STATUS
   Queue 84 of group 9 is presented in cycle 30 and held. A commit of group
   9 is written in cycle 40 (response in cycle 42). While the command is
   presented the commit cannot apply, so only pending 1 with generation 1
   is allowed. After the departure, pending 1 with generation 1 and
   pending 0 with generation 2 are both allowed. Once a presentation shows
   generation 2, only pending 0 with generation 2 is. */
static void test_group_status(void) {
  uint64_t before, start;
  cbtm_model_init(256, 64, 4, 4096, 0);
  start = cbtm_model_errors();
  cbtm_model_group_commit(9, RATE(640), RATE(64), 100000, 1, 1);
  cbtm_model_queue_commit(84, RATE(64), RATE(64), 0, 0x90001, 16, 1);
  cbtm_model_enqueue(84, 64, 0x8400, 10);
  cbtm_model_enqueue(84, 64, 0x8401, 11);
  present(84, 0x8400, 64, 0, 150000, 145000, 145000, 1, 1, 9, 30);
  expect_true("status with the first commit applied", cbtm_model_group_status_check(9, 0x0100, 35, 37));
  cbtm_model_commit_issued(40);
  cbtm_model_group_commit(9, RATE(640), RATE(64), 200000, 1, 42);
  before = cbtm_model_errors();
  cbtm_model_quiet(1);
  expect_true("pending while held", cbtm_model_group_status_check(9, 0x0101, 50, 52));
  expect_true("applied while held refused", !cbtm_model_group_status_check(9, 0x0200, 50, 52));
  expect_true("old generation without pending refused", !cbtm_model_group_status_check(9, 0x0100, 50, 52));
  cbtm_model_quiet(0);
  expect_u64("status errors while held", cbtm_model_errors() - before, 2);
  cbtm_model_departure(84, 300000, 60);
  expect_true("pending after the departure", cbtm_model_group_status_check(9, 0x0101, 70, 72));
  present(84, 0x8401, 64, 0, 400000, 305376, 305376, 1, 2, 9, 80);
  cbtm_model_departure(84, 400000, 80);
  before = cbtm_model_errors();
  cbtm_model_quiet(1);
  expect_true("pending after the new generation refused", !cbtm_model_group_status_check(9, 0x0201, 90, 92));
  cbtm_model_quiet(0);
  expect_true("applied after the new generation", cbtm_model_group_status_check(9, 0x0200, 90, 92));
  expect_u64("status errors after the new generation", cbtm_model_errors() - before, 1);
  expect_u64("status case errors", cbtm_model_errors() - start, 3);
  expect_u64("status checks counted", cbtm_model_group_status_checks(), 7);
}

/* FIFO TIES
   Queue 90 (640.0, peak 64.0, B = 3,000, tau = 1,920,000, frames of 1,230
   bytes, w = 1,250, P_s = 800,000, P_p = 80,000) sends its first packet at
   145,000: S = -975,000, E_st = 225,000, delta = 720,000. Its second packet
   (A = 150,000) gets E = 225,000 and D = 945,000, and is in the heap by
   cycle 115. Queue 91 (64.0) arrives in cycle 170 with E = D = 945,000 and
   cannot join its heap before cycle 170. Presenting queue 91 first breaks
   the FIFO order among equal due dates. */
static uint64_t fifo_case(int in_order) {
  uint64_t before;
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(90, RATE(640), RATE(64), 3000, 0x1, 16, 1);
  cbtm_model_queue_commit(91, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(90, 1230, 0x9000, 10);
  cbtm_model_enqueue(90, 1230, 0x9001, 11);
  present(90, 0x9000, 1230, 0, 145000, 145000, 145000, 1, 0, 0, 29);
  cbtm_model_departure(90, 145000, 29);
  cbtm_model_enqueue(91, 64, 0x9100, 170);
  before = cbtm_model_errors();
  cbtm_model_quiet(1);
  if (in_order) {
    present(90, 0x9001, 1230, 0, 945000, 225000, 945000, 1, 0, 0, 189);
    cbtm_model_departure(90, 945000, 189);
    present(91, 0x9100, 64, 0, 1025000, 945000, 945000, 1, 0, 0, 190);
  } else {
    present(91, 0x9100, 64, 0, 945000, 945000, 945000, 1, 0, 0, 189);
  }
  cbtm_model_quiet(0);
  return cbtm_model_errors() - before;
}

static void test_fifo_ties(void) {
  expect_u64("FIFO tie broken", fifo_case(0), 1);
  expect_u64("FIFO tie kept", fifo_case(1), 0);
}

/* RELEASE LEAD LOWERED
   Queue 95 (6400.0, peak 6400.0, B = 0) departs in cycle 29 at 145,000, so
   its second packet gets E = D = 145,000 + 84 * 6,400 = 682,600 and must be
   in its heap by cycle 105 + 86 = 191 under R = 160,000. Queue 96 of the
   same class arrives in cycle 150 with E = D = 845,000 and is presented in
   cycle 200, which is an EDD error. A write in cycle 30 that lowers R to
   20,000 lets the wheel hold queue 95 until cycle 133, so it need not be
   in its heap before cycle 219 plus the four cycles the write may take,
   and the same presentation is legal. */
static uint64_t lead_lowered_case(int lowered) {
  uint64_t before, cycle;
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(95, RATE(6400), RATE(6400), 0, 0x1, 16, 1);
  cbtm_model_queue_commit(96, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(95, 64, 0x9500, 10);
  cbtm_model_enqueue(95, 64, 0x9501, 11);
  present(95, 0x9500, 64, 0, 145000, 145000, 145000, 1, 0, 0, 29);
  cbtm_model_departure(95, 145000, 29);
  if (lowered) cbtm_model_set_global(CBTM_MODEL_RELEASE_LEAD, 20000, 30);
  for (cycle = 30; cycle < 150; cycle++) cbtm_model_cycle(cycle, 0, 0, 0);
  cbtm_model_enqueue(96, 64, 0x9600, 150);
  for (cycle = 150; cycle < 200; cycle++) cbtm_model_cycle(cycle, 0, 0, 0);
  before = cbtm_model_errors();
  cbtm_model_quiet(1);
  present(96, 0x9600, 64, 0, 1000000, 845000, 845000, 1, 0, 0, 200);
  cbtm_model_quiet(0);
  return cbtm_model_errors() - before;
}

static void test_lead_lowered(void) {
  expect_u64("EDD order under the reset release lead", lead_lowered_case(0), 1);
  expect_u64("EDD order after the release lead was lowered", lead_lowered_case(1), 0);
}

/* WAIT BOUND
   Queue 95 (class 0, no group limit) gets a packet in cycle 10 with
   E = 145,000 and nothing is presented up to cycle 1,000. It is in the
   ready set from cycle 96, so the wait is reported once the link has been
   idle for the order window plus two maximum frames. Under a pause of its
   class the same wait is legal. */
static uint64_t idle_case(int paused) {
  uint64_t before, cycle;
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(95, RATE(64), RATE(64), 0, 0x1, 16, 1);
  cbtm_model_enqueue(95, 64, 0x9500, 10);
  before = cbtm_model_idle_errors();
  cbtm_model_quiet(1);
  for (cycle = 11; cycle <= 1000; cycle++) cbtm_model_cycle(cycle, paused ? 1 : 0, 0, 0);
  cbtm_model_quiet(0);
  return cbtm_model_idle_errors() - before;
}

static void test_wait_bound(void) {
  expect_u64("eligible entry left waiting", idle_case(0) > 0, 1);
  expect_u64("entry waiting under a pause", idle_case(1), 0);
}

/* RUN DUE DATES
   Queue 95 runs 64-byte frames (w = 84) at I_s = 640.0, I_p = 64.0 and
   B = 3,000, so tau = 1,920,000, P_s = 53,760 and P_p = 5,376, a peak term
   well inside 16 cycles. Three packets are linked from cycle 12 on. The
   first departs at its own E = A = 145,000, which leaves S = -1,721,240,
   E_st = 150,376 and delta = 48,384. The second gets E = 150,376 and
   D = 198,760, and departs late at 200,000 (cycle 40). The recurrence then
   gives the third E = 205,376 and D = 253,760, and the replay with the
   second departing at its own E gives D^lo = 252,520. Any reported due date
   from D^lo to D passes.
   Queue 96 sends 1,500-byte frames (w = 1,520, P_s = 972,800, P_p = 97,280)
   under the same contract. Its peak term exceeds 16 cycles, so it never
   runs and keeps the exact check. Its second packet (E = 242,280,
   D = 1,117,800) departs at 1,200,000, and the third must report exactly
   D = 2,172,800 with E = 1,297,280, although D^lo would be 2,090,600. */
static uint64_t run_due_case(int queue, uint64_t due) {
  int jumbo = queue == 96;
  int len = jumbo ? 1500 : 64;
  uint32_t h = (uint32_t)queue << 8;
  uint64_t before;
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(queue, RATE(640), RATE(64), 3000, 0x1, 16, 1);
  cbtm_model_enqueue(queue, len, h, 10);
  cbtm_model_enqueue(queue, len, h + 1, 11);
  cbtm_model_enqueue(queue, len, h + 2, 12);
  present(queue, h, len, 0, 145000, 145000, 145000, 1, 0, 0, 25);
  cbtm_model_departure(queue, 145000, 25);
  before = cbtm_model_errors();
  cbtm_model_quiet(1);
  if (jumbo) {
    present(queue, h + 1, len, 0, 242280, 242280, 1117800, 1, 0, 0, 26);
    cbtm_model_departure(queue, 1200000, 240);
    present(queue, h + 2, len, 0, 1297280, 1297280, due, 1, 0, 0, 241);
    cbtm_model_departure(queue, 1297280, 241);
  } else {
    present(queue, h + 1, len, 0, 150376, 150376, 198760, 1, 0, 0, 26);
    cbtm_model_departure(queue, 200000, 40);
    present(queue, h + 2, len, 0, 205376, 205376, due, 1, 0, 0, 41);
    cbtm_model_departure(queue, 205376, 41);
  }
  cbtm_model_final(300);
  cbtm_model_quiet(0);
  return cbtm_model_errors() - before;
}

/* RUN THROUGH A LONG FRAME
   Queue 98 has the contract of queue 95 and holds a 64-byte, a 1,500-byte
   and a 64-byte packet, linked from cycle 12 on. The first departs at its
   own E = 145,000, and its peak term of 5,376 ticks lets a run start, so
   the 1,500-byte packet (E = 150,376, D = 198,760) may be a run packet. It
   departs late at 200,000. A run ends only when no linked packet is left,
   so the third packet may be a run packet too, although the peak term
   before it is 97,280 ticks. The recurrence gives it E = 297,280 and
   D = 1,172,800, and the replay with the second packet departing at its own
   E gives D^lo = 1,171,560. */
static uint64_t run_long_frame_case(uint64_t due) {
  uint32_t h = 0x9800;
  uint64_t before;
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(98, RATE(640), RATE(64), 3000, 0x1, 16, 1);
  cbtm_model_enqueue(98, 64, h, 10);
  cbtm_model_enqueue(98, 1500, h + 1, 11);
  cbtm_model_enqueue(98, 64, h + 2, 12);
  before = cbtm_model_errors();
  cbtm_model_quiet(1);
  present(98, h, 64, 0, 145000, 145000, 145000, 1, 0, 0, 25);
  cbtm_model_departure(98, 145000, 25);
  present(98, h + 1, 1500, 0, 150376, 150376, 198760, 1, 0, 0, 26);
  cbtm_model_departure(98, 200000, 40);
  present(98, h + 2, 64, 0, 297280, 297280, due, 1, 0, 0, 41);
  cbtm_model_departure(98, 297280, 41);
  cbtm_model_final(300);
  cbtm_model_quiet(0);
  return cbtm_model_errors() - before;
}

/* RUN GENERATIONS
   Queue 97 at 64.0 (B = 0, so E = D) holds packets linked from cycle 10 on.
   A commit to 128.0 returns in cycle 29 while the first packet is presented.
   Packets picked before the commit keep generation 1, at most nine of them,
   and the commit then applies at the departure of the last one. Each packet
   departs at its own E, 5,376 ticks after the one before. With old_count =
   10 the tenth old-generation packet breaks the bound. A packet enqueued
   after the write response (late = 1) cannot have been picked before the
   commit, so it must not carry the old generation. */
static uint64_t run_generation_case(int old_count, int late) {
  uint64_t before, e = 145000;
  int k;
  cbtm_model_init(256, 64, 4, 4096, 0);
  cbtm_model_queue_commit(97, RATE(64), RATE(64), 0, 0x1, 16, 1);
  for (k = 0; k < 11; k++) cbtm_model_enqueue(97, 64, 0x9700 + (uint32_t)k, late && k == 2 ? 30 : 10 + (uint64_t)k);
  before = cbtm_model_errors();
  cbtm_model_quiet(1);
  for (k = 0; k < 11; k++) {
    uint64_t cycle = 29 + (uint64_t)k;
    int gen = k < old_count ? 1 : 2;
    if (late && k == 2) e = e > 245000 ? e : 245000;
    present(97, 0x9700 + (uint32_t)k, 64, 0, e, e, e, gen, 0, 0, cycle);
    if (k == 0) cbtm_model_queue_commit(97, RATE(128), RATE(128), 0, 0x1, 16, 29);
    cbtm_model_departure(97, e, cycle);
    e += gen == 1 ? 5376 : 10752;
  }
  cbtm_model_final(100);
  cbtm_model_quiet(0);
  return cbtm_model_errors() - before;
}

static void test_runs(void) {
  expect_u64("run due date at D^lo", run_due_case(95, 252520), 0);
  expect_u64("run due date at D", run_due_case(95, 253760), 0);
  expect_u64("run due date below D^lo", run_due_case(95, 252519), 1);
  expect_u64("run due date above D", run_due_case(95, 253761), 1);
  expect_u64("exact due date of a queue that cannot run", run_due_case(96, 2172800), 0);
  expect_u64("D^lo on a queue that cannot run", run_due_case(96, 2090600), 1);
  expect_u64("run due date behind a long frame at D^lo", run_long_frame_case(1171560), 0);
  expect_u64("run due date behind a long frame between D^lo and D", run_long_frame_case(1172000), 0);
  expect_u64("run due date behind a long frame at D", run_long_frame_case(1172800), 0);
  expect_u64("run due date behind a long frame below D^lo", run_long_frame_case(1171559), 1);
  expect_u64("run due date behind a long frame above D", run_long_frame_case(1172801), 1);
  expect_u64("nine old-generation packets", run_generation_case(9, 0), 0);
  expect_u64("one old-generation packet", run_generation_case(1, 0), 0);
  expect_u64("ten old-generation packets", run_generation_case(10, 0), 1);
  expect_u64("old generation on a packet enqueued after the commit", run_generation_case(3, 1), 1);
}

/* RANDOM TRAFFIC THROUGH AN IDEAL BLOCK
   A second, plain implementation of the recurrences drives the model as an
   ideal block would: entries join the heap of their class when now reaches
   E - R, the best entry by class, due date and join order is picked while
   the projected wire end stays within the lookahead, and TREADY is always
   high. The model must agree on every E, D, stamp, departure and late
   count. With misorder set, the ideal block takes the worst entry of the
   class instead, and the model must report it. */
#define SIM_QUEUES 24
#define SIM_DEPTH 64
#define SIM_GROUPS 2

typedef struct {
  uint64_t sustain, peak;
  wide tau;
  int cls, group;
  int fresh;
  wide bucket; /* 1/65536 ticks */
  wide stored_eligible, slack;
  wide arrival[SIM_DEPTH];
  int length[SIM_DEPTH];
  uint32_t handle[SIM_DEPTH];
  int head, count;
  int formed, joined;
  wide eligible, due;
  long join_order;
} sim_queue_t;

typedef struct {
  uint64_t sustain, peak;
  wide tau;
  int fresh;
  wide bucket, eligible;
} sim_group_t;

static uint64_t sim_state;

static uint64_t sim_random(uint64_t bound) {
  sim_state = sim_state * UINT64_C(6364136223846793005) + UINT64_C(1442695040888963407);
  return (sim_state >> 33) % bound;
}

static wide ceil_frac(wide x) {
  wide q = x / 65536;
  if (q * 65536 < x) q++;
  return q;
}

static wide wmax(wide x, wide y) { return x > y ? x : y; }
static wide wmin(wide x, wide y) { return x < y ? x : y; }

static void sim_form(sim_queue_t *q) {
  wide arrival = q->arrival[q->head];
  wide raised, slack;
  if (q->fresh) {
    q->eligible = arrival;
    raised = (arrival - q->tau) * 65536;
    slack = wmax(ceil_frac(raised) + q->tau - q->eligible, 0);
  } else {
    q->eligible = wmax(q->stored_eligible, arrival);
    raised = wmax(q->bucket, (arrival - q->tau) * 65536);
    slack = wmax(ceil_frac(raised) + q->tau - q->eligible, q->slack);
  }
  q->due = q->eligible + wmin(slack, HORIZON);
  q->formed = 1;
  q->joined = 0;
}

static uint64_t run_ideal_block(uint64_t seed, int misorder, uint64_t *late_seen, uint64_t *late_expected) {
  static sim_queue_t queues[SIM_QUEUES];
  static sim_group_t groups[SIM_GROUPS];
  const wide lead = 160000, lookahead = 240000;
  const uint64_t cycles = 80000;
  wide wire_free = 0;
  uint64_t before, cycle, late = 0;
  uint32_t next_handle = 1;
  long join_count = 0;
  int i;

  sim_state = seed;
  memset(queues, 0, sizeof queues);
  memset(groups, 0, sizeof groups);
  cbtm_model_init(256, 64, 4, 4096, T48 - 20000000);
  before = cbtm_model_errors();
  for (i = 0; i < SIM_GROUPS; i++) {
    sim_group_t *g = &groups[i];
    g->sustain = RATE(64 + sim_random(64));
    g->peak = RATE(64);
    g->tau = (wide)(((unsigned __int128)20000 * g->sustain) >> 16);
    g->fresh = 1;
    cbtm_model_group_commit(1 + i, g->sustain, g->peak, 20000, 1, 1);
  }
  for (i = 0; i < SIM_QUEUES; i++) {
    sim_queue_t *q = &queues[i];
    uint32_t burst = (uint32_t)sim_random(4) * 5000;
    q->sustain = RATE(64 + sim_random(600)) + sim_random(65536);
    q->peak = sim_random(2) ? RATE(64) : q->sustain;
    q->tau = (wide)(((unsigned __int128)burst * q->sustain) >> 16);
    q->cls = (int)sim_random(4);
    q->group = (int)sim_random(SIM_GROUPS + 1);
    q->fresh = 1;
    cbtm_model_queue_commit(i, q->sustain, q->peak, burst, 1u | (uint32_t)(q->cls << 4) | (uint32_t)(q->group << 16),
                            SIM_DEPTH, 1);
  }

  for (cycle = 10; cycle < cycles; cycle++) {
    wide now = (wide)(T48 - 20000000) + (wide)cycle * 5000;
    int best = -1;

    /* Arrivals */
    if (cycle < cycles - 30000 && sim_random(16) == 0) {
      sim_queue_t *q = &queues[sim_random(SIM_QUEUES)];
      int length = sim_random(3) ? 64 + (int)sim_random(200) : 64 + (int)sim_random(9153);
      if (q->count < SIM_DEPTH) {
        int slot = (q->head + q->count) % SIM_DEPTH;
        q->arrival[slot] = now + 95000;
        q->length[slot] = length;
        q->handle[slot] = next_handle;
        q->count++;
        cbtm_model_enqueue((uint32_t)(q - queues), (uint32_t)length, next_handle++, cycle);
        if (q->count == 1) sim_form(q);
      }
    }

    /* Heap joins in queue order, then the pick */
    for (i = 0; i < SIM_QUEUES; i++) {
      sim_queue_t *q = &queues[i];
      if (q->formed && !q->joined && now >= q->eligible - lead) {
        q->joined = 1;
        q->join_order = join_count++;
      }
    }
    for (i = 0; i < SIM_QUEUES; i++) {
      sim_queue_t *q = &queues[i], *b;
      if (!q->formed || !q->joined) continue;
      if (best < 0) {
        best = i;
        continue;
      }
      b = &queues[best];
      if (q->cls != b->cls) {
        if (q->cls < b->cls) best = i;
        continue;
      }
      if (misorder ? (q->due > b->due || (q->due == b->due && q->join_order > b->join_order))
                   : (q->due < b->due || (q->due == b->due && q->join_order < b->join_order)))
        best = i;
    }
    if (best >= 0) {
      sim_queue_t *q = &queues[best];
      sim_group_t *g = q->group ? &groups[q->group - 1] : NULL;
      int wire = q->length[q->head] + 20;
      wide stamp = wmax(wmax(wire_free, now), q->eligible), threshold;
      if (g && !g->fresh) stamp = wmax(stamp, g->eligible);
      if (wire_free <= now + lookahead) {
        present(best, q->handle[q->head], q->length[q->head], q->cls, port(stamp), port(q->eligible), port(q->due), 1,
                g ? 1 : 0, q->group, cycle);
        cbtm_model_departure(best, port(stamp), cycle);

        threshold = q->fresh ? q->eligible : wmax(ceil_frac(q->bucket) + q->tau, q->eligible);
        if (stamp > threshold + 64 * 9236) late++;
        q->bucket = (q->fresh ? (stamp - q->tau) * 65536 : wmax((stamp - q->tau) * 65536, q->bucket)) +
                    (wide)wire * q->sustain;
        q->fresh = 0;
        q->stored_eligible = wmax(stamp + ceil_frac((wide)wire * q->peak), ceil_frac(q->bucket));
        q->slack = wmin(ceil_frac((wide)wire * q->sustain - (wide)wire * q->peak), q->tau);
        if (g) {
          g->bucket = (g->fresh ? (stamp - g->tau) * 65536 : wmax((stamp - g->tau) * 65536, g->bucket)) +
                      (wide)wire * g->sustain;
          g->fresh = 0;
          g->eligible = wmax(stamp + ceil_frac((wide)wire * g->peak), ceil_frac(g->bucket));
        }
        wire_free = stamp + 64 * wire;
        q->head = (q->head + 1) % SIM_DEPTH;
        q->count--;
        q->formed = 0;
        if (q->count > 0) sim_form(q);
      }
    }
    cbtm_model_cycle(cycle, 0, 0, 0);
  }
  cbtm_model_final(cycles);
  *late_seen = cbtm_model_late();
  *late_expected = late;
  return cbtm_model_errors() - before;
}

static void test_ideal_block(void) {
  uint64_t seed, late_seen, late_expected, errors, checks = 0;
  for (seed = 1; seed <= 4; seed++) {
    errors = run_ideal_block(seed, 0, &late_seen, &late_expected);
    checks += cbtm_model_order_checks();
    expect_u64("ideal block errors", errors, 0);
    expect_u64("ideal block late count", late_seen, late_expected);
  }
  expect_true("ideal block order checks", checks > 10000);
  cbtm_model_quiet(1);
  errors = run_ideal_block(5, 1, &late_seen, &late_expected);
  cbtm_model_quiet(0);
  printf("ideal block: %llu order checks, %llu late departures in the last run, %llu errors with misordered picks\n",
         (unsigned long long)checks, (unsigned long long)late_expected, (unsigned long long)errors);
  expect_true("misordered block caught", errors > 0);
}

int main(void) {
  test_peak_limited();
  test_wrap();
  test_pending_commit();
  test_late();
  test_rejects();
  test_limit_until_departure();
  test_negative();
  test_admission();
  test_idle_commit();
  test_arrival_offset();
  test_full_bucket();
  test_counters();
  test_late_counter();
  test_commit_waiting();
  test_bound();
  test_group_order();
  test_fifo_ties();
  test_lead_lowered();
  test_list_order();
  test_group_status();
  test_wait_bound();
  test_runs();
  test_ideal_block();
  if (failures) {
    printf("FAIL cbtm_model self-test: %d checks failed\n", failures);
    return 1;
  }
  printf("PASS cbtm_model self-test\n");
  return 0;
}

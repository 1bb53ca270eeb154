#include "cbtm_policer.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef __int128 wide_t;
typedef unsigned __int128 uwide_t;

#define TIME_RANGE (UINT64_C(1) << 48)
#define TIME_MASK (TIME_RANGE - 1)
#define ONE (UINT64_C(1) << 16)
#define RATE_200G (64 * ONE)
#define RATE_100G (128 * ONE)
#define RATE_10G (1280 * ONE)
#define RATE_1M (UINT64_C(12800000) * ONE)
#define BURST_MAX (UINT32_C(1) << 24)

#define QS CBTM_POLICER_QUEUE_SUSTAIN
#define QP CBTM_POLICER_QUEUE_PEAK
#define GS CBTM_POLICER_GROUP_SUSTAIN
#define GP CBTM_POLICER_GROUP_PEAK
#define UNKNOWN CBTM_POLICER_UNKNOWN_GEN

static int case_errors;

static void expect(int got, int want, const char *what, long step)
{
  if (got != want) {
    if (case_errors < 10)
      printf("  %s step %ld: got 0x%x, expected 0x%x\n", what, step, got, want);
    case_errors++;
  }
}

/* Queue q in group q with a wide-open group contract, so only the queue binds */
static void open_queue(int queue, int gen, uint64_t sustain, uint64_t peak, uint32_t burst)
{
  cbtm_policer_queue_contract(queue, gen, sustain, peak, burst, 0);
  cbtm_policer_group_contract(queue, 1, RATE_200G, RATE_200G, BURST_MAX, 0, 0);
}

static int depart(int queue, int gen, uint64_t time, int wire)
{
  return cbtm_policer_departure(queue, queue, gen, 1, (int64_t)time, wire);
}

/* DIRECTED CASES */

/* 10 Gb/s, B = 0, 1,520-byte wire: P_s = 1,520 * 1,280 = 1,945,600 ticks.
   Departures exactly P_s apart conform. The 101st one tick early violates,
   and since it is charged from TAT the next one at TAT + P_s conforms again. */
static void case_sustained_exact(void)
{
  const uint64_t step = 1945600;
  uint64_t t = 1000;

  cbtm_policer_reset(4, 4);
  open_queue(0, 1, RATE_10G, RATE_200G, 0);
  for (int k = 0; k <= 100; k++)
    expect(depart(0, 1, t + k * step, 1520), 0, "exact rate", k);
  t += 100 * step;
  expect(depart(0, 1, t + step - 1, 1520), QS, "one tick early", 101);
  expect(depart(0, 1, t + 2 * step, 1520), 0, "back on schedule", 102);
}

/* I_s = 100 + 2^-16, B = 0, wire 84: P_s = 8,400 + 84/65,536, so the next
   departure is allowed at a + 8,401 and not at a + 8,400. With B = 0 the
   bucket empties at each departure and the fraction does not accumulate. */
static void case_sustained_fraction(void)
{
  const uint64_t sustain = 100 * ONE + 1;
  uint64_t t = 77;

  cbtm_policer_reset(4, 4);
  open_queue(1, 1, sustain, RATE_200G, 0);
  expect(depart(1, 1, t, 84), 0, "first", 0);
  for (int k = 1; k <= 20; k++) {
    t += 8401;
    expect(depart(1, 1, t, 84), 0, "ceil spacing", k);
  }
  expect(depart(1, 1, t + 8400, 84), QS, "floor spacing", 21);
}

/* Line-rate burst against I_s = 128.0, I_p = 64.0, B = 3,000 (tau = 384,000).
   Wire 1,000 at line rate: a_n = t0 + 64,000 n and TAT_n = t0 + 128,000 n, so
   packet n conforms while 128,000 n - 384,000 <= 64,000 n, that is n <= 6.
   Seven packets leave 6,000 bytes ahead of the last, 3,000 = B in excess of
   the sustained schedule. The eighth violates. Making the first frame one
   byte longer puts packet 6 at t0 + 384,064 against an earliest time of
   t0 + 128,128 + 640,000 - 384,000 = t0 + 384,128, so it violates. The
   line-rate spacing is also exactly the peak spacing. */
static void case_burst(void)
{
  const uint64_t t0 = 50000000;
  uint64_t t;

  cbtm_policer_reset(4, 4);
  open_queue(0, 1, RATE_100G, RATE_200G, 3000);
  open_queue(1, 1, RATE_100G, RATE_200G, 3000);

  expect(depart(0, 1, t0 - 10000000, 1000), 0, "before idle", -1);
  for (int n = 0; n <= 6; n++)
    expect(depart(0, 1, t0 + 64000 * (uint64_t)n, 1000), 0, "burst of B", n);
  expect(depart(0, 1, t0 + 64000 * 7, 1000), QS, "burst past B", 7);

  expect(depart(1, 1, t0 - 10000000, 1000), 0, "before idle", -1);
  expect(depart(1, 1, t0, 1001), 0, "long first frame", 0);
  t = t0 + 64064;
  for (int n = 1; n <= 5; n++, t += 64000)
    expect(depart(1, 1, t, 1000), 0, "burst of B + 1", n);
  expect(t == t0 + 384064, 1, "burst timing", 6);
  expect(depart(1, 1, t, 1000), QS, "one byte over", 6);
}

/* I_p = 100.25 with a 16 MiB bucket at 1 Mb/s so only the peak binds. Wire
   85: P_p = 8,521.25, so a + 8,522 conforms and a + 8,521 violates. After the
   early one the peak bucket restarts from it, as the interarrival rule of
   the GCRA traffic model has it. */
static void case_peak(void)
{
  const uint64_t peak = 100 * ONE + ONE / 4;
  uint64_t t = 123456;

  cbtm_policer_reset(4, 4);
  open_queue(2, 1, RATE_1M, peak, BURST_MAX);
  expect(depart(2, 1, t, 85), 0, "first", 0);
  for (int k = 1; k <= 10; k++) {
    t += 8522;
    expect(depart(2, 1, t, 85), 0, "peak spacing", k);
  }
  t += 8521;
  expect(depart(2, 1, t, 85), QP, "peak one tick early", 11);
  t += 8522;
  expect(depart(2, 1, t, 85), 0, "peak after early", 12);
  t += 200;
  expect(depart(2, 1, t, 85), QP, "peak far early", 13);
}

/* I_p = 100 + 64,765/65,536, the inverse of 85 modulo 2^16, so P_p for wire
   85 is 8,584 plus one 2^-16 tick. a + 8,584 misses it by that one unit. */
static void case_peak_fraction(void)
{
  const uint64_t peak = 100 * ONE + 64765;

  cbtm_policer_reset(4, 4);
  open_queue(0, 1, RATE_1M, peak, BURST_MAX);
  open_queue(1, 1, RATE_1M, peak, BURST_MAX);
  expect(depart(0, 1, 5000, 85), 0, "first", 0);
  expect(depart(0, 1, 5000 + 8585, 85), 0, "ceil spacing", 1);
  expect(depart(1, 1, 5000, 85), 0, "first", 0);
  expect(depart(1, 1, 5000 + 8584, 85), QP, "one unit short", 1);
}

/* A departure before the previous one of its queue is early against both
   buckets */
static void case_out_of_order(void)
{
  const uint64_t t0 = 3000;

  cbtm_policer_reset(4, 4);
  open_queue(0, 1, RATE_10G, RATE_10G, 0);
  expect(depart(0, 1, t0, 100), 0, "first", 0);
  expect(depart(0, 1, t0 + 128000, 100), 0, "second", 1);
  expect(depart(0, 1, t0 + 64000, 100), QS | QP, "back in time", 2);
  expect(depart(0, 1, t0 - 1000, 100), QS | QP, "back before the first", 3);
}

/* 1 Mb/s, B = 0, jumbo wire 9,236: P_s = 118,220,800,000 ticks. The first
   departure is 50,000,000,000 ticks before 2^48, so the next is allowed at
   2^48 + 68,220,800,000. One tick earlier violates. A sparse departure 40
   packet times later conforms. */
static void case_jumbo_wrap(void)
{
  const uint64_t step = UINT64_C(118220800000);
  const uint64_t t0 = TIME_RANGE - UINT64_C(50000000000);

  cbtm_policer_reset(4, 4);
  open_queue(0, 1, RATE_1M, RATE_200G, 0);
  open_queue(1, 1, RATE_1M, RATE_200G, 0);

  expect(depart(0, 1, t0, 9236), 0, "before wrap", 0);
  expect(depart(0, 1, t0 + step, 9236), 0, "after wrap", 1);
  expect(depart(0, 1, t0 + 2 * step, 9236), 0, "after wrap", 2);
  expect(depart(0, 1, t0 + 3 * step - 1, 9236), QS, "after wrap early", 3);

  expect(depart(1, 1, t0, 9236), 0, "before wrap", 0);
  expect(depart(1, 1, t0 + step - 1, 9236), QS, "straddle early", 1);
  expect(depart(1, 1, t0 + 40 * step, 9236), 0, "sparse", 2);
}

/* The commit that shrinks tau right after a spent burst. Queues 0 to 3 each
   send 1,800 jumbo frames (wire 9,236, line spacing 591,104) at line rate
   against 1 Mb/s with a
   16 MiB burst (tau = 214,748,364,800,000), all conforming (n <= 1,816).
   TAT is then t0 + 1,800 * 118,220,800,000 = t0 + 212,797,440,000,000. The
   commit to B = 9,216 keeps TAT, and TAT - tau' lies about 2^47.6 ticks
   ahead, which reads as behind through the 2^43 window. The debt clamp with
   L' = 591,104 * 12,800,000 = 7,566,131,200,000 gives TAT' = tc + L' + tau',
   so the earliest departure is tc + L'. A departure one line spacing after
   the last one, as a design that read the point as behind would send,
   violates. */
static void case_commit_shrink(void)
{
  const uint64_t t0 = 1000000;
  const uint64_t line = 591104;
  const uint64_t last = t0 + 1799 * line;
  const uint64_t debt = UINT64_C(7566131200000);
  const uint64_t tc = last + 5000;

  cbtm_policer_reset(8, 8);
  for (int q = 0; q < 4; q++) {
    open_queue(q, 1, RATE_1M, RATE_200G, BURST_MAX);
    for (int n = 0; n < 1800; n++)
      expect(depart(q, 1, t0 + line * (uint64_t)n, 9236), 0, "spend burst", n);
  }
  for (int q = 0; q < 3; q++)
    cbtm_policer_queue_contract(q, 2, RATE_1M, RATE_200G, 9216, tc);

  expect(depart(0, 2, tc + debt, 9236), 0, "at clamp", 0);
  expect(depart(1, 2, tc + debt - 1, 9236), QS, "before clamp", 0);
  expect(depart(2, 2, tc + 600000, 9236), QS, "fresh burst after shrink", 0);

  /* Same queue state, commit accepted 100,000 ticks before the wire time of
     the last departure. The clamp is taken from the commit time. */
  cbtm_policer_queue_contract(3, 2, RATE_1M, RATE_200G, 9216, last - 100000);
  expect(depart(3, 2, last - 100000 + debt, 9236), 0, "clamp from commit time", 0);
}

/* Rate rise at constant B = 16 MiB after the same spent burst: 1 Mb/s to
   10 Mb/s (I_s' = 1,280,000.0), tau' = 21,474,836,480,000 and
   L' = 756,613,120,000. TAT - tau' = t0 + 191,322,603,520,000 is far past
   tc + L', so the clamp binds and the earliest departure is tc + L'. */
static void case_commit_rate_rise(void)
{
  const uint64_t t0 = 1000000;
  const uint64_t line = 591104;
  const uint64_t tc = t0 + 1799 * line + 5000;
  const uint64_t debt = UINT64_C(756613120000);
  const uint64_t sustain = UINT64_C(1280000) * ONE;

  cbtm_policer_reset(4, 4);
  for (int q = 0; q < 2; q++) {
    open_queue(q, 1, RATE_1M, RATE_200G, BURST_MAX);
    for (int n = 0; n < 1800; n++)
      expect(depart(q, 1, t0 + line * (uint64_t)n, 9236), 0, "spend burst", n);
    cbtm_policer_queue_contract(q, 2, sustain, RATE_200G, BURST_MAX, tc);
  }
  expect(depart(0, 2, tc + debt, 9236), 0, "at clamp", 0);
  expect(depart(1, 2, tc + debt - 1, 9236), QS, "before clamp", 0);
}

/* A commit that raises B from 3,000 to 6,000 at 100 Gb/s keeps TAT, and the
   clamp (L' = 75,662,336) does not bind. After the seven-packet burst of
   case_burst, TAT = t0 + 896,000. The line-rate burst continues while
   128,000 n - 768,000 <= 64,000 n, that is through n = 12. */
static void case_commit_keeps_tat(void)
{
  const uint64_t t0 = 50000000;

  cbtm_policer_reset(4, 4);
  open_queue(0, 1, RATE_100G, RATE_200G, 3000);
  for (int n = 0; n <= 6; n++)
    expect(depart(0, 1, t0 + 64000 * (uint64_t)n, 1000), 0, "burst", n);
  cbtm_policer_queue_contract(0, 2, RATE_100G, RATE_200G, 6000, t0 + 6 * 64000);
  for (int n = 7; n <= 12; n++)
    expect(depart(0, 2, t0 + 64000 * (uint64_t)n, 1000), 0, "larger burst", n);
  expect(depart(0, 2, t0 + 64000 * 13, 1000), QS, "larger burst spent", 13);
}

/* Two commits while idle. Generation 2 (200 Gb/s, B = 0, L = 37,830,656)
   clamps TAT to t1 + 37,830,656. Generation 3 (1 Mb/s, B = 9,216) keeps it,
   and TAT - tau3 is then far behind, so the bucket is full. Applying only
   the last clamp would give t2 + 7,566,131,200,000 instead. */
static void case_commit_chain(void)
{
  const uint64_t t0 = 1000000;
  const uint64_t line = 591104;
  const uint64_t t1 = t0 + 1799 * line + 5000;
  const uint64_t t2 = t1 + 5000;

  cbtm_policer_reset(4, 4);
  for (int q = 0; q < 2; q++) {
    open_queue(q, 1, RATE_1M, RATE_200G, BURST_MAX);
    for (int n = 0; n < 1800; n++)
      expect(depart(q, 1, t0 + line * (uint64_t)n, 9236), 0, "spend burst", n);
  }
  cbtm_policer_queue_contract(0, 2, RATE_200G, RATE_200G, 0, t1);
  cbtm_policer_queue_contract(0, 3, RATE_1M, RATE_200G, 9216, t2);
  expect(depart(0, 3, t2 + 600000, 9236), 0, "two clamps", 0);

  /* Only generation 3 registered: generation 2 is missing from the chain */
  cbtm_policer_queue_contract(1, 3, RATE_1M, RATE_200G, 9216, t2);
  expect(depart(1, 3, t2 + 600000, 9236), UNKNOWN, "gap in chain", 0);
}

/* Group at I_s = 128.0 with B = 3,000 over queues 1 and 2, each at 128.0
   with B = 0. The queues alternate at line rate with wire 1,000, so each
   queue sees 128,000 ticks between its packets, exactly its rate, while the
   group sees the burst of case_burst: departures 0 to 6 conform, 7 on are
   over the group rate. Generation 2 disables the group, which then imposes
   nothing. */
static void case_group(void)
{
  const uint64_t t0 = 9000000;
  int n;

  cbtm_policer_reset(4, 4);
  for (int q = 1; q <= 2; q++)
    cbtm_policer_queue_contract(q, 1, RATE_100G, RATE_200G, 0, 0);
  cbtm_policer_group_contract(3, 1, RATE_100G, RATE_200G, 3000, 1, 0);

  for (n = 0; n <= 6; n++)
    expect(cbtm_policer_departure(1 + n % 2, 3, 1, 1, t0 + 64000 * (uint64_t)n, 1000), 0,
           "group within burst", n);
  for (; n <= 9; n++)
    expect(cbtm_policer_departure(1 + n % 2, 3, 1, 1, t0 + 64000 * (uint64_t)n, 1000), GS,
           "group over rate", n);

  cbtm_policer_group_contract(3, 2, RATE_100G, RATE_200G, 3000, 0, t0 + 64000 * 9);
  for (; n <= 30; n++)
    expect(cbtm_policer_departure(1 + n % 2, 3, 1, 2, t0 + 64000 * (uint64_t)n, 1000), 0,
           "group disabled", n);
}

/* Group peak at 100 Gb/s (I_p = 128.0) with each queue alone at line rate */
static void case_group_peak(void)
{
  const uint64_t t0 = 400;

  cbtm_policer_reset(4, 4);
  cbtm_policer_queue_contract(0, 1, RATE_200G, RATE_200G, 0, 0);
  cbtm_policer_queue_contract(1, 1, RATE_200G, RATE_200G, 0, 0);
  cbtm_policer_group_contract(0, 1, RATE_100G, RATE_100G, BURST_MAX, 1, 0);
  expect(cbtm_policer_departure(0, 0, 1, 1, t0, 100), 0, "group first", 0);
  expect(cbtm_policer_departure(1, 0, 1, 1, t0 + 12799, 100), GP, "group peak early", 1);
  expect(cbtm_policer_departure(0, 0, 1, 1, t0 + 12799 + 12800, 100), 0, "group peak spacing", 2);
}

static void case_unknown_generation(void)
{
  cbtm_policer_reset(4, 4);
  open_queue(3, 1, RATE_10G, RATE_200G, 0);
  expect(depart(3, 2, 1000, 100), UNKNOWN, "queue generation never registered", 0);
  expect(depart(3, 1, 2000, 100), 0, "registered generation", 1);
  expect(depart(3, 0, 3000000, 100), UNKNOWN, "older generation", 2);
  expect(cbtm_policer_departure(3, 3, 1, 7, 4000000, 100), UNKNOWN, "group generation", 3);
  expect(cbtm_policer_departure(4, 3, 1, 1, 5000000, 100), UNKNOWN, "queue out of range", 4);
  expect((int)cbtm_policer_checked(), 5, "checked count", 5);
  expect((int)cbtm_policer_violations(), 4, "violation count", 5);
}

/* 258 commits at 10 Gb/s, B = 0, each followed by one departure 1,000,000
   ticks apart (P_s = 128,000 for wire 100). Generation 3 comes round again
   and is no longer registered, since its registration from the first round
   was used. */
static void case_generation_wrap(void)
{
  uint64_t t = 10000;
  int gen = 0;

  cbtm_policer_reset(4, 4);
  open_queue(0, 1, RATE_10G, RATE_200G, 0);
  for (int k = 1; k <= 258; k++) {
    gen = k & 255;
    cbtm_policer_queue_contract(0, gen, RATE_10G, RATE_200G, 0, t);
    t += 1000000;
    expect(depart(0, gen, t, 100), 0, "commit and depart", k);
  }
  expect(gen, 2, "generation count", 258);
  expect(depart(0, 3, t + 1000000, 100), UNKNOWN, "stale generation", 259);
  expect(depart(0, 2, t + 1000000, 100), 0, "current generation", 260);
}

/* Full bucket at reset: 1 Mb/s, B = 2^24, I_p = 64.0, jumbo wire 9,236, so
   P_s = 118,220,800,000, P_p = 591,104 (the line spacing) and tau = 2^24 *
   12,800,000. At line rate packet n has TAT_n = t0 + n P_s and conforms
   while n P_s - tau <= n P_p, for n up to tau / (P_s - P_p) = 1,816, which
   is 1,817 packets and more than 2^24 wire bytes. Packet 1,817 at line rate
   violates, and conforms at t0 + 1,817 P_s - tau. After an idle longer than
   the 48-bit range, crossing 2^50, the bucket is full again. A commit
   before the first departure leaves it full. */
static void full_burst(int queue, int gen, uint64_t t0, const char *what)
{
  const uint64_t line = 591104;
  const wide_t prod_s = (wide_t)9236 * 12800000;
  const wide_t tau = (wide_t)BURST_MAX * 12800000;
  const long count = (long)(tau / (prod_s - (wide_t)line)) + 1;

  expect(count == 1817, 1, "burst length", 0);
  expect(count * 9236 >= (long)BURST_MAX && (count - 1) * 9236 < (long)BURST_MAX, 1, "burst of 16 MiB", 0);
  for (long n = 0; n < count; n++)
    expect(depart(queue, gen, t0 + line * (uint64_t)n, 9236), 0, what, n);
  expect(depart(queue, gen, (uint64_t)((wide_t)t0 + count * prod_s - tau) - 1, 9236), QS, what, count);
}

static void case_full_bucket(void)
{
  const uint64_t line = 591104;
  const wide_t prod_s = (wide_t)9236 * 12800000;
  const wide_t tau = (wide_t)BURST_MAX * 12800000;
  const uint64_t idle = (UINT64_C(1) << 50) - UINT64_C(300000000);

  cbtm_policer_reset(4, 4);
  open_queue(0, 1, RATE_1M, RATE_200G, BURST_MAX);
  open_queue(1, 1, RATE_1M, RATE_200G, BURST_MAX);
  full_burst(0, 1, 0, "after reset");

  /* The violating departure above was charged, so the next one waits
     from its TAT */
  expect(depart(1, 1, 0, 9236), 0, "exact wait", 0);
  for (uint64_t n = 1; n < 1817; n++)
    expect(depart(1, 1, line * n, 9236), 0, "exact wait", (long)n);
  expect(depart(1, 1, (uint64_t)(1817 * prod_s - tau), 9236), 0, "exact wait", 1817);

  full_burst(0, 1, idle, "after idle across 2^50");

  cbtm_policer_queue_contract(2, 1, RATE_1M, RATE_200G, 0, 0);
  cbtm_policer_group_contract(2, 1, RATE_200G, RATE_200G, BURST_MAX, 0, 0);
  cbtm_policer_queue_contract(2, 2, RATE_1M, RATE_200G, BURST_MAX, 1000);
  full_burst(2, 2, 5000, "after a commit");
}

/* Commit against a waiting entry: queue 0 at 640.0 (B = 0, wire 1,520,
   P = 972,800). Generation 2 (64.0) is registered at t0 + 10, while the
   packet formed under generation 1 still waits, and that packet departs
   under generation 1, so it is judged at 640.0: t0 + 972,799 is early.
   Queue 1 departs its second packet at t0 + 972,800 under generation 1,
   conforming and charged at 640.0, so its third, under generation 2, is
   allowed from t0 + 2 * 972,800 and its fourth one P of 64.0 (97,280) after
   that. One tick earlier violates. */
static void case_commit_waiting(void)
{
  const uint64_t t0 = 7000000;
  const uint64_t slow = 972800;
  const uint64_t fast = 97280;

  cbtm_policer_reset(4, 4);
  open_queue(0, 1, RATE_10G / 2, RATE_10G / 2, 0);
  open_queue(1, 1, RATE_10G / 2, RATE_10G / 2, 0);
  expect(depart(0, 1, t0, 1520), 0, "first", 0);
  expect(depart(1, 1, t0, 1520), 0, "first", 0);
  cbtm_policer_queue_contract(0, 2, RATE_200G, RATE_200G, 0, t0 + 10);
  cbtm_policer_queue_contract(1, 2, RATE_200G, RATE_200G, 0, t0 + 10);
  expect(depart(0, 1, t0 + slow - 1, 1520), QS | QP, "old generation early", 1);
  expect(depart(1, 1, t0 + slow, 1520), 0, "old generation", 1);
  expect(depart(1, 2, t0 + slow + slow - 1, 1520), QS | QP, "old charge early", 2);

  cbtm_policer_reset(4, 4);
  open_queue(1, 1, RATE_10G / 2, RATE_10G / 2, 0);
  expect(depart(1, 1, t0, 1520), 0, "first", 0);
  cbtm_policer_queue_contract(1, 2, RATE_200G, RATE_200G, 0, t0 + 10);
  expect(depart(1, 1, t0 + slow, 1520), 0, "old generation", 1);
  expect(depart(1, 2, t0 + slow + slow, 1520), 0, "new generation", 2);
  expect(depart(1, 2, t0 + slow + slow + fast, 1520), 0, "new generation", 3);
  expect(depart(1, 2, t0 + slow + slow + fast + fast - 1, 1520), QS | QP, "new generation early", 4);
}

/* RANDOM CROSS-CHECK */

/* The reference keeps every departure on an unwrapped time line and
   recomputes TAT from scratch at each step as the max-plus sum
   max(T0 + W(s..n-1) I_s, max_j a_j + W(j..n-1) I_s) over the segment since
   the last contract switch, with byte sums multiplied bit by bit. */

static uint64_t rng_state;
static long random_clamps;
static long random_wraps;

static uint64_t next_random(void)
{
  uint64_t z = (rng_state += UINT64_C(0x9e3779b97f4a7c15));

  z = (z ^ (z >> 30)) * UINT64_C(0xbf58476d1ce4e5b9);
  z = (z ^ (z >> 27)) * UINT64_C(0x94d049bb133111eb);
  return z ^ (z >> 31);
}

static uint64_t random_below(uint64_t bound)
{
  return bound ? next_random() % bound : 0;
}

static uwide_t multiply_bitwise(uint64_t x, uint64_t y)
{
  uwide_t sum = 0;
  uwide_t shifted = x;

  for (int bit = 0; bit < 64; bit++, shifted <<= 1)
    if ((y >> bit) & 1)
      sum += shifted;
  return sum;
}

static wide_t ceil_ticks(wide_t fraction)
{
  wide_t q = fraction / 65536;

  if (q * 65536 < fraction)
    q++;
  return q;
}

struct ref_contract {
  uint64_t sustain, peak;
  uint32_t burst;
  int enable;
};

#define REF_MAX 4096

struct ref_account {
  int has_gen, gen;
  struct ref_contract contract;
  struct ref_contract registered[256];
  uint64_t registered_at[256];
  int pending[256];
  int live;
  uint64_t times[REF_MAX];
  uint64_t wires[REF_MAX];
  int count;
  int segment;         /* index of the first departure under this contract */
  wide_t segment_tat;  /* TAT before that departure, 2^-16 ticks */
  uint64_t peak_time;  /* last charged departure and its peak product */
  uwide_t peak_product;
};

static wide_t ref_tau(const struct ref_contract *c)
{
  return (wide_t)(multiply_bitwise(c->burst, c->sustain) >> 16);
}

static wide_t ref_debt(const struct ref_contract *c)
{
  return ceil_ticks((wide_t)multiply_bitwise(591104, c->sustain));
}

static wide_t ref_tat(const struct ref_account *r)
{
  wide_t best = r->segment_tat;
  uint64_t bytes = 0;

  for (int j = r->count - 1; j >= r->segment; j--) {
    wide_t candidate;

    bytes += r->wires[j];
    candidate = ((wide_t)r->times[j] << 16) + (wide_t)multiply_bitwise(bytes, r->contract.sustain);
    if (candidate > best)
      best = candidate;
  }
  if (r->count > r->segment) {
    wide_t from_start = r->segment_tat + (wide_t)multiply_bitwise(bytes, r->contract.sustain);

    if (from_start > best)
      best = from_start;
  }
  return best;
}

static void ref_switch(struct ref_account *r, int gen)
{
  if (!r->has_gen) {
    r->has_gen = 1;
    r->gen = gen;
    r->contract = r->registered[gen];
    memset(r->pending, 0, sizeof r->pending);
    return;
  }
  if (r->live) {
    wide_t tat = ref_tat(r);
    uint64_t commit = 0;

    for (int g = (r->gen + 1) & 255;; g = (g + 1) & 255) {
      const struct ref_contract *c = &r->registered[g];
      wide_t bound;

      if (r->registered_at[g] > commit)
        commit = r->registered_at[g];
      bound = ((wide_t)commit + ref_debt(c) + ref_tau(c)) << 16;
      if (bound < tat) {
        tat = bound;
        random_clamps++;
      }
      if (g == gen)
        break;
    }
    r->segment = r->count;
    r->segment_tat = tat;
  }
  for (int g = (r->gen + 1) & 255;; g = (g + 1) & 255) {
    r->pending[g] = 0;
    if (g == gen)
      break;
  }
  r->gen = gen;
  r->contract = r->registered[gen];
}

/* Earliest conforming times under the contract of generation gen */
static void ref_earliest(struct ref_account *r, int gen, wide_t *sustain_at, wide_t *peak_at)
{
  if (!r->has_gen || r->gen != gen)
    ref_switch(r, gen);
  if (!r->contract.enable || !r->live) {
    *sustain_at = -1;
    *peak_at = -1;
    return;
  }
  *sustain_at = ceil_ticks(ref_tat(r) - (ref_tau(&r->contract) << 16));
  *peak_at = (wide_t)r->peak_time + ceil_ticks((wide_t)r->peak_product);
}

static void ref_charge(struct ref_account *r, uint64_t time, int wire)
{
  if (!r->contract.enable)
    return;
  if (!r->live) {
    r->live = 1;
    r->segment = r->count;
    r->segment_tat = (wide_t)time << 16;
  }
  r->times[r->count] = time;
  r->wires[r->count] = (uint64_t)wire;
  r->count++;
  r->peak_time = time;
  r->peak_product = multiply_bitwise((uint64_t)wire, r->contract.peak);
}

static struct ref_contract random_contract(int enable)
{
  struct ref_contract c;
  uint64_t low = 64 * ONE;
  uint64_t high = UINT64_C(12800000) * ONE;
  int bits = 22 + (int)random_below(18);

  c.sustain = low + (random_below(UINT64_C(1) << bits) | random_below(ONE));
  if (c.sustain > high)
    c.sustain = high;
  switch (random_below(4)) {
  case 0:
    c.peak = c.sustain;
    break;
  case 1:
    c.peak = low;
    break;
  default:
    c.peak = low + random_below(c.sustain - low + 1);
  }
  switch (random_below(5)) {
  case 0:
    c.burst = 0;
    break;
  case 1:
    c.burst = BURST_MAX;
    break;
  default:
    c.burst = (uint32_t)random_below((uint64_t)1 << random_below(25));
  }
  c.enable = enable;
  return c;
}

#define RANDOM_QUEUES 3
#define RANDOM_STEPS 1200

static long random_early[4];
static long random_exact[4];

static struct ref_account ref_queues[RANDOM_QUEUES];
static struct ref_account ref_group;

static int pending_top(const struct ref_account *r)
{
  int gen = r->gen;

  while (r->pending[(gen + 1) & 255])
    gen = (gen + 1) & 255;
  return gen;
}

/* Commits still pending for this account take the next numbers */
static void commit_random(struct ref_account *r, int queue, uint64_t now)
{
  int gen = (pending_top(r) + 1) & 255;
  uint64_t after = now - random_below(200000);

  if (queue >= 0) {
    r->registered[gen] = random_contract(1);
    cbtm_policer_queue_contract(queue, gen, r->registered[gen].sustain, r->registered[gen].peak,
                                r->registered[gen].burst, (int64_t)after);
  } else {
    r->registered[gen] = random_contract(random_below(4) != 0);
    cbtm_policer_group_contract(0, gen, r->registered[gen].sustain, r->registered[gen].peak,
                                r->registered[gen].burst, r->registered[gen].enable,
                                (int64_t)after);
  }
  r->registered_at[gen] = after;
  r->pending[gen] = 1;
}

static void case_random(uint64_t seed)
{
  uint64_t now;
  long steps_violating = 0;
  long steps_exact = 0;

  rng_state = seed;
  memset(ref_queues, 0, sizeof ref_queues);
  memset(&ref_group, 0, sizeof ref_group);
  cbtm_policer_reset(RANDOM_QUEUES, 1);

  now = TIME_RANGE - 1 - random_below(UINT64_C(1) << 41);
  for (int q = 0; q < RANDOM_QUEUES; q++)
    commit_random(&ref_queues[q], q, now);
  commit_random(&ref_group, -1, now);

  for (long step = 0; step < RANDOM_STEPS; step++) {
    int queue = (int)random_below(RANDOM_QUEUES);
    struct ref_account *rq = &ref_queues[queue];
    int wire = 84 + (int)random_below(9491 - 84 + 1);
    int queue_gen, group_gen;
    wide_t limit[4];
    wide_t earliest;
    wide_t departure;
    int want = 0, got;

    if (random_below(40) == 0)
      commit_random(rq, queue, now);
    if (random_below(40) == 0)
      commit_random(&ref_group, -1, now);

    /* The departure takes the newest generation registered so far */
    queue_gen = pending_top(rq);
    group_gen = pending_top(&ref_group);
    ref_earliest(rq, queue_gen, &limit[0], &limit[1]);
    ref_earliest(&ref_group, group_gen, &limit[2], &limit[3]);

    earliest = (wide_t)now;
    for (int i = 0; i < 4; i++)
      if (limit[i] > earliest)
        earliest = limit[i];

    switch (random_below(6)) {
    case 0:
    case 1:
      departure = earliest;
      break;
    case 2:
      departure = earliest + (wide_t)random_below(100000);
      break;
    case 3:
      departure = earliest + (wide_t)random_below(UINT64_C(1) << (20 + random_below(20)));
      break;
    default: {
      /* Early against one of the limits, by one tick or more */
      int which = (int)random_below(4);
      wide_t early = (random_below(2) ? 1 : 1 + (wide_t)random_below(1000000));

      departure = earliest;
      if (limit[which] - early >= (wide_t)now)
        departure = limit[which] - early;
    }
    }

    for (int i = 0; i < 4; i++) {
      if (limit[i] >= 0 && departure < limit[i]) {
        want |= 1 << i;
        if (departure == limit[i] - 1)
          random_early[i]++;
      }
      if (departure == limit[i] && limit[i] > (wide_t)now)
        random_exact[i]++;
    }
    if (want)
      steps_violating++;
    if (departure == earliest && earliest > (wide_t)now)
      steps_exact++;

    got = cbtm_policer_departure(queue, 0, queue_gen, group_gen, (int64_t)departure, wire);
    expect(got, want, "random", step);

    ref_charge(rq, (uint64_t)departure, wire);
    if (ref_group.contract.enable)
      ref_charge(&ref_group, (uint64_t)departure, wire);
    if (((uint64_t)departure >> 48) != (now >> 48))
      random_wraps++;
    now = (uint64_t)departure + 64 * (uint64_t)wire;
    if (rq->count >= REF_MAX || ref_group.count >= REF_MAX)
      break;
  }

  if (steps_violating < RANDOM_STEPS / 20 || steps_exact < RANDOM_STEPS / 20) {
    printf("  seed %llu: only %ld violating and %ld exact departures\n", (unsigned long long)seed,
           steps_violating, steps_exact);
    case_errors++;
  }
}

/* Every limit must have been met exactly and missed by one tick */
static void case_random_coverage(void)
{
  static const char *const names[4] = {"queue sustained", "queue peak", "group sustained",
                                       "group peak"};

  for (int i = 0; i < 4; i++) {
    printf("  %s: %ld departures at the limit, %ld one tick early\n", names[i], random_exact[i],
           random_early[i]);
    if (random_exact[i] < 20 || random_early[i] < 20)
      case_errors++;
  }
  printf("  %ld debt clamps applied, %ld departures across the wrap\n", random_clamps, random_wraps);
  if (random_clamps < 20 || random_wraps < 20)
    case_errors++;
}

/* RUNNER */

static int passed;
static int failed;

static void run_case(const char *name, void (*body)(void))
{
  case_errors = 0;
  body();
  if (case_errors == 0) {
    passed++;
    printf("PASS %s\n", name);
  } else {
    failed++;
    printf("FAIL %s (%d mismatches)\n", name, case_errors);
  }
}

static void run_random(uint64_t seed)
{
  char name[64];

  case_errors = 0;
  case_random(seed);
  snprintf(name, sizeof name, "random_seed_%llu", (unsigned long long)seed);
  if (case_errors == 0) {
    passed++;
    printf("PASS %s\n", name);
  } else {
    failed++;
    printf("FAIL %s (%d mismatches)\n", name, case_errors);
  }
}

int main(void)
{
  run_case("sustained_exact", case_sustained_exact);
  run_case("sustained_fraction", case_sustained_fraction);
  run_case("burst", case_burst);
  run_case("peak", case_peak);
  run_case("peak_fraction", case_peak_fraction);
  run_case("out_of_order", case_out_of_order);
  run_case("jumbo_wrap", case_jumbo_wrap);
  run_case("commit_shrink", case_commit_shrink);
  run_case("commit_rate_rise", case_commit_rate_rise);
  run_case("commit_keeps_tat", case_commit_keeps_tat);
  run_case("commit_chain", case_commit_chain);
  run_case("group", case_group);
  run_case("group_peak", case_group_peak);
  run_case("unknown_generation", case_unknown_generation);
  run_case("generation_wrap", case_generation_wrap);
  run_case("full_bucket", case_full_bucket);
  run_case("commit_waiting", case_commit_waiting);
  for (uint64_t seed = 1; seed <= 40; seed++)
    run_random(seed);
  run_case("random_coverage", case_random_coverage);

  printf("policer: %d passed, %d failed\n", passed, failed);
  return failed != 0;
}

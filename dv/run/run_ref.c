/* Reference of the run chain step and of the run slot ranking. */
#include <stdint.h>

typedef __int128 wide_t;

#define TIME_MASK ((((uint64_t)1) << 48) - 1)
#define PROD_MASK ((((uint64_t)1) << 54) - 1)
#define WINDOW_BITS 43
#define HORIZON (((wide_t)1) << 45)
#define STEP_LIMIT 80000
#define SLOTS 16
#define OFFSET_BITS 52

/* Offset of time x from reference r in the asymmetric window */
static wide_t offset(uint64_t x, uint64_t r) {
  uint64_t d = (x - r) & TIME_MASK;
  if (d < (((uint64_t)1) << WINDOW_BITS)) return (wide_t)d;
  return (wide_t)d - (((wide_t)1) << 48);
}

/* Same for a bucket point with 16 fraction bits, in 1/65536 ticks */
static wide_t offset_point(uint64_t s, uint64_t r) {
  uint64_t d = s - (r << 16);
  if (d < (((uint64_t)1) << (WINDOW_BITS + 16))) return (wide_t)d;
  return (wide_t)d - (((wide_t)1) << 64);
}

static uint64_t ceil_point(uint64_t s) { return ((s >> 16) + ((s & 0xFFFF) != 0)) & TIME_MASK; }

static uint64_t ceil_product(uint64_t p) { return ((p & PROD_MASK) + 0xFFFF) >> 16; }

static wide_t wide_min(wide_t x, wide_t y) { return x < y ? x : y; }
static wide_t wide_max(wide_t x, wide_t y) { return x > y ? x : y; }

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned long long dpi_u64;

/* One packet of a run: packet j, with bucket point s (or a full bucket) and
   eligible time e, departs at the bound a = max(e, group bound), or
   max(e, now, group bound) with the floor. The results are the next
   packet's bucket point, eligible time and due date, and whether the bound
   is not e alone. now is the reference of the compares. */
void run_chain_ref(dpi_u64 now, dpi_u64 s_point, int full, dpi_u64 eligible, dpi_u64 tau,
                   dpi_u64 sustain, dpi_u64 peak, int group_valid, dpi_u64 group_eligible, int floor,
                   dpi_u64 *res_s_point, dpi_u64 *res_eligible, dpi_u64 *res_due,
                   dpi_u64 *res_bound, int *res_close, int *res_bounded) {
  uint64_t e = eligible & TIME_MASK;
  uint64_t a = e;
  int other_valid = floor || group_valid;
  wide_t other = floor ? 0 : -(((wide_t)1) << 60);
  uint64_t ps = sustain & PROD_MASK;
  uint64_t pp = peak & PROD_MASK;
  uint64_t base;
  uint64_t s;
  uint64_t peak_end;
  uint64_t point_ceil;
  uint64_t next_e;
  uint64_t gap;
  wide_t slack_min;
  wide_t slack;
  wide_t margin;
  wide_t ws;

  if (group_valid && offset(group_eligible & TIME_MASK, now) > other) other = offset(group_eligible & TIME_MASK, now);
  *res_bounded = other_valid && !(offset(e, now) > other);
  if (floor && offset(e, now) <= 0) a = now & TIME_MASK;
  if (group_valid && offset(group_eligible & TIME_MASK, now) > offset(a, now))
    a = group_eligible & TIME_MASK;

  /* max(a - tau, S), evaluated without wrapping */
  ws = offset_point(s_point, a);
  if (!full && (ws >= 0 || -ws <= ((wide_t)tau << 16)))
    base = s_point;
  else
    base = ((a - tau) & TIME_MASK) << 16;
  s = base + ps;

  peak_end = (a + ceil_product(pp)) & TIME_MASK;
  point_ceil = ceil_point(s);
  next_e = offset(point_ceil, a) > offset(peak_end, a) ? point_ceil : peak_end;

  gap = ceil_product((ps - pp) & PROD_MASK);
  slack_min = wide_min((wide_t)gap, (wide_t)tau);
  slack = offset(point_ceil, a) + (wide_t)tau - offset(next_e, a);
  margin = wide_min(wide_max(slack, slack_min), HORIZON);

  *res_s_point = s;
  *res_eligible = next_e;
  *res_due = (uint64_t)((wide_t)next_e + margin) & TIME_MASK;
  *res_bound = a;
  *res_close = offset(next_e, a) < STEP_LIMIT;
}

/* Ranking: offers are set one slot at a time, then the best is asked for */
static int rank_offer[SLOTS];
static int rank_class[SLOTS];
static int64_t rank_due[SLOTS];

void run_rank_set(int slot, int offer, int cls, dpi_u64 due) {
  rank_offer[slot] = offer;
  rank_class[slot] = cls;
  rank_due[slot] = (int64_t)due;
}

/* Due dates are offsets modulo 2^52 and are compared by their difference */
static int due_before(int64_t x, int64_t y) {
  return (int64_t)(((uint64_t)x - (uint64_t)y) << (64 - OFFSET_BITS)) < 0;
}

/* Lowest class, then earliest due date, then lowest slot; -1 when none */
int run_rank_best(void) {
  int best = -1;
  for (int i = 0; i < SLOTS; i++) {
    if (!rank_offer[i]) continue;
    if (best < 0 || rank_class[i] < rank_class[best]
        || (rank_class[i] == rank_class[best] && due_before(rank_due[i], rank_due[best])))
      best = i;
  }
  return best;
}

#ifdef __cplusplus
}
#endif

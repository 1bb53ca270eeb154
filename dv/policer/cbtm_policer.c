#include "cbtm_policer.h"

#include <stdio.h>
#include <stdlib.h>

typedef __int128 wide_t;
typedef unsigned __int128 uwide_t;

#define FRACTION_BITS 16
#define GEN_MASK 0xff
#define DEBT_BYTES 591104 /* 64 * 9,236 */

struct contract {
  uint64_t sustain; /* ticks per byte, 16 fraction bits */
  uint64_t peak;
  uwide_t tau;        /* whole ticks */
  uwide_t debt_limit; /* whole ticks */
  int enable;
};

struct registration {
  int gen;
  struct contract contract;
  int64_t applied_after;
};

/* Theoretical arrival times in 2^-16 ticks on the unwrapped time line. An
   account that has not been charged yet has a full bucket, as after an
   infinitely long idle. */
struct account {
  int has_gen;
  int gen;
  struct contract contract;
  int live;
  wide_t sustain_tat;
  wide_t peak_tat;
  struct registration *pending;
  int pending_count;
  int pending_size;
};

static struct account *queues;
static struct account *groups;
static int queue_count;
static int group_count;
static uint64_t checked_count;
static uint64_t violation_count;
static int verbose;

static wide_t to_fraction(wide_t ticks)
{
  return ticks * ((wide_t)1 << FRACTION_BITS);
}

/* REGISTRATION */

static struct contract make_contract(uint64_t sustain, uint64_t peak, uint32_t burst, int enable)
{
  struct contract c;
  uwide_t scale = (uwide_t)1 << FRACTION_BITS;

  c.sustain = sustain;
  c.peak = peak;
  c.tau = (uwide_t)burst * sustain / scale;
  c.debt_limit = ((uwide_t)DEBT_BYTES * sustain + scale - 1) / scale;
  c.enable = enable;
  return c;
}

static void reset_account(struct account *account)
{
  free(account->pending);
  account->pending = NULL;
  account->pending_count = 0;
  account->pending_size = 0;
  account->has_gen = 0;
  account->live = 0;
}

static void add_registration(struct account *account, int gen, struct contract contract,
                             int64_t applied_after)
{
  struct registration *slot = NULL;

  gen &= GEN_MASK;
  for (int i = 0; i < account->pending_count; i++)
    if (account->pending[i].gen == gen)
      slot = &account->pending[i];

  if (slot == NULL) {
    if (account->pending_count == account->pending_size) {
      int size = account->pending_size ? 2 * account->pending_size : 4;
      struct registration *grown = realloc(account->pending, (size_t)size * sizeof *grown);

      if (grown == NULL) {
        fprintf(stderr, "policer: out of memory\n");
        abort();
      }
      account->pending = grown;
      account->pending_size = size;
    }
    slot = &account->pending[account->pending_count++];
  }

  /* A later commit that replaces a pending one reuses its generation */
  slot->gen = gen;
  slot->contract = contract;
  slot->applied_after = applied_after;
}

static struct registration *find_registration(struct account *account, int gen)
{
  for (int i = 0; i < account->pending_count; i++)
    if (account->pending[i].gen == gen)
      return &account->pending[i];
  return NULL;
}

static void drop_registrations(struct account *account, int from_gen, int steps)
{
  int kept = 0;

  for (int i = 0; i < account->pending_count; i++) {
    int distance = (account->pending[i].gen - from_gen) & GEN_MASK;

    if (distance >= steps)
      account->pending[kept++] = account->pending[i];
  }
  account->pending_count = kept;
}

/* GENERATION SWITCH */

/* Every generation between the one in force and the new one was applied in
   turn, so each clamp is applied in order. The moment of each commit is not
   seen here, so the latest applied_after so far stands in for it. That time
   is never later than the commit, which can only leave the policer more
   permissive than the design by the difference. A commit registered after
   the departure cannot have shaped it, so the departure bounds the time. A
   full bucket stays full across a commit. */
static int switch_generation(struct account *account, int gen, int64_t departure)
{
  struct registration *target;
  int steps;
  int64_t commit_time = INT64_MIN;

  if (!account->has_gen) {
    target = find_registration(account, gen);
    if (target == NULL)
      return 0;
    account->contract = target->contract;
    account->gen = gen;
    account->has_gen = 1;
    drop_registrations(account, (gen - 127) & GEN_MASK, 128);
    return 1;
  }

  steps = (gen - account->gen) & GEN_MASK;
  for (int step = 1; step <= steps; step++)
    if (find_registration(account, (account->gen + step) & GEN_MASK) == NULL)
      return 0;

  for (int step = 1; step <= steps; step++) {
    struct registration *next = find_registration(account, (account->gen + step) & GEN_MASK);
    int64_t applied = next->applied_after < departure ? next->applied_after : departure;

    if (applied > commit_time)
      commit_time = applied;
    if (account->live) {
      wide_t limit = (wide_t)(next->contract.debt_limit + next->contract.tau);
      wide_t bound = to_fraction((wide_t)commit_time + limit);

      if (account->sustain_tat > bound)
        account->sustain_tat = bound;
    }
    account->contract = next->contract;
  }

  drop_registrations(account, (account->gen + 1) & GEN_MASK, steps);
  account->gen = gen;
  return 1;
}

/* CONFORMANCE */

static int charge(struct account *account, int gen, int64_t departure, int wire_len,
                  int sustain_code, int peak_code, const char *kind, int index)
{
  wide_t tau, now;
  int result = 0;

  if (!account->has_gen || gen != account->gen) {
    if (!switch_generation(account, gen, departure)) {
      if (verbose)
        fprintf(stderr, "policer: %s %d departure %lld under unknown generation %d\n", kind, index,
                (long long)departure, gen);
      return CBTM_POLICER_UNKNOWN_GEN;
    }
  }

  if (!account->contract.enable)
    return 0;

  now = to_fraction(departure);
  tau = to_fraction((wide_t)account->contract.tau);
  if (!account->live) {
    account->live = 1;
    account->sustain_tat = now;
    account->peak_tat = now;
  }
  if (account->sustain_tat - now > tau)
    result |= sustain_code;
  if (account->peak_tat > now)
    result |= peak_code;

  if (result && verbose) {
    wide_t sustain_wait = account->sustain_tat - now - tau;
    wide_t peak_wait = account->peak_tat - now;

    fprintf(stderr,
            "policer: %s %d generation %d departure %lld wire %d is early by %.3f ticks (sustained) "
            "and %.3f ticks (peak)\n",
            kind, index, gen, (long long)departure, wire_len,
            sustain_wait > 0 ? (double)sustain_wait / 65536.0 : 0.0,
            peak_wait > 0 ? (double)peak_wait / 65536.0 : 0.0);
  }

  /* Charge every departure, conforming or not, as the specification's
     recurrence does. The peak bucket restarts from the departure itself, so
     one early packet is reported once and does not drag its successors. */
  if (account->sustain_tat < now)
    account->sustain_tat = now;
  account->sustain_tat += (wide_t)((uwide_t)(unsigned)wire_len * account->contract.sustain);
  account->peak_tat = now + (wide_t)((uwide_t)(unsigned)wire_len * account->contract.peak);
  return result;
}

/* API */

void cbtm_policer_reset(int num_queues, int num_groups)
{
  for (int i = 0; i < queue_count; i++)
    reset_account(&queues[i]);
  for (int i = 0; i < group_count; i++)
    reset_account(&groups[i]);
  free(queues);
  free(groups);

  queue_count = num_queues > 0 ? num_queues : 0;
  group_count = num_groups > 0 ? num_groups : 0;
  queues = calloc((size_t)queue_count + 1, sizeof *queues);
  groups = calloc((size_t)group_count + 1, sizeof *groups);
  if (queues == NULL || groups == NULL) {
    fprintf(stderr, "policer: out of memory\n");
    abort();
  }
  checked_count = 0;
  violation_count = 0;
}

void cbtm_policer_queue_contract(int queue, int gen, uint64_t sustain, uint64_t peak,
                                 uint32_t burst, int64_t applied_after)
{
  if (queue < 0 || queue >= queue_count) {
    fprintf(stderr, "policer: contract for queue %d outside 0 to %d ignored\n", queue, queue_count - 1);
    return;
  }
  add_registration(&queues[queue], gen, make_contract(sustain, peak, burst, 1), applied_after);
}

void cbtm_policer_group_contract(int group, int gen, uint64_t sustain, uint64_t peak,
                                 uint32_t burst, int enable, int64_t applied_after)
{
  if (group < 0 || group >= group_count) {
    fprintf(stderr, "policer: contract for group %d outside 0 to %d ignored\n", group, group_count - 1);
    return;
  }
  add_registration(&groups[group], gen, make_contract(sustain, peak, burst, enable != 0),
                   applied_after);
}

/* A departure that cannot be checked (queue or group out of range, wire
   length not positive) is reported as an unknown generation, because no
   contract applies to it. */
int cbtm_policer_departure(int queue, int group, int queue_gen, int group_gen,
                           int64_t departure, int wire_len)
{
  int result = 0;

  checked_count++;

  if (queue < 0 || queue >= queue_count || group < 0 || group >= group_count || wire_len <= 0) {
    if (verbose)
      fprintf(stderr, "policer: departure of queue %d group %d wire %d cannot be checked\n", queue,
              group, wire_len);
    violation_count++;
    return CBTM_POLICER_UNKNOWN_GEN;
  }

  result |= charge(&queues[queue], queue_gen & GEN_MASK, departure, wire_len,
                   CBTM_POLICER_QUEUE_SUSTAIN, CBTM_POLICER_QUEUE_PEAK, "queue", queue);
  result |= charge(&groups[group], group_gen & GEN_MASK, departure, wire_len,
                   CBTM_POLICER_GROUP_SUSTAIN, CBTM_POLICER_GROUP_PEAK, "group", group);

  if (result)
    violation_count++;
  return result;
}

uint64_t cbtm_policer_checked(void)
{
  return checked_count;
}

uint64_t cbtm_policer_violations(void)
{
  return violation_count;
}

void cbtm_policer_verbose(int on)
{
  verbose = on;
}

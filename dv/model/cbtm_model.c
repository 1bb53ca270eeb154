#include "cbtm_model.h"

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../policer/cbtm_policer.h"

typedef __int128 i128;
typedef unsigned __int128 u128;

/* TIME */
#define TIME_MASK ((UINT64_C(1) << 48) - 1)
#define TIME_RANGE (UINT64_C(1) << 48)
#define WINDOW (UINT64_C(1) << 43)
#define HORIZON (UINT64_C(1) << 45)
#define HEAP_WAIT_LIMIT (UINT64_C(1) << 46)
#define TICKS_PER_CYCLE 5000
#define FRAC_ONE 65536
#define ARRIVAL_OFFSET 95000
#define MAX_FRAME_WIRE 9236 /* 9,216 bytes plus 20 of preamble and gap */
#define MIN_INTERVAL (UINT64_C(64) << 16)
#define MAX_INTERVAL (UINT64_C(12800000) << 16)
#define MAX_BURST (UINT32_C(1) << 24)
#define FINE_SLOT 2048 /* 32 byte-times */

/* Internal times are unbounded ticks, with bucket points in 1/65536 ticks.
   A full bucket after reset is minus infinity, far below any reachable time. */
#define MINUS_INF (-((i128)1 << 100))
#define MINUS_INF_FRAC (MINUS_INF * FRAC_ONE)

/* Cycles after a departure or an activation in which the block may not yet
   have formed the next entry, taken from the 16-cycle turnaround figure. */
#define FORMATION_CYCLES 16

/* The 2 L bound takes formation no later than 20 cycles (the latency target)
   after both the enqueue handshake and the previous departure handshake. */
#define BOUND_ALLOWANCE_CYCLES 20

/* Order check slack on top of the lookahead: 20 cycles enqueue to TVALID,
   16 cycles turnaround, one fine wheel slot and one cycle of rounding. */
#define ORDER_BASE_CYCLES 38
#define ORDER_WALK_LIMIT 1024
#define BAD_FOREVER INT64_MAX

/* Same-queue runs: the due date of a run packet is bounded by a replay of
   the last 32 departures, and a commit offered during a run leaves at most
   nine packets under the old generation. */
#define RUN_WINDOW 32
#define RUN_OLD_GEN_LIMIT 9

/* Cycles a maximum-size frame occupies on the wire, rounded up */
#define MAX_FRAME_CYCLES 119

/* Counters */
#define COUNTER_BYTES 0
#define COUNTER_DROPS 1
#define COUNTER_LATE 2
#define COUNTER_READ_DELAY 64

typedef struct {
  uint64_t sustain;
  uint64_t peak;
  uint32_t burst;
  int cls;
  int group;
  int enable;
  uint32_t limit;
  uint64_t tau;
  uint64_t debt;
} contract_t;

typedef struct {
  int valid;
  i128 eligible;
  i128 due;
  int gen;
  int cls;
  int group;
  int wire;
  i128 prod_sustain; /* 1/65536 ticks */
  i128 prod_peak;
  i128 tau;
  i128 own_debt; /* debt limit of the forming contract */
  i128 debt;     /* the larger one that bounds E */
} entry_t;

typedef struct {
  uint32_t handle;
  int len;
  i128 arrival;
  uint64_t cycle;
  int maybe;
  int64_t record;
  int next;
} packet_t;

typedef struct {
  uint64_t cycle;
  uint64_t total;
} count_event_t;

typedef struct {
  count_event_t *events;
  int64_t size;
  int64_t cap;
} count_log_t;

typedef struct {
  uint64_t first;
  uint64_t response;
} clear_t;

/* Queue state just before one departure update, and the departed entry */
typedef struct {
  i128 s_point;
  i128 e_stored;
  i128 d_slack;
  i128 prod_sustain;
  i128 prod_peak;
  i128 tau;
  i128 eligible;
  int own_eligible; /* departed at its own E */
} run_slot_t;

/* State to restore when a packet picked before a commit shows that the
   commit applied at a departure is still waiting behind it */
typedef struct {
  contract_t act;
  int gen;
  i128 s_point;
  i128 e_stored;
  i128 d_slack;
  uint64_t commit_departures;
  contract_t pend;
  uint64_t pend_cycle;
} run_undo_t;

typedef struct {
  contract_t act;
  int gen;
  int enable;
  uint32_t limit;

  int pending;
  contract_t pend;
  uint64_t pend_cycle;
  int pend_ambiguous;

  i128 s_point; /* 1/65536 ticks */
  i128 e_stored;
  i128 d_slack;

  int head;
  int tail;
  int count;
  int presented;
  i128 stamp;
  uint64_t present_cycle;
  entry_t entry;

  /* A clamping commit whose apply cycle is known only to lie in a window */
  int clamp_open;
  uint64_t clamp_lo;
  uint64_t clamp_hi;
  uint64_t clamp_used;
  uint64_t clamp_tau;
  uint64_t charged_debt; /* debt limit of the contract that charged the last departure */
  i128 snap_s_point;
  i128 snap_e_stored;
  i128 snap_d_slack;

  uint64_t last_event_cycle;
  uint64_t last_hs_cycle;
  int had_hs;
  int seq;

  /* Group charge of the entry, counted from the earliest cycle in which it
     can reach the group limiter until its departure */
  int charge_state; /* 0 none, 1 scheduled, 2 counted */
  int charge_group;
  int charge_class;
  int charge_seq;
  i128 charge;

  uint64_t n_def;
  uint64_t n_pres;
  uint64_t n_hs;
  int n_maybe;

  count_log_t bytes;
  count_log_t late;
  int64_t *records;
  int64_t n_records;
  int64_t cap_records;
  clear_t *clears;
  int n_clears;
  int cap_clears;

  /* Same-queue runs */
  run_slot_t *run_slots;      /* indexed by departure number modulo RUN_WINDOW */
  uint64_t commit_departures; /* departures counted when the last commit applied */
  int undo_valid;
  run_undo_t undo;
  int old_gen_presented;      /* old-generation packets since the commit's response */
  int run_prev;               /* the last packet presented may have been a run packet */
  uint64_t pend_issued;       /* write handshake of the pending commit */
} queue_t;

typedef struct {
  contract_t contract;
  int gen;
  uint64_t issued;   /* write handshake */
  uint64_t recorded; /* write response */
} group_commit_t;

typedef struct {
  contract_t act;
  int gen;
  i128 s_point;
  i128 eligible;
  int64_t clear_adj;  /* stall-adjusted cycle from which a commit no longer matters */
  i128 charges[8];    /* per class, charges of entries that can have reached the limiter */
  int64_t bad_adj[8]; /* per class, last stall-adjusted cycle in which entries may have parked */
  int64_t bounce_adj; /* last stall-adjusted cycle in which a command may have bounced */
  uint64_t last_dep_cycle;
  int had_dep;
  group_commit_t *queued;
  int n_queued;
  int cap_queued;
} group_t;

typedef struct {
  uint32_t queue;
  uint32_t len;
  uint32_t handle;
  uint64_t cycle;
  int status; /* 0 open, 1 accepted, 2 rejected */
  int fixed_reason;
  int depth_can_fail;
  int shared_can_fail;
  int must_reject;
  int64_t held_min;
  int64_t use_min;
  uint32_t limit;
  uint32_t shared;
  int packet;
} record_t;

typedef struct {
  int64_t key;
  int64_t ready; /* latest cycle of insertion, before stalls */
  int queue;
  int seq;
  int direct; /* E - R passed by the enqueue and the last handshake */
  uint64_t made; /* cycle of the event that scheduled the check */
} heap_item_t;

typedef struct {
  heap_item_t *items;
  int size;
  int cap;
} heap_t;

typedef struct {
  int queue;
  int which;
  uint64_t value;
  uint64_t addr_cycle;
  uint64_t data_cycle;
} counter_read_t;

/* STATE */
static int g_num_queues, g_num_groups, g_num_classes, g_num_desc;
static uint64_t g_now_at_reset;
static uint64_t g_overhead, g_release_lead, g_lookahead, g_shared_limit;
static uint32_t g_pause_map;
static queue_t *g_queues;
static group_t *g_groups;
static packet_t *g_packets;
static int g_packet_cap, g_packet_free;
static record_t *g_records;
static int64_t g_n_records, g_cap_records, g_first_open;
static i128 g_wire_free;
static int g_presented_queue = -1;
static uint64_t g_errors, g_departures, g_late, g_order_checks, g_wire_bytes;
static uint64_t g_bound_errors, g_counter_checks;
static uint64_t g_rejects[8];
static uint64_t g_total_def, g_total_pres, g_total_hs;
static uint64_t g_last_hs_cycle;
static int g_had_hs;
static int64_t g_total_maybe;
static uint64_t g_unpres_queues;
static uint64_t g_cycle, g_stall_cycles;
static uint64_t g_class_masked_cycle[16];
static int g_class_masked_ever[16];
static uint64_t g_stop_cycle;
static int g_stop_ever;
static heap_t g_ready_heap[16], g_due_heap[16];
static heap_t g_charge_heap;

/* RELEASE LEAD AND LOOKAHEAD
   A global write takes effect within four cycles after its response, so the
   value before it can still be in force until then. Every release lead in
   force since reset is kept, with the response cycle of its write, because
   an entry can have left the wheel under any of them (and after a lowering
   the wheel keeps releasing up to the largest now + R reached). */
#define GLOBAL_WRITE_CYCLES 4

typedef struct {
  uint64_t cycle;
  uint64_t value;
} lead_era_t;

static lead_era_t *g_leads;
static int g_n_leads, g_cap_leads;
static uint64_t g_lookahead_held, g_lookahead_held_until;

static void lead_era_add(uint64_t cycle, uint64_t value);
static uint64_t g_group_order_checks, g_status_checks;
static int64_t g_last_activity_adj; /* last presentation or departure, stall-adjusted */
static uint64_t g_idle_errors;
static counter_read_t *g_reads;
static int64_t g_n_reads, g_cap_reads;
static int g_quiet;
static int g_trace = -1;
static int g_trace_pause, g_trace_stop;
static uint64_t g_commit_issued;
static int g_commit_issued_valid;

static int tracing(void) {
  if (g_trace < 0) g_trace = getenv("CBTM_MODEL_TRACE") != NULL;
  return g_trace;
}
static int g_error_print_limit = 50;

/* CBTM_MODEL_TRACE_GROUP=N prints the open-group state of group N at every
   change of its eligible time or charges */
static int g_trace_group = -2;

static void trace_group(int gn);


static void model_error(const char *fmt, ...) {
  va_list ap;
  g_errors++;
  if (g_quiet || g_errors > (uint64_t)g_error_print_limit) return;
  printf("MODEL ERROR cycle %llu: ", (unsigned long long)g_cycle);
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
  fflush(stdout);
}

static void model_note(const char *fmt, ...) {
  va_list ap;
  if (g_quiet) return;
  printf("MODEL NOTE cycle %llu: ", (unsigned long long)g_cycle);
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
  fflush(stdout);
}

static void *grow(void *array, int64_t *cap, size_t item) {
  int64_t size = *cap ? 2 * *cap : 64;
  void *grown = realloc(array, (size_t)size * item);
  if (!grown) {
    fprintf(stderr, "cbtm_model: out of memory\n");
    abort();
  }
  *cap = size;
  return grown;
}

/* TIME */
static i128 max_time(i128 x, i128 y) { return x > y ? x : y; }
static i128 min_time(i128 x, i128 y) { return x < y ? x : y; }
static i128 ceil_ticks(i128 frac) { return (frac + FRAC_ONE - 1) >> 16; }
static i128 whole(i128 ticks) { return ticks * FRAC_ONE; }
static int is_minus_inf(i128 frac) { return frac < MINUS_INF_FRAC / 2; }
static uint64_t ceil_duration(uint64_t frac) { return (frac + 0xFFFF) >> 16; }

static i128 now_abs(uint64_t cycle) { return (i128)g_now_at_reset + (i128)cycle * TICKS_PER_CYCLE; }
static uint64_t port_time(i128 t) { return (uint64_t)t & TIME_MASK; }

uint64_t cbtm_model_now(uint64_t cycle) { return port_time(now_abs(cycle)); }

/* A 48-bit time read against now with the 2^43 ahead window */
static i128 unwrap(uint64_t t, uint64_t cycle) {
  i128 now = now_abs(cycle);
  uint64_t d = (t - port_time(now)) & TIME_MASK;
  return now + (d < WINDOW ? (i128)d : (i128)d - (i128)TIME_RANGE);
}

/* First cycle whose now is at or after t */
static int64_t cycle_at(i128 t) {
  i128 d = t - (i128)g_now_at_reset;
  if (d <= 0) return 0;
  return (int64_t)((d + TICKS_PER_CYCLE - 1) / TICKS_PER_CYCLE);
}

static int64_t adjusted(uint64_t cycle) { return (int64_t)cycle - (int64_t)g_stall_cycles; }

/* After a lowering the wire can still be booked up to the earlier
   lookahead, until that much time has passed. */
static uint64_t lookahead_in_force(void) {
  if (g_cycle <= g_lookahead_held_until && g_lookahead_held > g_lookahead) return g_lookahead_held;
  return g_lookahead;
}

static int64_t lookahead_cycles(void) {
  return (int64_t)((lookahead_in_force() + TICKS_PER_CYCLE - 1) / TICKS_PER_CYCLE);
}

static int64_t order_window(void) { return ORDER_BASE_CYCLES + 16 + lookahead_cycles(); }

/* First cycle in which now + R reaches target under any release lead that
   has been in force */
static int64_t lead_earliest(i128 target) {
  int64_t best = INT64_MAX;
  int i;
  for (i = 0; i < g_n_leads; i++) {
    int64_t t = cycle_at(target - (i128)g_leads[i].value);
    if (t < (int64_t)g_leads[i].cycle) t = (int64_t)g_leads[i].cycle;
    if (i + 1 < g_n_leads && t > (int64_t)g_leads[i + 1].cycle + GLOBAL_WRITE_CYCLES) continue;
    if (t < best) best = t;
  }
  return best;
}

/* Cycle by which now + R reaches target under the lead in force, where a
   raise written in the last cycles may not have taken effect yet */
static int64_t lead_latest(i128 target) {
  int64_t t = cycle_at(target - (i128)g_release_lead);
  if (g_n_leads >= 2) {
    const lead_era_t *before = &g_leads[g_n_leads - 2];
    int64_t until = (int64_t)g_leads[g_n_leads - 1].cycle + GLOBAL_WRITE_CYCLES;
    int64_t old = cycle_at(target - (i128)before->value);
    if (old > until) old = until;
    if (old > t) t = old;
  }
  return t;
}

uint64_t cbtm_model_tau(uint64_t sustain, uint32_t burst) { return (uint64_t)(((u128)burst * sustain) >> 16); }

uint64_t cbtm_model_debt(uint64_t sustain) {
  u128 p = (u128)64 * MAX_FRAME_WIRE * sustain;
  return (uint64_t)((p + 0xFFFF) >> 16);
}

/* HEAPS */
static void heap_push(heap_t *h, const heap_item_t *item) {
  int i;
  if (h->size == h->cap) {
    h->cap = h->cap ? 2 * h->cap : 256;
    h->items = realloc(h->items, sizeof(heap_item_t) * (size_t)h->cap);
  }
  i = h->size++;
  while (i > 0) {
    int parent = (i - 1) / 2;
    if (h->items[parent].key <= item->key) break;
    h->items[i] = h->items[parent];
    i = parent;
  }
  h->items[i] = *item;
}

static void heap_pop(heap_t *h) {
  heap_item_t last;
  int i = 0;
  if (h->size == 0) return;
  last = h->items[--h->size];
  for (;;) {
    int child = 2 * i + 1;
    if (child >= h->size) break;
    if (child + 1 < h->size && h->items[child + 1].key < h->items[child].key) child++;
    if (h->items[child].key >= last.key) break;
    h->items[i] = h->items[child];
    i = child;
  }
  if (h->size > 0) h->items[i] = last;
}

static int heap_item_live(const heap_item_t *it) {
  const queue_t *q = &g_queues[it->queue];
  return q->seq == it->seq && !q->presented;
}

static heap_item_t *heap_top_live(heap_t *h) {
  while (h->size > 0 && !heap_item_live(&h->items[0])) heap_pop(h);
  return h->size > 0 ? &h->items[0] : NULL;
}

/* CONTRACTS */
static contract_t make_contract(uint64_t sustain, uint64_t peak, uint32_t burst, int cls, int group,
                                int enable, uint32_t limit) {
  contract_t c;
  memset(&c, 0, sizeof c);
  c.sustain = sustain;
  c.peak = peak;
  c.burst = burst;
  c.cls = cls;
  c.group = group;
  c.enable = enable;
  c.limit = limit;
  c.tau = cbtm_model_tau(sustain, burst);
  c.debt = cbtm_model_debt(sustain);
  return c;
}

/* S' = min(S + tau - tau', now + L'), E raised to ceil(S'), slack limited to
   tau'. A full bucket (S = minus infinity) stays full. Returns 1 when the
   debt limit clamped the bucket point. */
static int convert_bucket(i128 *s_point, i128 *eligible, i128 *slack, uint64_t tau_old, const contract_t *c,
                          i128 now, int quiet) {
  i128 limit = whole(now + (i128)c->debt);
  i128 converted;
  int clamped = 0;
  if (!is_minus_inf(*s_point)) {
    converted = *s_point + whole((i128)tau_old - (i128)c->tau);
    if (converted > limit) {
      if (!quiet)
        model_note("commit clamps the bucket point by %lld ticks; the apply time is not visible at the ports",
                   (long long)((converted - limit) >> 16));
      converted = limit;
      clamped = 1;
    }
    *s_point = converted;
    *eligible = max_time(*eligible, ceil_ticks(converted));
  }
  if (slack && *slack > (i128)c->tau) *slack = (i128)c->tau;
  return clamped;
}

/* The commit takes effect at some cycle from lo_cycle to hi_cycle (no upper
   bound when hi_cycle is UINT64_MAX). The state is converted at cycle; if the
   debt is clamped, the conversion is redone at presentation for the cycle of
   the window that explains TUSER. */
static void apply_queue_contract(int qn, const contract_t *c, uint64_t cycle, uint64_t lo_cycle,
                                 uint64_t hi_cycle) {
  queue_t *q = &g_queues[qn];
  q->snap_s_point = q->s_point;
  q->snap_e_stored = q->e_stored;
  q->snap_d_slack = q->d_slack;
  q->clamp_tau = q->act.tau;
  q->clamp_open = convert_bucket(&q->s_point, &q->e_stored, &q->d_slack, q->act.tau, c, now_abs(cycle), 0);
  q->clamp_lo = lo_cycle;
  q->clamp_hi = hi_cycle;
  q->clamp_used = cycle;
  q->act = *c;
  q->gen = (q->gen + 1) & 0xFF;
  q->commit_departures = q->n_hs;
  cbtm_policer_queue_contract(qn, q->gen, c->sustain, c->peak, c->burst, (int64_t)now_abs(lo_cycle));
}

static void form_entry(int qn);
static void check_idle(uint64_t cycle);

/* Redo a clamped conversion at the first cycle of its window that gives the
   presented E and D. Returns 1 when one was found. */
static int resolve_clamp(int qn, uint64_t eligible, uint64_t due, uint64_t cycle) {
  queue_t *q = &g_queues[qn];
  uint64_t c, hi = q->clamp_hi < cycle ? q->clamp_hi : cycle;
  for (c = q->clamp_lo; c <= hi; c++) {
    q->s_point = q->snap_s_point;
    q->e_stored = q->snap_e_stored;
    q->d_slack = q->snap_d_slack;
    convert_bucket(&q->s_point, &q->e_stored, &q->d_slack, q->clamp_tau, &q->act, now_abs(c), 1);
    form_entry(qn);
    if (port_time(q->entry.eligible) == eligible && port_time(q->entry.due) == due) {
      if (c != q->clamp_used)
        model_note("queue %d: the clamping commit matches TUSER when applied in cycle %llu (window %llu to %llu)",
                   qn, (unsigned long long)c, (unsigned long long)q->clamp_lo, (unsigned long long)hi);
      return 1;
    }
  }
  q->s_point = q->snap_s_point;
  q->e_stored = q->snap_e_stored;
  q->d_slack = q->snap_d_slack;
  convert_bucket(&q->s_point, &q->e_stored, &q->d_slack, q->clamp_tau, &q->act, now_abs(q->clamp_used), 1);
  form_entry(qn);
  return 0;
}

static int group_may_limit(const group_t *g) {
  int i;
  if (g->act.enable) return 1;
  for (i = 0; i < g->n_queued; i++)
    if (g->queued[i].contract.enable) return 1;
  return 0;
}

/* A commit changes the group state at a time the ports do not show, so the
   order checks leave the group alone until an order window after it. */
static void group_touch(int gn, uint64_t cycle) {
  group_t *g = &g_groups[gn];
  int64_t clear = (int64_t)cycle - (int64_t)g_stall_cycles + order_window();
  if (clear > g->clear_adj) g->clear_adj = clear;
}

static void trace_group(int gn) {
  const group_t *g = &g_groups[gn];
  int c;
  if (g_trace_group == -2) {
    const char *v = getenv("CBTM_MODEL_TRACE_GROUP");
    g_trace_group = v ? atoi(v) : -1;
  }
  if (gn != g_trace_group) return;
  printf("TRACE %llu group %d E_g %lld from now, enable %d, queued commits %d, clear %lld, bounce %lld",
         (unsigned long long)g_cycle, gn, (long long)(g->eligible - now_abs(g_cycle)), g->act.enable, g->n_queued,
         (long long)(g->clear_adj + (int64_t)g_stall_cycles), (long long)(g->bounce_adj + (int64_t)g_stall_cycles));
  for (c = 0; c < g_num_classes; c++)
    printf(" | c%d charge %lld open after %lld", c, (long long)g->charges[c],
           g->bad_adj[c] == BAD_FOREVER ? -1LL : (long long)(g->bad_adj[c] + (int64_t)g_stall_cycles));
  printf("\n");
}

/* Entries of class c of a group may park while max(E_g, now) plus the
   charges of the group's entries of classes 0 to c that can have reached the
   limiter lies beyond now + R. Between two events E_g and the charges stay
   fixed, so the condition holds from one cycle on, or never while the
   charges exceed R. The last cycle that may fail is kept per class. Pauses
   are not taken into account, so the sums are never below the limiter's. */
static void group_eval(int gn) {
  group_t *g = &g_groups[gn];
  int64_t stall = (int64_t)g_stall_cycles;
  int64_t fits;
  i128 sum = 0;
  int c;
  for (c = 0; c < g_num_classes; c++) {
    sum += g->charges[c];
    if (g->bad_adj[c] == BAD_FOREVER) g->bad_adj[c] = (int64_t)g_cycle - stall;
    if (sum > (i128)g_release_lead) {
      g->bad_adj[c] = BAD_FOREVER;
      continue;
    }
    fits = cycle_at(g->eligible + sum - (i128)g_release_lead);
    if (fits > (int64_t)g_cycle && fits - stall > g->bad_adj[c]) g->bad_adj[c] = fits - stall;
  }
  trace_group(gn);
}

/* A command of the group bounces at the load while E_g lies beyond now + the
   lookahead. The departure that raised E_g is processed a few cycles after
   its handshake, which the order window covers. */
static void group_bounce_window(int gn) {
  group_t *g = &g_groups[gn];
  int64_t until = cycle_at(g->eligible - (i128)g_lookahead);
  if (until > (int64_t)g_cycle) {
    int64_t adj = until - (int64_t)g_stall_cycles;
    if (adj > g->bounce_adj) g->bounce_adj = adj;
  }
}

static void apply_group_contract(int gn, const group_commit_t *gc, uint64_t cycle) {
  group_t *g = &g_groups[gn];
  if (gc->contract.enable) convert_bucket(&g->s_point, &g->eligible, NULL, g->act.tau, &gc->contract, now_abs(cycle), 0);
  g->act = gc->contract;
  g->gen = gc->gen;
  group_touch(gn, cycle);
  if ((int64_t)cycle - (int64_t)g_stall_cycles > g->bounce_adj) g->bounce_adj = (int64_t)cycle - (int64_t)g_stall_cycles;
  group_eval(gn);
}

/* PACKET POOL */
static int packet_alloc(void) {
  int i;
  if (g_packet_free < 0) {
    int old = g_packet_cap;
    g_packet_cap = old ? 2 * old : 4096;
    g_packets = realloc(g_packets, sizeof(packet_t) * (size_t)g_packet_cap);
    for (i = old; i < g_packet_cap; i++) g_packets[i].next = i + 1 < g_packet_cap ? i + 1 : -1;
    g_packet_free = old;
  }
  i = g_packet_free;
  g_packet_free = g_packets[i].next;
  g_packets[i].next = -1;
  return i;
}

static void packet_release(int i) {
  g_packets[i].next = g_packet_free;
  g_packet_free = i;
}


/* ENTRY FORMATION */
/* A packet that was linked behind the previous one before that one's pop is
   formed without its arrival terms. */
static void form_entry_with(int qn, int use_arrival) {
  queue_t *q = &g_queues[qn];
  packet_t *p;
  entry_t *e = &q->entry;
  i128 arrival, raised, eligible, slack;
  if (q->count == 0 || q->presented) return;
  p = &g_packets[q->head];
  arrival = use_arrival ? p->arrival : MINUS_INF;
  memset(e, 0, sizeof *e);
  eligible = max_time(q->e_stored, arrival);
  raised = max_time(q->s_point, whole(arrival - (i128)q->act.tau));
  slack = max_time(ceil_ticks(raised) + (i128)q->act.tau - eligible, q->d_slack);
  if (slack > (i128)HORIZON) slack = HORIZON;
  e->valid = 1;
  e->eligible = eligible;
  e->due = eligible + slack;
  e->gen = q->gen;
  e->cls = q->act.cls;
  e->group = q->act.group;
  e->wire = p->len + 20 + (int)g_overhead;
  e->prod_sustain = (i128)e->wire * q->act.sustain;
  e->prod_peak = (i128)e->wire * q->act.peak;
  e->tau = q->act.tau;
  /* The stored eligible time can still hold the peak term of the contract
     that charged the last departure. */
  e->own_debt = q->act.debt;
  e->debt = q->act.debt > q->charged_debt ? q->act.debt : q->charged_debt;
}

static void form_entry(int qn) { form_entry_with(qn, 1); }

/* GROUP CHARGES */
/* The largest sustained interval the group can charge with, zero while the
   group cannot limit */
static uint64_t charge_interval(const group_t *g) {
  uint64_t interval = g->act.enable ? g->act.sustain : 0;
  int i;
  for (i = 0; i < g->n_queued; i++)
    if (g->queued[i].contract.enable && g->queued[i].contract.sustain > interval)
      interval = g->queued[i].contract.sustain;
  return interval;
}

static void charge_drop(int qn, int eval) {
  queue_t *q = &g_queues[qn];
  if (q->charge_state == 2) {
    g_groups[q->charge_group].charges[q->charge_class] -= q->charge;
    if (eval) group_eval(q->charge_group);
  }
  q->charge_state = 0;
  q->charge_seq++;
}

static void charge_count(int qn) {
  queue_t *q = &g_queues[qn];
  q->charge_state = 2;
  g_groups[q->charge_group].charges[q->charge_class] += q->charge;
  group_eval(q->charge_group);
}

/* The charge is counted from the earliest cycle in which the entry can
   leave the wheel, so the sum never falls below what the limiter holds. */
static void charge_update(int qn) {
  queue_t *q = &g_queues[qn];
  const group_t *g;
  uint64_t interval;
  heap_item_t item;
  int64_t ready;
  charge_drop(qn, 1);
  if (!q->entry.valid || q->count == 0 || q->entry.group >= g_num_groups) return;
  g = &g_groups[q->entry.group];
  interval = charge_interval(g);
  if (interval == 0) return;
  q->charge_group = q->entry.group;
  q->charge_class = q->entry.cls;
  q->charge = ceil_ticks((i128)q->entry.wire * interval);
  ready = lead_earliest(q->entry.eligible - 2 * FINE_SLOT);
  if (ready <= (int64_t)g_cycle) {
    charge_count(qn);
    return;
  }
  q->charge_state = 1;
  memset(&item, 0, sizeof item);
  item.key = ready;
  item.ready = ready;
  item.queue = qn;
  item.seq = q->charge_seq;
  heap_push(&g_charge_heap, &item);
}

static void charge_advance(uint64_t cycle) {
  while (g_charge_heap.size > 0 && g_charge_heap.items[0].key <= (int64_t)cycle) {
    heap_item_t item = g_charge_heap.items[0];
    queue_t *q = &g_queues[item.queue];
    heap_pop(&g_charge_heap);
    if (q->charge_seq == item.seq && q->charge_state == 1) charge_count(item.queue);
  }
}

static void schedule_order_check(int qn) {
  queue_t *q = &g_queues[qn];
  packet_t *p;
  heap_item_t item;
  int64_t ready, base;
  q->seq++;
  charge_update(qn);
  if (!q->entry.valid || q->presented || q->count == 0) return;
  p = &g_packets[q->head];
  if (p->maybe) return;
  base = (int64_t)p->cycle;
  if (q->had_hs && (int64_t)q->last_hs_cycle > base) base = (int64_t)q->last_hs_cycle;
  ready = lead_latest(q->entry.eligible);
  item.direct = ready <= base;
  item.made = g_cycle;
  if (base > ready) ready = base;
  ready += ORDER_BASE_CYCLES + lookahead_cycles();
  item.key = ready - (int64_t)g_stall_cycles;
  item.ready = item.key;
  item.queue = qn;
  item.seq = q->seq;
  heap_push(&g_ready_heap[q->entry.cls], &item);
}

static void refresh_head(int qn) {
  form_entry(qn);
  schedule_order_check(qn);
}

/* INIT */
static void free_queue(queue_t *q) {
  free(q->bytes.events);
  free(q->late.events);
  free(q->records);
  free(q->clears);
  free(q->run_slots);
}

void cbtm_model_init(int num_queues, int num_groups, int num_classes, int num_descriptors,
                     uint64_t now_at_reset) {
  int i, k;
  if (g_queues) {
    for (i = 0; i < g_num_queues; i++) free_queue(&g_queues[i]);
  }
  free(g_queues);
  if (g_groups) {
    for (i = 0; i < g_num_groups; i++) free(g_groups[i].queued);
  }
  free(g_groups);
  free(g_packets);
  free(g_records);
  free(g_charge_heap.items);
  memset(&g_charge_heap, 0, sizeof g_charge_heap);
  g_group_order_checks = 0;
  g_status_checks = 0;
  g_last_activity_adj = 0;
  g_idle_errors = 0;
  free(g_reads);
  g_reads = NULL;
  g_n_reads = g_cap_reads = 0;
  for (i = 0; i < 16; i++) {
    free(g_ready_heap[i].items);
    free(g_due_heap[i].items);
    memset(&g_ready_heap[i], 0, sizeof(heap_t));
    memset(&g_due_heap[i], 0, sizeof(heap_t));
    g_class_masked_ever[i] = 0;
  }
  g_num_queues = num_queues;
  g_num_groups = num_groups;
  g_num_classes = num_classes;
  g_num_desc = num_descriptors;
  g_now_at_reset = now_at_reset & TIME_MASK;
  g_overhead = 0;
  g_release_lead = 160000;
  g_lookahead = 240000;
  g_lookahead_held = 240000;
  g_lookahead_held_until = 0;
  g_n_leads = 0;
  lead_era_add(0, g_release_lead);
  g_shared_limit = (uint64_t)num_descriptors;
  g_pause_map = 0;
  for (i = 0; i < 8; i++) g_pause_map |= (uint32_t)(i * num_classes / 8) << (3 * i);
  g_queues = calloc((size_t)num_queues, sizeof(queue_t));
  g_groups = calloc((size_t)num_groups, sizeof(group_t));

  /* Full buckets, as if idle forever */
  for (i = 0; i < num_queues; i++) {
    g_queues[i].head = g_queues[i].tail = -1;
    g_queues[i].act = make_contract(0, 0, 0, 0, 0, 0, 0);
    g_queues[i].s_point = MINUS_INF_FRAC;
    g_queues[i].e_stored = MINUS_INF;
  }
  for (i = 0; i < num_groups; i++) {
    g_groups[i].s_point = MINUS_INF_FRAC;
    g_groups[i].eligible = MINUS_INF;
    g_groups[i].clear_adj = INT64_MIN;
    for (k = 0; k < 8; k++) g_groups[i].bad_adj[k] = INT64_MIN;
    g_groups[i].bounce_adj = INT64_MIN;
  }

  g_packets = NULL;
  g_packet_cap = 0;
  g_packet_free = -1;
  g_records = NULL;
  g_n_records = g_cap_records = g_first_open = 0;
  g_wire_free = (i128)g_now_at_reset;
  g_presented_queue = -1;
  g_total_def = g_total_pres = g_total_hs = 0;
  g_last_hs_cycle = 0;
  g_had_hs = 0;
  g_total_maybe = 0;
  g_unpres_queues = 0;
  g_cycle = 0;
  g_stall_cycles = 0;
  g_late = 0;
  g_bound_errors = 0;
  g_counter_checks = 0;
  memset(g_rejects, 0, sizeof g_rejects);
  g_stop_ever = 0;
  g_commit_issued_valid = 0;
  cbtm_policer_reset(num_queues, num_groups);
  for (i = 0; i < num_groups; i++) cbtm_policer_group_contract(i, 0, 0, 0, 0, 0, (int64_t)g_now_at_reset);
}

/* REGISTERS */
static void lead_era_add(uint64_t cycle, uint64_t value) {
  if (g_n_leads == g_cap_leads) {
    g_cap_leads = g_cap_leads ? 2 * g_cap_leads : 16;
    g_leads = realloc(g_leads, sizeof(lead_era_t) * (size_t)g_cap_leads);
  }
  g_leads[g_n_leads].cycle = cycle;
  g_leads[g_n_leads].value = value;
  g_n_leads++;
}

/* Every entry still to be judged waits longer by cycles. A uniform shift
   keeps the heap order. */
static void ready_heaps_delay(int64_t cycles, int clear_direct) {
  int k, i;
  for (k = 0; k < 16; k++)
    for (i = 0; i < g_ready_heap[k].size; i++) {
      heap_item_t *it = &g_ready_heap[k].items[i];
      it->key += cycles;
      it->ready += cycles;
      if (clear_direct && it->made + FORMATION_CYCLES + GLOBAL_WRITE_CYCLES >= g_cycle) it->direct = 0;
    }
}

/* A lowered R delays the release of every entry beyond the largest now + R
   reached, and an entry formed around the write may go to the wheel after
   all. A raised R lets charges reach the limiter earlier. Either way every
   group is judged again under the new R. */
static void release_lead_write(uint64_t value, uint64_t cycle) {
  uint64_t old = g_release_lead;
  int i;
  g_release_lead = value;
  lead_era_add(cycle, value);
  if (value < old) {
    ready_heaps_delay((int64_t)((old - value + TICKS_PER_CYCLE - 1) / TICKS_PER_CYCLE) + GLOBAL_WRITE_CYCLES, 1);
  } else if (value > old) {
    int64_t earlier = (int64_t)((value - old) / TICKS_PER_CYCLE);
    for (i = 0; i < g_charge_heap.size; i++) g_charge_heap.items[i].key -= earlier;
    charge_advance(cycle);
  }
  for (i = 0; i < g_num_groups; i++) group_eval(i);
}

/* A raised lookahead lets picks book the wire further ahead of an entry
   still to be judged. After a lowering the earlier value holds until the
   wire booked under it has passed, and commands bounce for longer. */
static void lookahead_write(uint64_t value, uint64_t cycle) {
  uint64_t old = lookahead_in_force();
  int i;
  if (value > old) ready_heaps_delay((int64_t)((value - old + TICKS_PER_CYCLE - 1) / TICKS_PER_CYCLE), 0);
  if (value < old) {
    g_lookahead_held = old;
    g_lookahead_held_until = cycle + GLOBAL_WRITE_CYCLES + 1 + (old + TICKS_PER_CYCLE - 1) / TICKS_PER_CYCLE;
  }
  g_lookahead = value;
  if (value < old)
    for (i = 0; i < g_num_groups; i++) group_bounce_window(i);
}

void cbtm_model_set_global(int which, uint64_t value, uint64_t cycle) {
  g_cycle = cycle;
  switch (which) {
    case CBTM_MODEL_OVERHEAD: g_overhead = value & 0xFF; break;
    case CBTM_MODEL_RELEASE_LEAD: release_lead_write(value & 0xFFFFFFFFu, cycle); break;
    case CBTM_MODEL_LOOKAHEAD: lookahead_write(value & 0xFFFFFFFFu, cycle); break;
    case CBTM_MODEL_SHARED_LIMIT: g_shared_limit = value & 0x1FFFF; break;
    case CBTM_MODEL_PAUSE_MAP: g_pause_map = (uint32_t)value & 0xFFFFFF; break;
    default: model_error("unknown global register %d", which);
  }
}

static int interval_ok(uint64_t x) { return x >= MIN_INTERVAL && x <= MAX_INTERVAL; }

int cbtm_model_group_commit_refused(uint64_t sustain, uint64_t peak, uint32_t burst) {
  return peak > sustain || !interval_ok(sustain) || !interval_ok(peak) || burst > MAX_BURST;
}

int cbtm_model_queue_commit_refused(uint64_t sustain, uint64_t peak, uint32_t burst, uint32_t control,
                                    uint32_t limit) {
  int cls = (int)((control >> 4) & 7);
  int group = (int)((control >> 16) & 0x1FF);
  return cbtm_model_group_commit_refused(sustain, peak, burst) || cls >= g_num_classes ||
         group >= g_num_groups || limit > (uint32_t)g_num_desc;
}


void cbtm_model_queue_commit(int qn, uint64_t sustain, uint64_t peak, uint32_t burst, uint32_t control,
                             uint32_t limit, uint64_t cycle) {
  queue_t *q = &g_queues[qn];
  contract_t c = make_contract(sustain, peak, burst, (int)((control >> 4) & 7),
                               (int)((control >> 16) & 0x1FF), (int)(control & 1), limit);
  g_cycle = cycle;
  if (tracing())
    printf("TRACE %llu commit queue %d sustain %llx peak %llx burst %u control %x limit %u count %d\n",
           (unsigned long long)cycle, qn, (unsigned long long)sustain, (unsigned long long)peak, burst, control,
           limit, q->count);
  q->enable = c.enable;
  q->limit = limit;
  if (q->count == 0) {
    uint64_t lo = g_commit_issued_valid && g_commit_issued <= cycle ? g_commit_issued : cycle;
    if (q->pending) model_error("queue %d idle with a commit pending", qn);
    apply_queue_contract(qn, &c, cycle, lo, cycle);
    g_commit_issued_valid = 0;
    return;
  }

  /* An entry is out, so it keeps its own contract and the commit waits for
     its departure. */
  g_commit_issued_valid = 0;
  if (!q->pending) q->old_gen_presented = q->presented ? 1 : 0;
  if (q->undo_valid) {
    q->undo.pend = c;
    q->undo.pend_cycle = cycle;
  }
  q->pend = c;
  q->pend_cycle = cycle;
  q->pend_ambiguous = !q->presented && cycle <= q->last_event_cycle + FORMATION_CYCLES;
  q->pending = 1;
}

static void reconvert_group(group_t *g, const group_t *before, int last, uint64_t cycle) {
  int j;
  g->s_point = before->s_point;
  g->eligible = before->eligible;
  g->act = before->act;
  for (j = 0; j <= last; j++) {
    if (g->queued[j].contract.enable)
      convert_bucket(&g->s_point, &g->eligible, NULL, g->act.tau, &g->queued[j].contract, now_abs(cycle), 1);
    g->act = g->queued[j].contract;
  }
}

/* Apply the recorded commits up to index last, which the presented group
   generation shows applied. The apply cycle lies between the later of the
   write handshake and the group's last departure, and this presentation. It
   only matters when the debt limit clamps the bucket point, and then the
   first cycle whose E_g explains the stamp is taken. */
static void apply_group_commits(int gn, int last, uint64_t stamp, i128 floor, uint64_t cycle) {
  group_t *g = &g_groups[gn];
  group_t before = *g;
  uint64_t lo = g->queued[0].issued, c;
  int j;
  for (j = 0; j <= last; j++) apply_group_contract(gn, &g->queued[j], cycle);
  if (!g->act.enable || port_time(max_time(floor, g->eligible)) == stamp) return;
  if (g->had_dep && g->last_dep_cycle > lo) lo = g->last_dep_cycle;
  if (cycle - lo > (UINT64_C(1) << 20)) lo = cycle - (UINT64_C(1) << 20);
  for (c = lo; c < cycle; c++) {
    reconvert_group(g, &before, last, c);
    if (port_time(max_time(floor, g->eligible)) == stamp) {
      model_note("group %d: the commit matches the stamp when applied in cycle %llu", gn, (unsigned long long)c);
      return;
    }
  }
  reconvert_group(g, &before, last, cycle);
}

/* A command of the group presented since before cycle is still presented */
static int group_held(int gn, uint64_t cycle) {
  const queue_t *q;
  if (g_presented_queue < 0) return 0;
  q = &g_queues[g_presented_queue];
  return q->entry.group == gn && q->present_cycle <= cycle;
}

void cbtm_model_group_commit(int gn, uint64_t sustain, uint64_t peak, uint32_t burst, int enable,
                             uint64_t cycle) {
  group_t *g = &g_groups[gn];
  group_commit_t *gc;
  uint64_t issued = g_commit_issued_valid && g_commit_issued <= cycle ? g_commit_issued : cycle;
  int gen, i;
  g_cycle = cycle;
  g_commit_issued_valid = 0;

  /* A commit recorded while the last one is certainly still pending replaces
     it. Otherwise the earlier one is taken as applied in between. */
  if (g->n_queued > 0 && group_held(gn, g->queued[g->n_queued - 1].issued)) {
    gc = &g->queued[g->n_queued - 1];
    gen = gc->gen;
  } else {
    gen = ((g->n_queued ? g->queued[g->n_queued - 1].gen : g->gen) + 1) & 0xFF;
    if (g->n_queued == g->cap_queued) {
      g->cap_queued = g->cap_queued ? 2 * g->cap_queued : 4;
      g->queued = realloc(g->queued, sizeof(group_commit_t) * (size_t)g->cap_queued);
    }
    gc = &g->queued[g->n_queued++];
  }
  gc->contract = make_contract(sustain, peak, burst, 0, gn, enable, 0);
  gc->gen = gen;
  gc->issued = issued;
  gc->recorded = cycle;
  group_touch(gn, cycle);
  cbtm_policer_group_contract(gn, gen, sustain, peak, burst, enable, (int64_t)now_abs(issued));

  /* Entries still ahead of the limiter are charged under the new contract */
  for (i = 0; i < g_num_queues; i++) {
    queue_t *q = &g_queues[i];
    if (q->entry.valid && !q->presented && q->count > 0 && q->entry.group == gn) charge_update(i);
  }
}

/* GROUP_STATUS read with its address handshake in ar_cycle and data in
   r_cycle. A commit cannot be applied while a command of its group that was
   presented before the commit's write handshake is still presented. */
int cbtm_model_group_status_check(int gn, uint32_t value, uint64_t ar_cycle, uint64_t r_cycle) {
  group_t *g;
  int pending = (int)(value & 1);
  int gen = (int)((value >> 8) & 0xFF);
  int i, ok = 0;
  if (r_cycle > g_cycle) g_cycle = r_cycle;
  if (gn < 0 || gn >= g_num_groups || ar_cycle > r_cycle) {
    model_error("GROUP_STATUS check of group %d with cycles %llu and %llu cannot be made", gn,
                (unsigned long long)ar_cycle, (unsigned long long)r_cycle);
    return 0;
  }
  g = &g_groups[gn];
  g_status_checks++;
  if (value & ~UINT32_C(0xFF01)) {
    model_error("GROUP_STATUS of group %d reads %08x, unused bits set", gn, value);
    return 0;
  }
  for (i = 0; i < g->n_queued; i++)
    if (g->queued[i].recorded >= ar_cycle) {
      model_error("GROUP_STATUS of group %d read before the write response of its commit", gn);
      return 0;
    }
  if (g->n_queued == 0) {
    ok = !pending && gen == g->gen;
  } else if (group_held(gn, g->queued[0].issued)) {
    ok = pending && gen == g->gen;
  } else {
    for (i = 0; i <= g->n_queued && !ok; i++) ok = gen == ((g->gen + i) & 0xFF);
    if (ok && !pending && gen == g->queued[g->n_queued - 1].gen) {
      for (i = 0; i < g->n_queued; i++) apply_group_contract(gn, &g->queued[i], r_cycle);
      g->n_queued = 0;
    }
  }
  if (!ok)
    model_error("GROUP_STATUS of group %d reads pending %d generation %d, applied %d with %d commits recorded since%s",
                gn, pending, gen, g->gen, g->n_queued,
                g->n_queued && group_held(gn, g->queued[0].issued) ? " while a command of the group is presented" : "");
  return ok;
}

void cbtm_model_commit_issued(uint64_t cycle) {
  g_commit_issued = cycle;
  g_commit_issued_valid = 1;
}

int cbtm_model_queue_gen(int queue) { return g_queues[queue].gen; }
int cbtm_model_last_gen(int queue) { return g_queues[queue].gen; }

/* A full bucket has no stored eligible time, so now stands for it */
uint64_t cbtm_model_queue_eligible(int queue) {
  return port_time(max_time(g_queues[queue].e_stored, now_abs(g_cycle)));
}

/* CYCLE */
void cbtm_model_cycle(uint64_t cycle, int pause, int stop, int stalled) {
  int p, c;
  g_cycle = cycle;
  if (stalled) g_stall_cycles++;
  charge_advance(cycle);
  if (tracing() && (pause != g_trace_pause || stop != g_trace_stop))
    printf("TRACE %llu pause %02x stop %d\n", (unsigned long long)cycle, pause, stop);
  g_trace_pause = pause;
  g_trace_stop = stop;
  if (g_presented_queue < 0 && (cycle & 15) == 0 &&
      adjusted(cycle) - g_last_activity_adj > order_window() + 2 * MAX_FRAME_CYCLES)
    check_idle(cycle);
  for (p = 0; p < 8; p++) {
    if (pause & (1 << p)) {
      c = (int)((g_pause_map >> (3 * p)) & 7);
      g_class_masked_cycle[c] = cycle;
      g_class_masked_ever[c] = 1;
    }
  }
  if (stop) {
    g_stop_cycle = cycle;
    g_stop_ever = 1;
  }
}

/* ENQUEUE AND REJECT */
static record_t *new_record(void) {
  if (g_n_records == g_cap_records) {
    g_cap_records = g_cap_records ? 2 * g_cap_records : 65536;
    g_records = realloc(g_records, sizeof(record_t) * (size_t)g_cap_records);
  }
  memset(&g_records[g_n_records], 0, sizeof(record_t));
  return &g_records[g_n_records++];
}

static uint64_t unpresented(const queue_t *q) { return (uint64_t)q->count - (q->presented ? 1 : 0); }

static void count_unpresented(queue_t *q, int before) {
  int after = unpresented(q) > 0;
  if (before && !after) g_unpres_queues--;
  if (!before && after) g_unpres_queues++;
}

void cbtm_model_enqueue(uint32_t queue, uint32_t length, uint32_t handle, uint64_t cycle) {
  record_t *r = new_record();
  queue_t *q;
  int was_unpres, pk;
  uint64_t held, in_use, held_max, in_use_max, shared;
  g_cycle = cycle;
  if (tracing())
    printf("TRACE %llu enqueue queue %u len %u handle %08x\n", (unsigned long long)cycle, queue, length, handle);
  r->queue = queue;
  r->len = length;
  r->handle = handle;
  r->cycle = cycle;
  r->packet = -1;
  if (queue < (uint32_t)g_num_queues) {
    q = &g_queues[queue];
    if (q->n_records == q->cap_records) q->records = grow(q->records, &q->cap_records, sizeof(int64_t));
    q->records[q->n_records++] = g_n_records - 1;
  }
  if (queue >= (uint32_t)g_num_queues) {
    r->fixed_reason = CBTM_REJ_QUEUE;
    return;
  }
  q = &g_queues[queue];
  if (!q->enable) {
    r->fixed_reason = CBTM_REJ_DISABLED;
    return;
  }
  if (length < 64 || length > 9216) {
    r->fixed_reason = CBTM_REJ_LENGTH;
    return;
  }

  /* A descriptor counts until its dispatch handshake, and an enqueue in the
     cycle of that handshake still counts it. Departures of this cycle have
     been reported already, so they are added back. Only descriptors whose
     reject may still come leave the count uncertain. */
  held = q->n_def - q->n_hs + (q->had_hs && q->last_hs_cycle == cycle ? 1 : 0);
  in_use = g_total_def - g_total_hs + (g_had_hs && g_last_hs_cycle == cycle ? 1 : 0);
  held_max = held + (uint64_t)q->n_maybe;
  in_use_max = in_use + (uint64_t)g_total_maybe;
  shared = g_shared_limit < (uint64_t)g_num_desc ? g_shared_limit : (uint64_t)g_num_desc;
  r->limit = q->limit;
  r->shared = (uint32_t)shared;
  r->depth_can_fail = held_max >= q->limit;
  r->shared_can_fail = in_use_max >= shared;
  r->held_min = (int64_t)held;
  r->use_min = (int64_t)in_use;

  was_unpres = unpresented(q) > 0;
  pk = packet_alloc();
  g_packets[pk].handle = handle;
  g_packets[pk].len = (int)length;
  g_packets[pk].arrival = now_abs(cycle) + ARRIVAL_OFFSET;
  g_packets[pk].cycle = cycle;
  g_packets[pk].record = g_n_records - 1;
  g_packets[pk].maybe = r->depth_can_fail || r->shared_can_fail;
  r->packet = pk;
  if (g_packets[pk].maybe) {
    q->n_maybe++;
    g_total_maybe++;
  } else {
    q->n_def++;
    g_total_def++;
    r->status = 1;
  }
  if (q->tail < 0) {
    q->head = q->tail = pk;
  } else {
    g_packets[q->tail].next = pk;
    q->tail = pk;
  }
  q->count++;
  count_unpresented(q, was_unpres);
  if (q->count == 1) {
    q->last_event_cycle = cycle;
    refresh_head((int)queue);
  }
}

/* The held counts of the enqueue cycle, without the undecided descriptors
   ahead, are lower bounds. */
static int accept_allowed(const record_t *r, char *why, size_t why_len) {
  int64_t held_min = r->held_min, use_min = r->use_min;
  if (r->fixed_reason) {
    snprintf(why, why_len, "reason %d required", r->fixed_reason);
    return 0;
  }
  if (r->must_reject) {
    snprintf(why, why_len, "a later descriptor of the queue was dispatched");
    return 0;
  }
  if (r->depth_can_fail && held_min >= (int64_t)r->limit) {
    snprintf(why, why_len, "queue held at least %lld of limit %u", (long long)held_min, r->limit);
    return 0;
  }
  if (r->shared_can_fail && use_min >= (int64_t)r->shared) {
    snprintf(why, why_len, "at least %lld descriptors in use of %u", (long long)use_min, r->shared);
    return 0;
  }
  return 1;
}

static int reject_allowed(const record_t *r, int reason) {
  if (r->fixed_reason) return reason == r->fixed_reason;
  if (reason == CBTM_REJ_DEPTH) return r->depth_can_fail;
  if (reason == CBTM_REJ_SHARED) return r->shared_can_fail && r->held_min < (int64_t)r->limit;
  return 0;
}

static void unlink_packet(queue_t *q, int pk) {
  int prev = -1, i = q->head;
  while (i >= 0 && i != pk) {
    prev = i;
    i = g_packets[i].next;
  }
  if (i < 0) return;
  if (prev < 0)
    q->head = g_packets[i].next;
  else
    g_packets[prev].next = g_packets[i].next;
  if (q->tail == pk) q->tail = prev;
  q->count--;
}

static void resolve_accepted(int64_t idx) {
  record_t *r = &g_records[idx];
  char why[128];
  queue_t *q;
  packet_t *p;
  if (r->status != 0) return;
  r->status = 1;
  if (!accept_allowed(r, why, sizeof why)) {
    model_error("descriptor handle %08x queue %u accepted, but %s", r->handle, r->queue, why);
  }
  if (r->packet < 0) return;
  q = &g_queues[r->queue];
  p = &g_packets[r->packet];
  if (p->maybe) {
    p->maybe = 0;
    q->n_maybe--;
    g_total_maybe--;
    q->n_def++;
    g_total_def++;
    if (q->head == r->packet) schedule_order_check((int)r->queue);
  }
}

static void resolve_rejected(int64_t idx) {
  record_t *r = &g_records[idx];
  queue_t *q;
  int was_head, was_unpres;
  r->status = 2;
  if (r->packet < 0) return;
  q = &g_queues[r->queue];
  if (!g_packets[r->packet].maybe) {
    model_error("handle %08x of queue %u was counted as accepted", r->handle, r->queue);
    return;
  }
  if (q->presented && q->head == r->packet) {
    model_error("handle %08x of queue %u rejected after it was dispatched", r->handle, r->queue);
    return;
  }
  was_head = q->head == r->packet;
  was_unpres = unpresented(q) > 0;
  q->n_maybe--;
  g_total_maybe--;
  unlink_packet(q, r->packet);
  packet_release(r->packet);
  r->packet = -1;
  count_unpresented(q, was_unpres);
  if (was_head) refresh_head((int)r->queue);
}

static void advance_first_open(void) {
  while (g_first_open < g_n_records && g_records[g_first_open].status != 0) g_first_open++;
}

void cbtm_model_reject(uint64_t tdata, uint64_t cycle) {
  uint32_t queue = (uint32_t)(tdata & 0xFFFF);
  int reason = (int)((tdata >> 16) & 0xFF);
  int zero = (int)((tdata >> 24) & 0xFF);
  uint32_t handle = (uint32_t)(tdata >> 32);
  int64_t i;
  g_cycle = cycle;
  if (tracing())
    printf("TRACE %llu reject queue %u reason %d handle %08x\n", (unsigned long long)cycle, queue, reason, handle);
  if (reason >= 1 && reason <= 5) g_rejects[reason]++;
  if (zero) model_error("reject of handle %08x has bits [31:24] = %02x", handle, zero);
  advance_first_open();
  for (i = g_first_open; i < g_n_records; i++) {
    record_t *r = &g_records[i];
    if (r->status != 0) continue;
    if (r->handle == handle && r->queue == queue) {
      if (!reject_allowed(r, reason)) {
        if (r->fixed_reason)
          model_error("handle %08x queue %u rejected with reason %d, expected %d", handle, queue, reason,
                      r->fixed_reason);
        else
          model_error("handle %08x queue %u rejected with reason %d (depth %s, shared %s)", handle, queue,
                      reason, r->depth_can_fail ? "may fail" : "passes",
                      r->shared_can_fail ? "may fail" : "passes");
      }
      resolve_rejected(i);
      advance_first_open();
      return;
    }
    if (r->fixed_reason || r->must_reject) {
      model_error("reject of handle %08x queue %u arrived before the reject of handle %08x queue %u", handle,
                  queue, r->handle, r->queue);
      r->status = 2;
      continue;
    }
    resolve_accepted(i);
  }
  model_error("unexpected reject: handle %08x queue %u reason %d", handle, queue, reason);
}


/* SAME-QUEUE RUNS */
#define RUN_SPACING_TICKS 80000 /* 16 cycles */

static int64_t time_diff48(uint64_t x, uint64_t y) { return (int64_t)((x - y) << 16) >> 16; }

/* A run packet was linked behind the packet before it when that one was
   popped, which the ports show as an enqueue up to that one's presentation.
   A run starts only where the peak term of the packet before falls within
   16 cycles, but once started it takes every linked packet, so a packet
   behind a possible run packet may be one whatever that packet's length. */
static int may_be_run(const queue_t *q, const packet_t *p) {
  const run_slot_t *slot;
  if (!q->had_hs || p->cycle > q->present_cycle || !q->run_slots) return 0;
  if (q->run_prev) return 1;
  slot = &q->run_slots[q->n_hs % RUN_WINDOW];
  return ceil_ticks(slot->prod_peak) < RUN_SPACING_TICKS;
}

static void run_record_departure(int qn, i128 a) {
  queue_t *q = &g_queues[qn];
  const entry_t *e = &q->entry;
  run_slot_t *slot;
  if (!q->run_slots) q->run_slots = calloc(RUN_WINDOW, sizeof(run_slot_t));
  slot = &q->run_slots[(q->n_hs + 1) % RUN_WINDOW];
  slot->s_point = q->s_point;
  slot->e_stored = q->e_stored;
  slot->d_slack = q->d_slack;
  slot->prod_sustain = e->prod_sustain;
  slot->prod_peak = e->prod_peak;
  slot->tau = e->tau;
  slot->eligible = e->eligible;
  slot->own_eligible = a == e->eligible;
}

/* D^lo of the next packet: the recurrence from the state after the departure
   32 packets back, or after the departure at which the last commit applied,
   with every later packet departing at its own E and taking no arrival
   terms. exact is cleared only when one of those packets departed after its
   own E. A full bucket has no stored E, so the replay takes the packet's own. */
static i128 run_due_low(int qn, int *exact) {
  const queue_t *q = &g_queues[qn];
  const run_slot_t *slot;
  uint64_t last = q->n_hs, start = last >= RUN_WINDOW - 1 ? last - (RUN_WINDOW - 1) : 0, j;
  i128 s_point, e_stored, d_slack, slack;
  *exact = 1;
  if (q->commit_departures > start) start = q->commit_departures;
  if (start >= last || !q->run_slots) return 0;
  slot = &q->run_slots[(start + 1) % RUN_WINDOW];
  s_point = slot->s_point;
  e_stored = slot->e_stored;
  d_slack = slot->d_slack;
  for (j = start + 1; j <= last; j++) {
    i128 a;
    slot = &q->run_slots[j % RUN_WINDOW];
    a = is_minus_inf(s_point) ? slot->eligible : e_stored;
    if (!slot->own_eligible) *exact = 0;
    s_point = max_time(whole(a - slot->tau), s_point) + slot->prod_sustain;
    e_stored = max_time(a + ceil_ticks(slot->prod_peak), ceil_ticks(s_point));
    d_slack = min_time(ceil_ticks(slot->prod_sustain - slot->prod_peak), slot->tau);
  }
  slack = max_time(ceil_ticks(s_point) + (i128)q->act.tau - e_stored, d_slack);
  if (slack > (i128)HORIZON) slack = HORIZON;
  return e_stored + slack;
}

static int run_entry_matches(const entry_t *e, uint64_t eligible, uint64_t due, int exact, i128 due_low) {
  i128 seen;
  if (eligible != port_time(e->eligible)) return 0;
  if (exact) return due == port_time(e->due);
  seen = e->due + time_diff48(due, port_time(e->due));
  return seen >= due_low && seen <= e->due;
}

/* The commit applied at the departure before is taken back to pending when
   the next packet still carries the old generation, because it was picked
   before the commit was offered and the commit waits behind it. */
static void run_save_undo(queue_t *q) {
  q->undo.act = q->act;
  q->undo.gen = q->gen;
  q->undo.s_point = q->s_point;
  q->undo.e_stored = q->e_stored;
  q->undo.d_slack = q->d_slack;
  q->undo.commit_departures = q->commit_departures;
  q->undo.pend = q->pend;
  q->undo.pend_cycle = q->pend_cycle;
  q->undo_valid = 1;
}

static void run_generation(int qn, int gen, uint32_t handle, const packet_t *p) {
  queue_t *q = &g_queues[qn];
  if (q->undo_valid && gen == q->undo.gen && gen != q->gen) {
    q->act = q->undo.act;
    q->gen = q->undo.gen;
    q->s_point = q->undo.s_point;
    q->e_stored = q->undo.e_stored;
    q->d_slack = q->undo.d_slack;
    q->commit_departures = q->undo.commit_departures;
    q->pend = q->undo.pend;
    q->pend_cycle = q->undo.pend_cycle;
    q->pend_ambiguous = 0;
    q->pending = 1;
    q->clamp_open = 0;
  }
  q->undo_valid = 0;
  if (!q->pending || gen != q->gen) return;
  q->old_gen_presented++;
  if (q->old_gen_presented > RUN_OLD_GEN_LIMIT)
    model_error("queue %d handle %08x: packet %d under the old generation %d after the commit's write response in cycle %llu, at most %d allowed",
                qn, handle, q->old_gen_presented, gen, (unsigned long long)q->pend_cycle, RUN_OLD_GEN_LIMIT);
  if (p->cycle > q->pend_cycle)
    model_error("queue %d handle %08x: enqueued in cycle %llu after the commit's write response in cycle %llu, but presented under the old generation %d",
                qn, handle, (unsigned long long)p->cycle, (unsigned long long)q->pend_cycle, gen);
}

/* ORDER CHECKS */
static int class_masked_recently(int c, uint64_t cycle, uint64_t window) {
  if (g_stop_ever && g_stop_cycle + window >= cycle) return 1;
  return g_class_masked_ever[c] && g_class_masked_cycle[c] + window >= cycle;
}

/* An entry of a group that can limit is judged only once the group has let
   every entry through for an order window, with no commit pending or recent.
   Past 2^46 ticks in a heap the due-date order is not kept. */
static int group_open(int gn, int cls, int64_t adj) {
  const group_t *g = &g_groups[gn];
  int64_t window = order_window();
  /* A commit that disables a group sends its parked entries to their heaps,
     so the order window after a commit holds for a disabled group too. */
  if (g->n_queued > 0 || g->clear_adj > adj) return 0;
  if (!group_may_limit(g)) return 1;
  if (g->bad_adj[cls] == BAD_FOREVER || g->bad_adj[cls] + window >= adj) return 0;
  return g->bounce_adj + window < adj;
}

static int judgeable(const heap_item_t *it, uint64_t cycle) {
  const queue_t *q = &g_queues[it->queue];
  int64_t adj = adjusted(cycle);
  if ((i128)(adj - it->ready) * TICKS_PER_CYCLE > (i128)HEAP_WAIT_LIMIT) return 0;
  if (q->entry.group >= g_num_groups) return 1;
  return group_open(q->entry.group, q->entry.cls, adj);
}

/* A parked list leaves in the order it entered, and a returned entry keeps
   its due date and tie order. So an entry of the same group and class that
   reached the limiter before the presented one could, with an earlier or
   equal due date, sits in the heap by the time the presented one is picked,
   unless it bounced or its group changed since. Only an entry whose E - R
   had passed by its enqueue and its queue's last handshake is known to have
   arrived, because it went to the limiter directly. The queue wheel may
   release an entry any time after E - R, and at high load it lags by
   hundreds of cycles. */
static int same_list_judgeable(const heap_item_t *it, int group, int64_t earliest, uint64_t cycle) {
  const queue_t *q = &g_queues[it->queue];
  const group_t *g;
  int64_t adj = adjusted(cycle);
  int64_t earliest_adj = earliest - (int64_t)g_stall_cycles;
  if (q->entry.group != group || group >= g_num_groups || !it->direct) return 0;
  if ((i128)(adj - it->ready) * TICKS_PER_CYCLE > (i128)HEAP_WAIT_LIMIT) return 0;
  if (it->ready >= earliest_adj) return 0;
  g = &g_groups[group];
  if (g->n_queued > 0 || g->clear_adj > earliest_adj) return 0;
  return g->bounce_adj + order_window() < earliest_adj;
}

/* Earliest cycle in which the presented entry can have joined its heap */
static int64_t earliest_insert(const queue_t *q, const packet_t *p) {
  int64_t earliest = lead_earliest(q->entry.eligible - 2 * FINE_SLOT);
  if ((int64_t)p->cycle > earliest) earliest = (int64_t)p->cycle;
  if (q->had_hs && (int64_t)q->last_hs_cycle > earliest) earliest = (int64_t)q->last_hs_cycle;
  return earliest;
}

/* Group state of a passed-over entry, for the error report */
static void note_group(int qn, uint64_t cycle) {
  const queue_t *q = &g_queues[qn];
  const group_t *g;
  i128 charges = 0;
  int c;
  if (q->entry.group >= g_num_groups) return;
  g = &g_groups[q->entry.group];
  if (!g->act.enable) return;
  for (c = 0; c <= q->entry.cls && c < g_num_classes; c++) charges += g->charges[c];
  model_note("queue %d: group %d E_g is %lld ticks from now, charges of classes 0 to %d %lld ticks, open from cycle %lld, ready since cycle %lld",
             qn, q->entry.group, (long long)(g->eligible - now_abs(cycle)), q->entry.cls, (long long)charges,
             (long long)(g->bad_adj[q->entry.cls] + order_window() + (int64_t)g_stall_cycles),
             (long long)cycle_at(q->entry.eligible - (i128)g_release_lead));
}

/* A run packet competes with the heap roots by class and due date, a heap
   entry wins a tie, and two run packets of one class may tie in any order.
   The due date of a waiting entry is its recurrence D, never below the
   D^r it may report, so an earlier one still proves a wrong order. */
static void check_order(int qn, int cls, int group, i128 due, int64_t earliest, int run, uint64_t cycle) {
  int64_t threshold = adjusted(cycle);
  uint64_t window = (uint64_t)order_window();
  static heap_item_t *held;
  static int held_cap;
  int k;
  g_order_checks++;
  if (group < g_num_groups && group_may_limit(&g_groups[group])) g_group_order_checks++;
  for (k = 0; k <= cls && k < g_num_classes; k++) {
    heap_item_t *top;
    int n_held = 0, i;
    while ((top = heap_top_live(&g_ready_heap[k])) != NULL && top->key < threshold) {
      heap_item_t item = *top;
      heap_pop(&g_ready_heap[k]);
      item.key = (int64_t)g_queues[item.queue].entry.due;
      heap_push(&g_due_heap[k], &item);
    }
    if (class_masked_recently(k, cycle, window)) continue;

    /* Walk past entries that may legally wait, and return them afterwards.
       The walk stops after ORDER_WALK_LIMIT of them to bound the run time,
       so an entry behind that many is not judged in this check. */
    while (n_held < ORDER_WALK_LIMIT && (top = heap_top_live(&g_due_heap[k])) != NULL) {
      const queue_t *other = &g_queues[top->queue];
      if (top->queue == qn) {
        heap_pop(&g_due_heap[k]);
        continue;
      }
      if (k == cls && (i128)top->key > due) break;
      if (k == cls && !run && !judgeable(top, cycle) && same_list_judgeable(top, group, earliest, cycle)) {
        if ((i128)top->key < due)
          model_error("group list: queue %d of group %d with due %012llx presented while queue %d of the same group and class with due %012llx reached the limiter first",
                      qn, group, (unsigned long long)port_time(due), top->queue,
                      (unsigned long long)port_time(other->entry.due));
        else
          model_error("group list: queue %d of group %d presented ahead of queue %d of the same group and class with the same due %012llx, which reached the limiter first",
                      qn, group, top->queue, (unsigned long long)port_time(due));
        model_note("queue %d reached the limiter by cycle %lld, queue %d not before cycle %lld, bounces possible until cycle %lld",
                   top->queue, (long long)(top->ready + (int64_t)g_stall_cycles), qn, (long long)earliest,
                   (long long)(g_groups[group].bounce_adj + (int64_t)g_stall_cycles));
        heap_pop(&g_due_heap[k]);
        continue;
      }
      if (judgeable(top, cycle)) {
        if (k < cls) {
          model_error("priority: queue %d of class %d presented while queue %d of class %d had been ready for too long",
                      qn, cls, top->queue, k);
          note_group(top->queue, cycle);
          heap_pop(&g_due_heap[k]);
          continue;
        }
        if ((i128)top->key < due) {
          model_error("EDD: queue %d with due %012llx presented while queue %d with due %012llx had been ready for too long",
                      qn, (unsigned long long)port_time(due), top->queue,
                      (unsigned long long)port_time(other->entry.due));
          note_group(top->queue, cycle);
          heap_pop(&g_due_heap[k]);
          continue;
        }
        if (top->ready + (int64_t)g_stall_cycles < earliest &&
            !(run && other->count > 0 && may_be_run(other, &g_packets[other->head]))) {
          model_error("FIFO: queue %d presented ahead of queue %d with the same due %012llx, which joined its heap first",
                      qn, top->queue, (unsigned long long)port_time(due));
          heap_pop(&g_due_heap[k]);
          continue;
        }
      }
      if (n_held == held_cap) {
        held_cap = held_cap ? 2 * held_cap : 64;
        held = realloc(held, sizeof(heap_item_t) * (size_t)held_cap);
      }
      held[n_held++] = *top;
      heap_pop(&g_due_heap[k]);
    }
    for (i = 0; i < n_held; i++) heap_push(&g_due_heap[k], &held[i]);
  }
}

/* An entry that the order check would judge must not wait while nothing is
   presented for an order window plus two maximum frames, which covers a
   wire booked up to the lookahead by the last pick. */
static void check_idle(uint64_t cycle) {
  int64_t threshold = adjusted(cycle);
  uint64_t window = (uint64_t)order_window();
  int k;
  for (k = 0; k < g_num_classes; k++) {
    heap_item_t *top;
    heap_item_t held[ORDER_WALK_LIMIT];
    int n_held = 0, i, found = -1;
    while ((top = heap_top_live(&g_ready_heap[k])) != NULL && top->key < threshold) {
      heap_item_t item = *top;
      heap_pop(&g_ready_heap[k]);
      item.key = (int64_t)g_queues[item.queue].entry.due;
      heap_push(&g_due_heap[k], &item);
    }
    if (class_masked_recently(k, cycle, window)) continue;
    while (n_held < ORDER_WALK_LIMIT && (top = heap_top_live(&g_due_heap[k])) != NULL) {
      if (judgeable(top, cycle)) {
        found = top->queue;
        break;
      }
      held[n_held++] = *top;
      heap_pop(&g_due_heap[k]);
    }
    for (i = 0; i < n_held; i++) heap_push(&g_due_heap[k], &held[i]);
    if (found >= 0) {
      g_idle_errors++;
      model_error("wait: queue %d of class %d is eligible, but nothing was presented for %lld cycles", found, k,
                  (long long)(threshold - g_last_activity_adj));
      note_group(found, cycle);
      g_last_activity_adj = threshold;
      return;
    }
  }
}

/* COUNTERS */
static void count_add(count_log_t *log, uint64_t cycle, uint64_t amount) {
  uint64_t total = log->size ? log->events[log->size - 1].total : 0;
  if (log->size == log->cap) log->events = grow(log->events, &log->cap, sizeof(count_event_t));
  log->events[log->size].cycle = cycle;
  log->events[log->size].total = total + amount;
  log->size++;
}

/* Sum of the events in cycles up to and including cycle */
static uint64_t count_upto(const count_log_t *log, int64_t cycle) {
  int64_t lo = 0, hi = log->size;
  if (cycle < 0) return 0;
  while (lo < hi) {
    int64_t mid = (lo + hi) / 2;
    if (log->events[mid].cycle <= (uint64_t)cycle) lo = mid + 1;
    else hi = mid;
  }
  return lo ? log->events[lo - 1].total : 0;
}

static int record_is_drop(const record_t *r, int possible) {
  if (r->status == 2) return 1;
  if (r->status == 1) return 0;
  if (r->fixed_reason || r->must_reject) return 1;
  return possible && r->packet >= 0 && g_packets[r->packet].maybe;
}

/* Drops whose enqueue handshake lies in cycles after lo and up to hi */
static uint64_t drops_between(const queue_t *q, int64_t lo, int64_t hi, int possible) {
  int64_t i;
  uint64_t n = 0;
  for (i = 0; i < q->n_records; i++) {
    const record_t *r = &g_records[q->records[i]];
    if ((int64_t)r->cycle <= lo) continue;
    if ((int64_t)r->cycle > hi) break;
    n += (uint64_t)record_is_drop(r, possible);
  }
  return n;
}

static uint64_t events_between(const queue_t *q, int which, int64_t lo, int64_t hi, int possible) {
  if (hi <= lo) return 0;
  if (which == COUNTER_DROPS) return drops_between(q, lo, hi, possible);
  if (which == COUNTER_LATE) return count_upto(&q->late, hi) - count_upto(&q->late, lo);
  return count_upto(&q->bytes, hi) - count_upto(&q->bytes, lo);
}

/* Interval of values allowed for a read, widened over every placement of
   the clears that may touch it */
static void counter_bounds(const queue_t *q, int which, uint64_t addr_cycle, uint64_t data_cycle, int exact,
                           uint64_t *low, uint64_t *high) {
  int64_t cut = -1, base = -1;
  int64_t sure = (int64_t)addr_cycle - COUNTER_READ_DELAY;
  int i;
  for (i = 0; i < q->n_clears; i++) {
    const clear_t *c = &q->clears[i];
    int64_t latest = (int64_t)(c->response < data_cycle ? c->response : data_cycle);
    if (c->first > data_cycle) continue;
    if (latest > cut) cut = latest;
    /* Events up to the read delay before the clear may still be counted
       after it */
    if (c->response < addr_cycle && (int64_t)c->first - 1 - COUNTER_READ_DELAY > base)
      base = (int64_t)c->first - 1 - COUNTER_READ_DELAY;
  }
  *low = events_between(q, which, cut, sure, 0);
  *high = events_between(q, which, base, (int64_t)data_cycle, !exact);
}

static int counter_in_bounds(int which, uint64_t value, uint64_t low, uint64_t high) {
  uint64_t mask = which == COUNTER_BYTES ? UINT64_MAX : UINT64_C(0xFFFFFFFF);
  return ((value - low) & mask) <= ((high - low) & mask);
}

static const char *counter_name(int which) {
  return which == COUNTER_BYTES ? "bytes" : which == COUNTER_DROPS ? "drops" : "late";
}

int cbtm_model_counter_check(int queue, int which, uint64_t value, uint64_t addr_cycle, uint64_t data_cycle) {
  uint64_t low, high;
  if (queue < 0 || queue >= g_num_queues || which < 0 || which > 2 || addr_cycle > data_cycle) {
    model_error("counter check of queue %d counter %d with cycles %llu and %llu cannot be made", queue, which,
                (unsigned long long)addr_cycle, (unsigned long long)data_cycle);
    return 0;
  }
  g_counter_checks++;
  counter_bounds(&g_queues[queue], which, addr_cycle, data_cycle, 0, &low, &high);
  if (!counter_in_bounds(which, value, low, high)) {
    model_error("queue %d %s counter read %llu, allowed %llu to %llu (read address cycle %llu, data cycle %llu)",
                queue, counter_name(which), (unsigned long long)value, (unsigned long long)low,
                (unsigned long long)high, (unsigned long long)addr_cycle, (unsigned long long)data_cycle);
    return 0;
  }

  /* Drops still undecided are checked again once every reject is known */
  if (which == COUNTER_DROPS) {
    counter_read_t *r;
    if (g_n_reads == g_cap_reads) g_reads = grow(g_reads, &g_cap_reads, sizeof(counter_read_t));
    r = &g_reads[g_n_reads++];
    r->queue = queue;
    r->which = which;
    r->value = value;
    r->addr_cycle = addr_cycle;
    r->data_cycle = data_cycle;
  }
  return 1;
}

void cbtm_model_counter_clear(int queue, uint64_t first_cycle, uint64_t response_cycle) {
  queue_t *q;
  int64_t cap;
  if (queue < 0 || queue >= g_num_queues) {
    model_error("counter clear of queue %d out of range", queue);
    return;
  }
  q = &g_queues[queue];
  if (q->n_clears == q->cap_clears) {
    cap = q->cap_clears;
    q->clears = grow(q->clears, &cap, sizeof(clear_t));
    q->cap_clears = (int)cap;
  }
  q->clears[q->n_clears].first = first_cycle;
  q->clears[q->n_clears].response = response_cycle;
  q->n_clears++;
}

uint64_t cbtm_model_counter_expected(int queue, int which) {
  const queue_t *q;
  int64_t cut = -1;
  int i;
  if (queue < 0 || queue >= g_num_queues || which < 0 || which > 2) return 0;
  q = &g_queues[queue];
  for (i = 0; i < q->n_clears; i++)
    if ((int64_t)q->clears[i].response > cut) cut = (int64_t)q->clears[i].response;
  return events_between(q, which, cut, INT64_MAX, 0);
}

static void recheck_counter_reads(void) {
  int64_t i;
  for (i = 0; i < g_n_reads; i++) {
    const counter_read_t *r = &g_reads[i];
    uint64_t low, high;
    counter_bounds(&g_queues[r->queue], r->which, r->addr_cycle, r->data_cycle, 1, &low, &high);
    if (!counter_in_bounds(r->which, r->value, low, high))
      model_error("queue %d %s counter read %llu in cycle %llu, allowed %llu to %llu once every reject is known",
                  r->queue, counter_name(r->which), (unsigned long long)r->value,
                  (unsigned long long)r->data_cycle, (unsigned long long)low, (unsigned long long)high);
  }
  g_n_reads = 0;
}

/* DISPATCH */
static int find_handle_in_queue(const queue_t *q, uint32_t handle) {
  int i;
  for (i = q->head; i >= 0; i = g_packets[i].next)
    if (g_packets[i].handle == handle) return i;
  return -1;
}


void cbtm_model_present(uint64_t data_lo, uint64_t data_hi, uint64_t user_lo, uint64_t user_hi,
                        uint64_t cycle) {
  uint32_t handle = (uint32_t)data_lo;
  int len = (int)((data_lo >> 32) & 0xFFFF);
  int qn = (int)(data_lo >> 48);
  int cls = (int)(data_hi & 0xF);
  uint64_t zero = (data_hi >> 4) & 0xFFF;
  uint64_t stamp = (data_hi >> 16) & TIME_MASK;
  uint64_t eligible = user_lo & TIME_MASK;
  uint64_t due = ((user_lo >> 48) | (user_hi << 16)) & TIME_MASK;
  int gen = (int)((user_hi >> 32) & 0xFF);
  int group_gen = (int)((user_hi >> 40) & 0xFF);
  int group = (int)(user_hi >> 48);
  i128 now = now_abs(cycle);
  queue_t *q;
  group_t *g;
  entry_t *e;
  int pk, was_unpres, linked, run, due_exact;
  int64_t earliest;
  i128 expect_stamp, formed, seen_eligible, due_low, due_reported;

  g_cycle = cycle;
  if (tracing())
    printf("TRACE %llu present queue %d handle %08x len %d class %d stamp %012llx E %012llx D %012llx gen %d group %d/%d\n",
           (unsigned long long)cycle, qn, handle, len, cls, (unsigned long long)stamp, (unsigned long long)eligible,
           (unsigned long long)due, gen, group, group_gen);
  if (g_presented_queue >= 0) model_error("command of queue %d presented while queue %d is presented", qn,
                                          g_presented_queue);
  if (zero) model_error("command of queue %d has TDATA[79:68] = %03llx", qn, (unsigned long long)zero);
  if (qn >= g_num_queues) {
    model_error("command for queue %d out of range", qn);
    return;
  }
  q = &g_queues[qn];
  if (q->presented || q->count == 0) {
    model_error("command handle %08x for queue %d, which has %s", handle, qn,
                q->presented ? "a command in flight" : "no descriptor");
    return;
  }

  /* Identify the head, settling undecided descriptors ahead of it */
  pk = find_handle_in_queue(q, handle);
  if (pk < 0) {
    model_error("command handle %08x is not a descriptor of queue %d (duplicate or unknown)", handle, qn);
    return;
  }
  while (q->head != pk) {
    packet_t *skipped = &g_packets[q->head];
    if (!skipped->maybe) {
      model_error("order: queue %d sent handle %08x ahead of handle %08x", qn, handle, skipped->handle);
      return;
    }
    resolve_rejected(skipped->record);
    model_note("handle %08x of queue %d skipped, its reject is still due", g_records[skipped->record].handle,
               qn);
    g_records[skipped->record].status = 0;
    g_records[skipped->record].must_reject = 1;
  }
  if (g_packets[pk].maybe) resolve_accepted(g_packets[pk].record);

  run_generation(qn, gen, handle, &g_packets[pk]);

  /* An ambiguous pending commit is resolved by the generation */
  if (q->pending && q->pend_ambiguous && gen == ((q->gen + 1) & 0xFF) && gen != q->gen) {
    apply_queue_contract(qn, &q->pend, q->pend_cycle, q->pend_cycle, UINT64_MAX);
    q->pending = 0;
  }
  form_entry(qn);
  e = &q->entry;
  if (q->clamp_open && (eligible != port_time(e->eligible) || due != port_time(e->due)))
    resolve_clamp(qn, eligible, due, cycle);
  q->clamp_open = 0;

  /* The pop of the previous packet happens at its pick, before its
     presentation, so a packet enqueued up to that presentation may have been
     linked behind it. A run packet reports a due date from D^lo to D. */
  linked = q->had_hs && g_packets[pk].cycle <= q->present_cycle;
  run = may_be_run(q, &g_packets[pk]);
  q->run_prev = run;
  due_low = run_due_low(qn, &due_exact);
  if (!run) due_exact = 1;
  if (!run_entry_matches(e, eligible, due, due_exact, due_low) && linked) {
    entry_t with_arrival = *e;
    form_entry_with(qn, 0);
    if (!run_entry_matches(e, eligible, due, due_exact, due_low)) *e = with_arrival;
  }

  /* Entry fields */
  if (len != g_packets[pk].len)
    model_error("queue %d handle %08x: length %d, expected %d", qn, handle, len, g_packets[pk].len);
  if (cls != e->cls) model_error("queue %d handle %08x: class %d, expected %d", qn, handle, cls, e->cls);
  if (group != e->group) model_error("queue %d handle %08x: group %d, expected %d", qn, handle, group, e->group);
  if (gen != e->gen) model_error("queue %d handle %08x: generation %d, expected %d", qn, handle, gen, e->gen);
  if (eligible != port_time(e->eligible))
    model_error("queue %d handle %08x: E %012llx, expected %012llx", qn, handle, (unsigned long long)eligible,
                (unsigned long long)port_time(e->eligible));
  due_reported = e->due;
  if (due_exact && due != port_time(e->due))
    model_error("queue %d handle %08x: D %012llx, expected %012llx", qn, handle, (unsigned long long)due,
                (unsigned long long)port_time(e->due));
  if (!due_exact) {
    i128 seen = e->due + time_diff48(due, port_time(e->due));
    if (seen < due_low || seen > e->due)
      model_error("queue %d handle %08x: run due date %012llx outside D^lo %012llx to D %012llx", qn, handle,
                  (unsigned long long)due, (unsigned long long)port_time(due_low),
                  (unsigned long long)port_time(e->due));
    else
      due_reported = seen;
  }

  /* 2 L bound from formation */
  seen_eligible = eligible == port_time(e->eligible) ? e->eligible : unwrap(eligible, cycle);
  formed = now_abs(g_packets[pk].cycle);
  if (q->had_hs) formed = max_time(formed, now_abs(q->last_hs_cycle));
  formed += (i128)BOUND_ALLOWANCE_CYCLES * TICKS_PER_CYCLE;
  if (seen_eligible - formed > 2 * e->debt) {
    g_bound_errors++;
    model_error("queue %d handle %08x: E %012llx lies %lld ticks after formation, beyond 2 L = %lld", qn, handle,
                (unsigned long long)eligible, (long long)(seen_eligible - formed), (long long)(2 * e->debt));
  }

  /* Group generation and eligible time */
  expect_stamp = max_time(now, g_wire_free);
  if (e->group < g_num_groups) {
    int i, found = group_gen == g_groups[e->group].gen;
    g = &g_groups[e->group];
    for (i = 0; !found && i < g->n_queued; i++) {
      if (g->queued[i].gen == group_gen) {
        apply_group_commits(e->group, i, stamp, max_time(max_time(now, g_wire_free), e->eligible), cycle);
        memmove(g->queued, g->queued + i + 1, sizeof(group_commit_t) * (size_t)(g->n_queued - i - 1));
        g->n_queued -= i + 1;
        found = 1;
      }
    }
    if (!found)
      model_error("queue %d handle %08x: group %d generation %d, applied %d", qn, handle, e->group, group_gen,
                  g->gen);
    if (g->act.enable) expect_stamp = max_time(expect_stamp, g->eligible);
  }
  expect_stamp = max_time(expect_stamp, e->eligible);
  if (stamp != port_time(expect_stamp))
    model_error("queue %d handle %08x: stamp %012llx, expected %012llx", qn, handle, (unsigned long long)stamp,
                (unsigned long long)port_time(expect_stamp));

  was_unpres = unpresented(q) > 0;
  q->presented = 1;
  q->stamp = unwrap(stamp, cycle);
  q->present_cycle = cycle;
  q->n_pres++;
  g_total_pres++;
  count_unpresented(q, was_unpres);
  earliest = earliest_insert(q, &g_packets[pk]);
  q->seq++;
  g_presented_queue = qn;
  g_last_activity_adj = adjusted(cycle);
  check_order(qn, cls, e->group, due_reported, earliest, run, cycle);
}

void cbtm_model_departure(int qn, uint64_t dep_time, uint64_t cycle) {
  i128 now = now_abs(cycle);
  queue_t *q;
  entry_t *e;
  group_t *g = NULL;
  i128 a, expected, threshold;
  int pk, verdict;

  g_cycle = cycle;
  if (tracing())
    printf("TRACE %llu departure queue %d at %012llx\n", (unsigned long long)cycle, qn, (unsigned long long)dep_time);
  if (g_presented_queue < 0 || qn != g_presented_queue) {
    model_error("departure of queue %d without its command presented", qn);
    return;
  }
  q = &g_queues[qn];
  e = &q->entry;
  expected = max_time(q->stamp, now);
  if (dep_time != port_time(expected))
    model_error("queue %d: dep_time %012llx, expected max(p, now) = %012llx", qn, (unsigned long long)dep_time,
                (unsigned long long)port_time(expected));
  a = unwrap(dep_time, cycle);
  if (a < g_wire_free)
    model_error("queue %d departs at %012llx before the wire is free at %012llx", qn, (unsigned long long)dep_time,
                (unsigned long long)port_time(g_wire_free));
  g_wire_free = a + (i128)64 * e->wire;
  g_wire_bytes += (uint64_t)e->wire;
  count_add(&q->bytes, cycle, (uint64_t)e->wire);

  /* Lateness against the stored bucket point before the update */
  threshold = max_time(ceil_ticks(q->s_point) + e->tau, e->eligible) + (i128)64 * (MAX_FRAME_WIRE + (int)g_overhead);
  if (a > threshold) {
    g_late++;
    count_add(&q->late, cycle, 1);
    if (g_late <= 10) model_note("queue %d departure at %012llx is late", qn, (unsigned long long)dep_time);
  }

  /* Queue recurrence */
  run_record_departure(qn, a);
  q->charged_debt = e->own_debt;
  q->s_point = max_time(whole(a - e->tau), q->s_point) + e->prod_sustain;
  q->e_stored = max_time(a + ceil_ticks(e->prod_peak), ceil_ticks(q->s_point));
  q->d_slack = min_time(ceil_ticks(e->prod_sustain - e->prod_peak), e->tau);

  /* Group recurrence under the contract in force at presentation */
  charge_drop(qn, 0);
  if (e->group < g_num_groups) g = &g_groups[e->group];
  if (g && g->act.enable) {
    g->s_point = max_time(whole(a - (i128)g->act.tau), g->s_point) + (i128)e->wire * g->act.sustain;
    g->eligible = max_time(a + ceil_ticks((i128)e->wire * g->act.peak), ceil_ticks(g->s_point));
    group_bounce_window(e->group);
  }
  if (g) {
    group_eval(e->group);
    g->last_dep_cycle = cycle;
    g->had_dep = 1;
  }

  verdict = cbtm_policer_departure(qn, e->group, e->gen, g ? g->gen : 0, (int64_t)a, e->wire);
  if (verdict != CBTM_POLICER_OK)
    model_error("policer: queue %d group %d departure at %012llx violates its contract (code %d)", qn, e->group,
                (unsigned long long)dep_time, verdict);

  /* Retire the packet */
  pk = q->head;
  q->head = g_packets[pk].next;
  if (q->head < 0) q->tail = -1;
  q->count--;
  packet_release(pk);
  q->presented = 0;
  q->n_hs++;
  g_total_hs++;
  g_had_hs = 1;
  g_last_hs_cycle = cycle;
  q->had_hs = 1;
  q->last_hs_cycle = cycle;
  q->last_event_cycle = cycle;
  g_presented_queue = -1;
  g_departures++;
  g_last_activity_adj = adjusted(cycle);

  /* A pending commit shapes the next entry only */
  q->clamp_open = 0;
  if (q->pending) {
    run_save_undo(q);
    apply_queue_contract(qn, &q->pend, cycle, cycle, UINT64_MAX);
    q->pending = 0;
  }
  e->valid = 0;
  refresh_head(qn);
}

void cbtm_model_final(uint64_t cycle) {
  int i;
  int64_t r;
  g_cycle = cycle;
  if (g_presented_queue >= 0) model_error("queue %d still has a command presented", g_presented_queue);
  for (r = g_first_open; r < g_n_records; r++) {
    if (g_records[r].status != 0) continue;
    if (g_records[r].fixed_reason || g_records[r].must_reject)
      model_error("no reject seen for handle %08x queue %u", g_records[r].handle, g_records[r].queue);
  }
  for (i = 0; i < g_num_queues; i++) {
    queue_t *q = &g_queues[i];
    if (q->count > 0) {
      int pk = q->head;
      model_error("queue %d still holds %d descriptors, first handle %08x%s, its entry E %012llx is %lld cycles from now",
                  i, q->count, g_packets[pk].handle, g_packets[pk].maybe ? " (possibly rejected, no reject seen)" : "",
                  (unsigned long long)port_time(q->entry.eligible),
                  (long long)((q->entry.eligible - now_abs(cycle)) / TICKS_PER_CYCLE));
    }
  }
  recheck_counter_reads();
}

/* RESULTS */
uint64_t cbtm_model_errors(void) { return g_errors; }
uint64_t cbtm_model_departures(void) { return g_departures; }
uint64_t cbtm_model_rejects(int reason) { return reason >= 0 && reason < 8 ? g_rejects[reason] : 0; }
uint64_t cbtm_model_late(void) { return g_late; }
uint64_t cbtm_model_order_checks(void) { return g_order_checks; }
uint64_t cbtm_model_wire_bytes(void) { return g_wire_bytes; }
uint64_t cbtm_model_bound_errors(void) { return g_bound_errors; }
uint64_t cbtm_model_counter_checks(void) { return g_counter_checks; }
uint64_t cbtm_model_group_order_checks(void) { return g_group_order_checks; }
uint64_t cbtm_model_group_status_checks(void) { return g_status_checks; }
uint64_t cbtm_model_idle_errors(void) { return g_idle_errors; }
void cbtm_model_quiet(int quiet) { g_quiet = quiet; }

/* ADMISSION TEST AND DELAY BOUND */
typedef struct {
  int count;
  int cls;
  double sustain; /* ticks per byte */
  double peak;
  double tau;
  double slack; /* minimal initial due slack */
  int wire_min;
  int wire_max;
} flow_t;

static flow_t *g_flows;
static int g_n_flows, g_cap_flows;

void cbtm_model_adm_clear(void) { g_n_flows = 0; }

void cbtm_model_adm_add(int count, int cls, uint64_t sustain, uint64_t peak, uint32_t burst, int wire_min,
                        int wire_max) {
  flow_t *f;
  uint64_t tau = cbtm_model_tau(sustain, burst);
  uint64_t slack = ceil_duration((uint64_t)wire_min * (sustain - peak));
  if (g_n_flows == g_cap_flows) {
    g_cap_flows = g_cap_flows ? 2 * g_cap_flows : 16;
    g_flows = realloc(g_flows, sizeof(flow_t) * (size_t)g_cap_flows);
  }
  f = &g_flows[g_n_flows++];
  f->count = count;
  f->cls = cls;
  f->sustain = (double)sustain / FRAC_ONE;
  f->peak = (double)peak / FRAC_ONE;
  f->tau = (double)tau;
  f->slack = (double)(slack < tau ? slack : tau);
  f->wire_min = wire_min;
  f->wire_max = wire_max;
}

/* Wire ticks of one flow's packets that become eligible in an interval of
   length t: at most one packet plus t / I_p bytes, and one packet plus
   (t + tau) / I_s bytes. */
static double flow_work(const flow_t *f, double t) {
  double peak_bytes, sustain_bytes;
  if (t < 0) return 0;
  peak_bytes = t / f->peak;
  sustain_bytes = (t + f->tau) / f->sustain;
  return 64.0 * (f->wire_max + (peak_bytes < sustain_bytes ? peak_bytes : sustain_bytes)) + 1.0;
}

static double flow_offset(int j, int i, double y) {
  if (g_flows[i].cls < g_flows[j].cls) return y;
  return y - g_flows[i].slack;
}

static int flow_interferes(int j, int i) { return g_flows[i].cls <= g_flows[j].cls; }

/* d_j(y): the longest time from E to the start of the frame of a packet of
   flow j with initial due slack y, without the blocking by a frame already on
   the wire. Returns INFINITY when the interfering rates reach the link. */
double cbtm_model_adm_delay_bound(int j, double y) {
  double *points, best = 0, rate = 0;
  int n = 0, i, k;
  points = malloc(sizeof(double) * (size_t)(2 * g_n_flows + 2));
  points[n++] = 0;
  for (i = 0; i < g_n_flows; i++) {
    const flow_t *f = &g_flows[i];
    double off, knee;
    int members = i == j ? f->count - 1 : f->count;
    if (!flow_interferes(j, i) || members <= 0) continue;
    off = flow_offset(j, i, y);
    if (-off > 0) points[n++] = -off;
    knee = f->sustain > f->peak ? f->tau * f->peak / (f->sustain - f->peak) : 0;
    if (knee - off > 0) points[n++] = knee - off;
    rate += members * 64.0 / f->sustain;
  }
  rate += 64.0 / g_flows[j].sustain;
  if (rate > 1.0 + 1e-12) {
    free(points);
    return INFINITY;
  }
  for (k = 0; k < n; k++) {
    double delta = points[k];
    double sum = flow_work(&g_flows[j], delta) - 64.0 * g_flows[j].wire_min - delta;
    for (i = 0; i < g_n_flows; i++) {
      int members = i == j ? g_flows[i].count - 1 : g_flows[i].count;
      if (!flow_interferes(j, i) || members <= 0) continue;
      sum += members * flow_work(&g_flows[i], flow_offset(j, i, y) + delta);
    }
    if (sum > best) best = sum;
  }
  free(points);
  return best;
}

static double flow_blocking(int j) {
  int i, wire = 0;
  for (i = 0; i < g_n_flows; i++) {
    int members = i == j ? g_flows[i].count - 1 : g_flows[i].count;
    if (members > 0 && g_flows[i].cls >= g_flows[j].cls && g_flows[i].wire_max > wire) wire = g_flows[i].wire_max;
  }
  return 64.0 * wire;
}

/* Theorem 2 of the shaper paper: d_j(delta_j) <= delta_j for every flow */
int cbtm_model_adm_admitted(void) {
  int j;
  for (j = 0; j < g_n_flows; j++)
    if (cbtm_model_adm_delay_bound(j, g_flows[j].slack) > g_flows[j].slack) return 0;
  return 1;
}

/* The lateness of a packet against max(TDT, E) is at most d_j(delta_j) plus
   one frame already on the wire. */
int cbtm_model_adm_timely(int overhead) {
  int j;
  for (j = 0; j < g_n_flows; j++) {
    double bound = cbtm_model_adm_delay_bound(j, g_flows[j].slack) + flow_blocking(j);
    if (!(bound <= 64.0 * (MAX_FRAME_WIRE + overhead))) return 0;
  }
  return 1;
}

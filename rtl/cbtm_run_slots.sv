// Same-queue run slots: allocation, read-ahead, provisional chain and offers.
module cbtm_run_slots
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
#(
    parameter int SLOTS = RUN_SLOTS
) (
    input logic                      clk,
    input logic                      rst_n,
    input time_t                     now,
    input logic     [    LEAD_W-1:0] lead,
    input logic     [OVERHEAD_W-1:0] overhead,
    input logic     [NUM_CLASSES-1:0] class_paused,

    // Seed writes from the queue state table
    input logic      seed_valid,
    input queue_t    seed_queue,
    input run_seed_t seed_data,
    input logic      seed_pending,  // a commit of the picked queue waits, one cycle after the pick

    // Heap pick that may start a run, and its pop response two cycles later
    input logic   start_pick,
    input entry_t start_entry,  // the scheduler's root
    input logic   root_valid,
    input logic   start_rsp_valid,
    input more_t  start_rsp_more,
    input desc_t  start_rsp_link,
    input len_t   start_rsp_next_len,

    // Group lookup of that pick, three cycles after it
    input  logic      start_group_valid,
    input  logic      start_group_enable,
    input  logic      start_group_ready,  // E_g within the lead, or full
    input  logic      start_group_pending,
    input  time_t     start_group_eligible,
    output logic      alloc_valid,
    output run_slot_t alloc_slot,

    // Best offer, registered
    output logic      best_valid,
    output run_slot_t best_slot,
    output class_t    best_class,
    output time_t     best_due,
    output entry_t    best_entry,
    output handle_t   best_handle,
    output len_t      best_len,
    output logic      best_link_valid,
    output desc_t     best_link,
    output len_t      best_next_len,
    input  logic      pick,

    // Pop or release response of a run pick
    input logic      pick_rsp_valid,
    input run_slot_t pick_rsp_slot,
    input more_t     pick_rsp_more,
    input logic      pick_rsp_popped,
    input desc_t     pick_rsp_link,
    input len_t      pick_rsp_next_len,

    // Lane state of the next command and its contract
    input  run_slot_t     lane_slot,
    output spoint_t       lane_point,
    output logic          lane_full,
    output time_t         lane_eligible,
    output tau_t          lane_tau,

    // Departures and hand-backs of run commands
    input logic         depart_valid,
    input run_slot_t    depart_slot,
    input logic         depart_ring,  // a run pick, not the starting packet
    output logic        depart_final,
    input logic         exact_valid,
    input run_slot_t    exact_slot,
    input queue_times_t exact_times,
    input time_t        exact_eligible,
    input time_t        exact_departure,
    input logic         handback_valid,
    input run_slot_t    handback_slot,
    input logic         handback_ring,
    output logic [RUN_SLOTS-1:0] handback_allowed,

    // Group state after each departure
    input logic   group_write_valid,
    input group_t group_write_group,
    input time_t  group_write_eligible,

    // Commits offered
    input logic   queue_commit_valid,
    input queue_t queue_commit_queue,
    input logic   group_commit_valid,
    input group_t group_commit_group,

    // Run-end op
    output logic      end_valid,
    output feedback_t end_data,
    input  logic      end_ready,
    output logic      busy,  // a slot is in use, so one feedback credit is kept for its end

    // Descriptor reads
    output logic      read_valid,
    output run_slot_t   read_slot,
    output desc_t       read_desc,
    output run_number_t read_run,
    output more_t       read_behind,
    output logic        read_urgent,
    input  logic      read_ready,
    input  logic      read_rsp_valid,
    input  read_rsp_t read_rsp,

    cbtm_run_if.source run
);

  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);
  localparam int IDLE_LIMIT = 16;
  // A marked restart can wait for the slot's picked packets to depart. A slot
  // stops after 14 picks with a restart marked, so that every key stays
  // within the specification's lower bound of the run due date.
  localparam int STALE_LIMIT = 14;
  localparam int STALE_W = 5;
  localparam int OUT_W = 4;  // picked and not departed, at most nine
  localparam int IDLE_W = 5;
  localparam int RUN_KEYS = 6;  // due dates formed ahead of the picks of one slot

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_ACTIVE,
    SLOT_STOPPING
  } slot_state_e;

  // START TEST
  logic      start_valid;
  logic      start_close;
  logic      start_held;
  entry_t    start_entry_3;
  run_seed_t start_seed_3;
  more_t     start_more_3;
  desc_t     start_link_3;
  len_t      start_next_len_3;

  cbtm_run_start #(
      .SLOTS(SLOTS)
  ) u_start (
      .clk               (clk),
      .rst_n             (rst_n),
      .now               (now),
      .seed_valid        (seed_valid),
      .seed_queue        (seed_queue),
      .seed_data         (seed_data),
      .seed_pending      (seed_pending),
      .start_pick        (start_pick),
      .start_entry       (start_entry),
      .start_rsp_valid   (start_rsp_valid),
      .start_rsp_more    (start_rsp_more),
      .start_rsp_link    (start_rsp_link),
      .start_rsp_next_len(start_rsp_next_len),
      .queue_commit_valid(queue_commit_valid),
      .queue_commit_queue(queue_commit_queue),
      .start_valid       (start_valid),
      .start_close       (start_close),
      .start_held        (start_held),
      .start_entry_3     (start_entry_3),
      .start_seed_3      (start_seed_3),
      .start_more_3      (start_more_3),
      .start_link_3      (start_link_3),
      .start_next_len_3  (start_next_len_3)
  );

  // SLOT REGISTERS
  slot_state_e                 state        [RUN_SLOTS];
  queue_t                      slot_queue   [RUN_SLOTS];
  class_t                      slot_class   [RUN_SLOTS];
  group_t                      slot_group   [RUN_SLOTS];
  gen_t                        slot_gen     [RUN_SLOTS];
  logic                        slot_grouped [RUN_SLOTS];
  tau_t                        slot_tau     [RUN_SLOTS];
  interval_t                   slot_sustain [RUN_SLOTS];
  interval_t                   slot_peak    [RUN_SLOTS];
  queue_times_t                slot_exact   [RUN_SLOTS];
  time_t                       slot_eligible[RUN_SLOTS];
  time_t                       slot_group_e [RUN_SLOTS];
  logic         [OUT_W-1:0]    slot_out     [RUN_SLOTS];
  logic         [ IDLE_W-1:0]  slot_idle    [RUN_SLOTS];
  ring_pointer_t               exact_entry  [RUN_SLOTS];  // entry held in the exact registers
  logic         [STALE_W-1:0]  slot_stale   [RUN_SLOTS];  // picks since a restart was marked
  more_t                       slot_more    [RUN_SLOTS];
  len_t                        slot_next_len[RUN_SLOTS];
  logic        [RUN_SLOTS-1:0] group_ok;  // E_g within the lead in this cycle
  logic        [RUN_SLOTS-1:0] restart_pending;
  logic        [RUN_SLOTS-1:0] restart;
  logic        [RUN_SLOTS-1:0] restarting;
  logic        [RUN_SLOTS-1:0] restart_ok;
  logic        [RUN_SLOTS-1:0] exact_now;
  logic        [RUN_SLOTS-1:0] late;  // a departure after its exact E
  logic        [RUN_SLOTS-1:0] late_taken;
  run_offset_t                 late_amount;
  ring_pointer_t               restart_entry   [RUN_SLOTS];
  run_point_t                  restart_point   [RUN_SLOTS];
  logic        [RUN_SLOTS-1:0] restart_full;
  time_t                       restart_eligible[RUN_SLOTS];

  logic        [RUN_SLOTS-1:0] ring_idle;
  logic        [RUN_SLOTS-1:0] ring_read_valid;
  desc_t                       ring_read_desc   [RUN_SLOTS];
  run_number_t                 ring_read_run    [RUN_SLOTS];
  more_t                       ring_read_behind [RUN_SLOTS];
  logic        [RUN_SLOTS-1:0] ring_read_short;
  logic          [RUN_SLOTS-1:0] ring_written;
  ring_pointer_t                 ring_written_pointer[RUN_SLOTS];
  run_number_t                   ring_written_run    [RUN_SLOTS];
  ring_entry_t                   ring_written_entry  [RUN_SLOTS];
  logic          [RUN_SLOTS-1:0] store_accept;
  logic          [RUN_SLOTS-1:0] refill_request;
  ring_pointer_t                 refill_pointer      [RUN_SLOTS];
  logic          [RUN_SLOTS-1:0] refill_grant;
  logic        [RUN_SLOTS-1:0] head_valid;
  handle_t                     head_handle      [RUN_SLOTS];
  len_t                        head_len         [RUN_SLOTS];
  logic        [RUN_SLOTS-1:0] head_link_valid;
  desc_t                       head_link        [RUN_SLOTS];
  len_t                        head_next_len    [RUN_SLOTS];
  product_t                    head_sustain     [RUN_SLOTS];
  product_t                    head_peak        [RUN_SLOTS];

  logic        [RUN_SLOTS-1:0] key_valid;
  run_offset_t [RUN_SLOTS-1:0] key_due;
  logic        [RUN_SLOTS-1:0] key_ready;
  logic        [RUN_SLOTS-1:0] key_close;
  logic        [RUN_SLOTS-1:0] next_valid;
  logic        [RUN_SLOTS-1:0] next_key_valid;
  run_offset_t [RUN_SLOTS-1:0] next_key_due;
  logic        [RUN_SLOTS-1:0] next_key_ready;
  logic        [RUN_SLOTS-1:0] next_offer;
  logic        [RUN_SLOTS-1:0] ahead_of_root;  // the head key beats the scheduler's root

  logic        [RUN_SLOTS-1:0] slot_pick;
  logic        [RUN_SLOTS-1:0] last_pick;  // picked in the last cycle, first for a refill
  logic        [RUN_SLOTS-1:0] slot_alloc;
  logic        [RUN_SLOTS-1:0] offer;
  class_t      [RUN_SLOTS-1:0] offer_class;

  logic          [RUN_SLOTS-1:0] read_grant;
  logic                          store_valid;
  run_slot_t                     store_slot;
  ring_pointer_t                 store_pointer;
  run_number_t                   store_run;
  ring_entry_t                   store_entry;
  logic                          refill_valid;
  run_slot_t                     refill_slot;
  ring_pointer_t                 refill_word_pointer;
  ring_entry_t                   refill_word;

  logic [RUN_SLOTS-1:0] stop_now;
  logic [RUN_SLOTS-1:0] next_free;
  logic [RUN_SLOTS-1:0] end_want;
  run_slot_t            end_slot;

  // ALLOCATION
  logic      free_found;
  run_slot_t free_slot;

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (state[s] == SLOT_FREE && ring_idle[s]) begin
        free_found = 1'b1;
        free_slot  = run_slot_t'(s);
      end
    end
  end

  assign alloc_valid = (SLOTS > 0) && start_valid && start_group_valid && start_close
      && (start_more_3 != '0) && free_found && !start_held
      && (!start_group_enable || (start_group_ready && !start_group_pending))
      && !class_paused[start_entry_3.cls];
  assign alloc_slot = free_slot;

  // RING, CHAIN AND KEYS PER SLOT
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  ring_pointer_t [RUN_SLOTS-1:0] slot_keyed;  // for the checker
`pragma diagnostic pop
  run_point_t    start_point;

  assign start_point = run_point_t'($signed(start_seed_3.s_point - {now, FRAC_W'(0)}));

  for (genvar s = 0; s < RUN_SLOTS; s++) begin : g_slot
    if (s < SLOTS) begin : g_used
      cbtm_run_slot #(
          .KEYS(RUN_KEYS)
      ) u_slot (
          .clk                 (clk),
          .rst_n               (rst_n),
          .now                 (now),
          .lead                (lead),
          .slot                (run_slot_t'(s)),
          .start               (slot_alloc[s]),
          .start_link          (start_link_3),
          .start_more          (start_more_3),
          .start_entry         (start_entry_3),
          .start_seed          (start_seed_3),
          .start_point         (start_point),
          .start_group_enable  (start_group_enable),
          .start_group_eligible(start_group_eligible),
          .finish              (state[s] != SLOT_FREE && next_free[s]),
          .restart             (restart[s]),
          .restart_entry       (restart_entry[s]),
          .restart_point       (restart_point[s]),
          .restart_full        (restart_full[s]),
          .restart_eligible    (restart_eligible[s]),
          .restarting          (restarting[s]),
          .restart_ok          (restart_ok[s]),
          .departed            (exact_now[s]),
          .late                (late[s]),
          .late_entry          (exact_entry[s]),
          .late_amount         (late_amount),
          .restart_marked      (restart_pending[s]),
          .late_taken          (late_taken[s]),
          .active              (state[s] == SLOT_ACTIVE),
          .free                (state[s] == SLOT_FREE),
          .tau                 (slot_tau[s]),
          .grouped             (slot_grouped[s]),
          .group_eligible      (slot_group_e[s]),
          .read_valid          (ring_read_valid[s]),
          .read_desc           (ring_read_desc[s]),
          .read_run            (ring_read_run[s]),
          .read_behind         (ring_read_behind[s]),
          .read_short          (ring_read_short[s]),
          .read_ready          (read_grant[s] && read_ready),
          .read_rsp_valid      (read_rsp_valid),
          .read_rsp            (read_rsp),
          .written_valid       (ring_written[s]),
          .written_pointer     (ring_written_pointer[s]),
          .written_run         (ring_written_run[s]),
          .written_entry       (ring_written_entry[s]),
          .store_valid         (store_valid && store_slot == run_slot_t'(s)),
          .store_pointer       (store_pointer),
          .store_run           (store_run),
          .store_entry         (store_entry),
          .store_accept        (store_accept[s]),
          .refill_request      (refill_request[s]),
          .refill_pointer      (refill_pointer[s]),
          .refill_grant        (refill_grant[s]),
          .refill_valid        (refill_valid && refill_slot == run_slot_t'(s)),
          .refill_word_pointer (refill_word_pointer),
          .refill_word         (refill_word),
          .head_valid          (head_valid[s]),
          .head_handle         (head_handle[s]),
          .head_len            (head_len[s]),
          .head_link_valid     (head_link_valid[s]),
          .head_link           (head_link[s]),
          .head_next_len       (head_next_len[s]),
          .head_sustain        (head_sustain[s]),
          .head_peak           (head_peak[s]),
          .key_valid           (key_valid[s]),
          .key_due             (key_due[s]),
          .key_ready           (key_ready[s]),
          .key_close           (key_close[s]),
          .next_valid          (next_valid[s]),
          .next_key_valid      (next_key_valid[s]),
          .next_key_due        (next_key_due[s]),
          .next_key_ready      (next_key_ready[s]),
          .pick                (slot_pick[s]),
          .more_valid          (pick_rsp_valid && pick_rsp_slot == run_slot_t'(s)),
          .more                (pick_rsp_more),
          .more_from_pop       (pick_rsp_popped),
          .more_link           (pick_rsp_link),
          .depart              ((depart_valid && depart_slot == run_slot_t'(s) && depart_ring)
              || (handback_valid && handback_slot == run_slot_t'(s) && handback_ring)),
          .idle                (ring_idle[s]),
          .keyed               (slot_keyed[s])
      );
    end else begin : g_unused
      assign slot_keyed[s] = '0;
      assign ring_idle[s] = 1'b1;
      assign ring_read_valid[s] = 1'b0;
      assign ring_read_desc[s] = '0;
      assign ring_read_run[s] = '0;
      assign ring_read_behind[s] = '0;
      assign ring_read_short[s] = 1'b0;
      assign ring_written[s] = 1'b0;
      assign ring_written_pointer[s] = '0;
      assign ring_written_run[s] = '0;
      assign ring_written_entry[s] = '0;
      assign store_accept[s] = 1'b0;
      assign refill_request[s] = 1'b0;
      assign refill_pointer[s] = '0;
      assign head_valid[s] = 1'b0;
      assign head_handle[s] = '0;
      assign head_len[s] = '0;
      assign head_link_valid[s] = 1'b0;
      assign head_link[s] = '0;
      assign head_next_len[s] = '0;
      assign head_sustain[s] = '0;
      assign head_peak[s] = '0;
      assign key_valid[s] = 1'b0;
      assign key_due[s] = '0;
      assign key_ready[s] = 1'b0;
      assign key_close[s] = 1'b0;
      assign next_valid[s] = 1'b0;
      assign next_key_valid[s] = 1'b0;
      assign next_key_due[s] = '0;
      assign next_key_ready[s] = 1'b0;
      assign restarting[s] = 1'b0;
      assign restart_ok[s] = 1'b0;
      assign late_taken[s] = 1'b0;
    end
  end

  // READS, PRODUCTS AND RING RAM
  cbtm_run_reads #(
      .SLOTS(SLOTS)
  ) u_reads (
      .clk               (clk),
      .rst_n             (rst_n),
      .overhead          (overhead),
      .ring_read_valid   (ring_read_valid),
      .ring_read_desc    (ring_read_desc),
      .ring_read_run     (ring_read_run),
      .ring_read_behind  (ring_read_behind),
      .ring_read_short   (ring_read_short & ahead_of_root),
      .read_grant        (read_grant),
      .read_valid        (read_valid),
      .read_slot         (read_slot),
      .read_desc         (read_desc),
      .read_run          (read_run),
      .read_behind       (read_behind),
      .read_urgent       (read_urgent),
      .read_ready        (read_ready),
      .ring_written        (ring_written),
      .ring_written_pointer(ring_written_pointer),
      .ring_written_run    (ring_written_run),
      .ring_written_entry  (ring_written_entry),
      .slot_sustain        (slot_sustain),
      .slot_peak           (slot_peak),
      .store_valid         (store_valid),
      .store_slot          (store_slot),
      .store_pointer       (store_pointer),
      .store_run           (store_run),
      .store_entry         (store_entry),
      .store_accept        (store_accept),
      .ring_refill_request (refill_request),
      .ring_refill_pointer (refill_pointer),
      .refill_first        (last_pick),
      .refill_grant        (refill_grant),
      .refill_valid        (refill_valid),
      .refill_slot         (refill_slot),
      .refill_word_pointer (refill_word_pointer),
      .refill_word         (refill_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick <= '0;
    end else begin
      last_pick <= slot_pick;
    end
  end

  // OFFERS
  // Every term of an offer comes from flops. Each slot also offers the
  // packet behind its head, which the ranking puts in place of the head
  // when the slot is picked in this cycle.
  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      offer[s] = (s < SLOTS) && state[s] == SLOT_ACTIVE && key_valid[s] && key_ready[s]
          && (!slot_grouped[s] || group_ok[s]) && head_valid[s]
          && !class_paused[slot_class[s]];
      next_offer[s] = (s < SLOTS) && state[s] == SLOT_ACTIVE && next_key_valid[s]
          && next_key_ready[s] && (!slot_grouped[s] || group_ok[s]) && next_valid[s]
          && !class_paused[slot_class[s]];
      offer_class[s] = slot_class[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_ok <= '0;
    end else begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        group_ok[s] <= time_diff(slot_group_e[s], now + STEP) <= $signed(TIME_W'(lead));
      end
    end
  end

  // A slot short of entries takes a head pop cycle for its read only while
  // its head key would beat the scheduler's root. A run that keeps losing the
  // pick reads in the cycles without a head pop, so new runs that never pick
  // do not halve the heap picks.
  run_offset_t root_offset;

  assign root_offset = run_offset_t'($signed(start_entry.due - now));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_of_root <= '0;
    end else begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        ahead_of_root[s] <= key_valid[s] && !class_paused[slot_class[s]] && (!root_valid
            || slot_class[s] < start_entry.cls
            || (slot_class[s] == start_entry.cls && key_due[s] < root_offset));
      end
    end
  end

  logic        rank_valid;
  run_slot_t   rank_slot;
  class_t      rank_class;
  run_offset_t rank_due;

  cbtm_run_rank u_rank (
      .clk       (clk),
      .rst_n     (rst_n),
      .offer     (offer),
      .cls       (offer_class),
      .due         (key_due),
      .second_offer(next_offer),
      .second_due  (next_key_due),
      .pick        (pick),
      .best_valid  (rank_valid),
      .best_slot   (rank_slot),
      .best_class  (rank_class),
      .best_due    (rank_due)
  );

  // The ranking registers its result one cycle after the offer, so its due
  // date is an offset from now of that cycle. That now is kept in a flop. It
  // equals now - STEP except in the cycle after reset, when the ranking shows
  // no offer.
  time_t offer_now;
  time_t rank_due_abs;

  always_ff @(posedge clk) begin
    offer_now <= now;
  end

  // The flow maps an add to a ripple carry chain, which over 48 bits takes
  // more than the output budget of best_due. The sum is therefore formed as
  // a carry select over three 16-bit blocks.
  localparam int BLOCK_W = TIME_W / 3;

  typedef logic [BLOCK_W:0] block_sum_t;

  function automatic time_t add_select(time_t a, time_t b);
    block_sum_t low;
    block_sum_t middle_0;
    block_sum_t middle_1;
    block_sum_t high_0;
    block_sum_t high_1;
    logic       middle_carry;
    low = {1'b0, a[BLOCK_W-1:0]} + {1'b0, b[BLOCK_W-1:0]};
    middle_0 = {1'b0, a[2*BLOCK_W-1:BLOCK_W]} + {1'b0, b[2*BLOCK_W-1:BLOCK_W]};
    middle_1 = {1'b0, a[2*BLOCK_W-1:BLOCK_W]} + {1'b0, b[2*BLOCK_W-1:BLOCK_W]} + block_sum_t'(1);
    high_0 = {1'b0, a[TIME_W-1:2*BLOCK_W]} + {1'b0, b[TIME_W-1:2*BLOCK_W]};
    high_1 = {1'b0, a[TIME_W-1:2*BLOCK_W]} + {1'b0, b[TIME_W-1:2*BLOCK_W]} + block_sum_t'(1);
    middle_carry = low[BLOCK_W] ? middle_1[BLOCK_W] : middle_0[BLOCK_W];
    return {
      middle_carry ? high_1[BLOCK_W-1:0] : high_0[BLOCK_W-1:0],
      low[BLOCK_W] ? middle_1[BLOCK_W-1:0] : middle_0[BLOCK_W-1:0],
      low[BLOCK_W-1:0]
    };
  endfunction

  assign rank_due_abs = add_select(offer_now, TIME_W'($unsigned(rank_due)));

  assign best_valid = rank_valid && state[rank_slot] == SLOT_ACTIVE
      && head_valid[rank_slot] && !class_paused[rank_class] && !stop_now[rank_slot];
  assign best_slot = rank_slot;
  assign best_class = rank_class;
  assign best_due = rank_due_abs;
  assign best_handle = head_handle[rank_slot];
  assign best_len = head_len[rank_slot];
  assign best_link_valid = head_link_valid[rank_slot];
  assign best_link = head_link[rank_slot];
  assign best_next_len = head_next_len[rank_slot];

  always_comb begin
    best_entry = '{
        queue: slot_queue[rank_slot],
        cls: slot_class[rank_slot],
        group: slot_group[rank_slot],
        gen: slot_gen[rank_slot],
        wire_len: head_len[rank_slot] + len_t'(WIRE_EXTRA) + len_t'(overhead),
        eligible: '0,
        due: rank_due_abs,
        prod_sustain: head_sustain[rank_slot],
        prod_peak: head_peak[rank_slot]
    };
  end

  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      slot_pick[s]  = pick && rank_slot == run_slot_t'(s);
      slot_alloc[s] = alloc_valid && alloc_slot == run_slot_t'(s);
    end
  end

  // RUN ENDS
  // A slot stops on an empty queue, a commit of its queue or group, a lost
  // chain step, a failed group test or 16 cycles in which its next packet
  // could compete and was not picked. It is freed at the departure of its
  // last picked packet, whose feedback is then the final one, or by a run-end
  // op when nothing of it is left in dispatch.

  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      stop_now[s] = state[s] == SLOT_ACTIVE && (
          (queue_commit_valid && queue_commit_queue == slot_queue[s])
          || (group_commit_valid && group_commit_group == slot_group[s])
          || (key_valid[s] && !key_close[s])
          || (slot_grouped[s] && key_valid[s] && !group_ok[s])
          || slot_idle[s] >= IDLE_W'(unsigned'(IDLE_LIMIT))
          || slot_stale[s] >= STALE_W'(unsigned'(STALE_LIMIT)));
      // The exact registers take the last departure one cycle after it
      end_want[s] = state[s] == SLOT_STOPPING && slot_out[s] == '0
          && !(exact_valid && exact_slot == run_slot_t'(s));
      handback_allowed[s] = state[s] == SLOT_STOPPING && slot_out[s] == OUT_W'(1'b1);
    end
  end

  always_comb begin
    end_valid = 1'b0;
    end_slot  = '0;
    for (int s = RUN_SLOTS - 1; s >= 0; s--) begin
      if (end_want[s]) begin
        end_valid = 1'b1;
        end_slot  = run_slot_t'(s);
      end
    end
    end_data = '{
        queue: slot_queue[end_slot],
        gen: slot_gen[end_slot],
        departure: '0,
        eligible: slot_eligible[end_slot],
        prod_sustain: '0,
        prod_peak: '0,
        last: slot_more[end_slot] == '0,
        next_len: slot_next_len[end_slot],
        run: 1'b0,
        exact: 1'b1,
        run_end: 1'b1,
        times: slot_exact[end_slot],
        late: 1'b0
    };
  end

  assign depart_final = state[depart_slot] == SLOT_STOPPING && slot_out[depart_slot] == OUT_W'(1'b1);

  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      next_free[s] = (end_valid && end_ready && end_slot == run_slot_t'(s))
          || (depart_valid && depart_slot == run_slot_t'(s) && depart_final)
          || (handback_valid && handback_slot == run_slot_t'(s));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        state[s] <= SLOT_FREE;
      end
    end else begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        if (slot_alloc[s]) begin
          state[s] <= SLOT_ACTIVE;
        end else if (next_free[s]) begin
          state[s] <= SLOT_FREE;
        end else if (stop_now[s] || (pick_rsp_valid && pick_rsp_slot == run_slot_t'(s)
            && pick_rsp_more == '0 && state[s] == SLOT_ACTIVE)) begin
          state[s] <= SLOT_STOPPING;
        end
      end
    end
  end

  // Counts and marks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        slot_out[s]  <= '0;
        slot_idle[s] <= '0;
      end
    end else begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        if (slot_alloc[s]) begin
          slot_out[s]  <= OUT_W'(1);
          slot_idle[s] <= '0;
        end else begin
          slot_out[s] <= slot_out[s] + OUT_W'(slot_pick[s])
              - OUT_W'(depart_valid && depart_slot == run_slot_t'(s))
              - OUT_W'(handback_valid && handback_slot == run_slot_t'(s));
          // A cycle in which the next packet may not compete yet does not
          // count, or a queue whose packets are just under 16 cycles apart
          // would end its run whenever one pick waits a cycle or two
          if (slot_pick[s] || (key_valid[s] && !key_ready[s])) begin
            slot_idle[s] <= '0;
          end else if (slot_idle[s] != '1) begin
            slot_idle[s] <= slot_idle[s] + 1'b1;
          end
        end
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk) begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      if (slot_alloc[s]) begin
        slot_queue[s]    <= start_entry_3.queue;
        slot_class[s]    <= start_entry_3.cls;
        slot_group[s]    <= start_entry_3.group;
        slot_gen[s]      <= start_entry_3.gen;
        slot_grouped[s]  <= start_group_enable;
        slot_group_e[s]  <= start_group_eligible;
        slot_tau[s]      <= start_seed_3.tau;
        slot_sustain[s]  <= start_seed_3.sustain;
        slot_peak[s]     <= start_seed_3.peak;
        slot_exact[s]    <= '{
            s_point: start_seed_3.s_point,
            e_stored: start_entry_3.eligible,
            d_slack: '0,
            full: start_seed_3.full
        };
        slot_eligible[s] <= start_entry_3.eligible;
        slot_more[s]     <= start_more_3;
        slot_next_len[s] <= start_next_len_3;
      end else begin
        if (exact_valid && exact_slot == run_slot_t'(s)) begin
          slot_exact[s]    <= exact_times;
          slot_eligible[s] <= exact_eligible;
        end
        if (group_write_valid && group_write_group == slot_group[s]) begin
          slot_group_e[s] <= group_write_eligible;
        end
        if (pick_rsp_valid && pick_rsp_slot == run_slot_t'(s)) begin
          slot_more[s]     <= pick_rsp_more;
          slot_next_len[s] <= pick_rsp_next_len;
        end
      end
    end
  end

  // CHAIN RESTART
  // A departure that leaves later than its exact E shows that the chain's
  // departure bounds were low from that packet on. The slot absorbs it by a
  // shift where it can, and otherwise the chain restarts from the exact state
  // after it. A restart waits until the one before it has stepped again every
  // entry keyed before it. The exact state of this cycle's departure is taken
  // straight from the lane, and otherwise the exact registers hold the state
  // of the next entry to depart.
  time_t late_time;

  assign late_time   = exact_departure - slot_eligible[exact_slot];
  assign late_amount = run_offset_t'($signed(late_time));

  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      exact_now[s] = exact_valid && exact_slot == run_slot_t'(s);
      late[s] = exact_now[s] && exact_departure != slot_eligible[s];
      if (exact_now[s]) begin
        restart_entry[s] = exact_entry[s] + 1'b1;
        restart_point[s] = run_point_t'($signed(exact_times.s_point - {now, FRAC_W'(0)}));
        restart_full[s] = exact_times.full;
        restart_eligible[s] = exact_eligible;
      end else begin
        restart_entry[s] = exact_entry[s];
        restart_point[s] = run_point_t'($signed(slot_exact[s].s_point - {now, FRAC_W'(0)}));
        restart_full[s] = slot_exact[s].full;
        restart_eligible[s] = slot_eligible[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      restart[s] = (s < SLOTS) && state[s] == SLOT_ACTIVE && restart_pending[s]
          && !restarting[s] && restart_ok[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_pending <= '0;
      for (int s = 0; s < RUN_SLOTS; s++) begin
        exact_entry[s] <= '1;
        slot_stale[s]  <= '0;
      end
    end else begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        if (slot_alloc[s] || restart[s]) begin
          restart_pending[s] <= 1'b0;
        end else if (late[s] && !late_taken[s]) begin
          restart_pending[s] <= 1'b1;
        end
        if (slot_alloc[s]) begin
          exact_entry[s] <= '1;
        end else if (exact_now[s]) begin
          exact_entry[s] <= exact_entry[s] + 1'b1;
        end
        if (slot_alloc[s] || restart[s] || !restart_pending[s]) begin
          slot_stale[s] <= '0;
        end else if (slot_pick[s] && slot_stale[s] != '1) begin
          slot_stale[s] <= slot_stale[s] + 1'b1;
        end
      end
    end
  end

  // LANE STATE
  assign lane_point = slot_exact[lane_slot].s_point;
  assign lane_full = slot_exact[lane_slot].full;
  assign lane_eligible = slot_eligible[lane_slot];
  assign lane_tau = slot_tau[lane_slot];

  // STATUS
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  logic [RUN_SLOTS-1:0]       slot_stopping;  // for the checker
  logic [RUN_SLOTS*OUT_W-1:0] slot_out_flat;
`pragma diagnostic pop

  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      slot_stopping[s] = state[s] == SLOT_STOPPING;
      slot_out_flat[s*OUT_W+:OUT_W] = slot_out[s];
    end
  end

  always_comb begin
    busy = 1'b0;
    for (int s = 0; s < RUN_SLOTS; s++) begin
      run.active[s] = state[s] != SLOT_FREE;
      run.queue[s]  = slot_queue[s];
      run.group[s]  = slot_group[s];
      run.cls[s]    = slot_class[s];
      run.charge[s] = '0;
      busy = busy || state[s] != SLOT_FREE;
    end
  end

endmodule

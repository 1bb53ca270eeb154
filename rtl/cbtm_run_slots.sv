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
    input entry_t start_entry,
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
    output run_slot_t read_slot,
    output desc_t     read_desc,
    input  logic      read_ready,
    input  logic      read_rsp_valid,
    input  read_rsp_t read_rsp,

    cbtm_run_if.source run
);

  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);
  localparam time_t START_LIMIT = 80_000;  // 16 cycles, the longest first step
  localparam int IDLE_LIMIT = 16;
  // The chain never restarts from the exact state, so its due dates stay
  // within the specification's lower bound only for the 31 packets after the
  // start. A run ends after 30 picks, and the next one starts from the
  // exact state.
  localparam int PICK_LIMIT = 30;
  localparam int PICKS_W = 5;
  localparam int OUT_W = 4;  // picked and not departed, at most nine
  localparam int SINCE_W = 3;
  localparam int IDLE_W = 5;
  localparam logic [SINCE_W-1:0] SINCE_OFFER = 3'd2;
  localparam logic [SINCE_W-1:0] SINCE_PICK = 3'd4;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_ACTIVE,
    SLOT_STOPPING
  } slot_state_e;

  function automatic run_offset_t to_offset(time_t x);
    return run_offset_t'($signed(x));
  endfunction

  // SEED RAM
  run_seed_t seed_read;

  if (SLOTS > 0) begin : g_seed
    cbtm_ram_1r1w #(
        .DEPTH(NUM_QUEUES),
        .WIDTH($bits(run_seed_t))
    ) u_seed_ram (
        .clk    (clk),
        .wr_en  (seed_valid),
        .wr_addr(seed_queue),
        .wr_data(seed_data),
        .rd_en  (start_pick),
        .rd_addr(start_entry.queue),
        .rd_data(seed_read)
    );
  end else begin : g_no_seed
    assign seed_read = '0;
  end

  // START TEST
  // The first step from the entry's E and the seed S must bring the next
  // packet within 16 cycles of max(E, now) by both terms.
  logic      start_1;
  entry_t    start_entry_1;
  logic      start_2;
  entry_t    start_entry_2;
  run_seed_t start_seed_2;
  logic      start_close_2;
  logic      start_pending_2;
  logic      start_pending_3;
  logic      start_3;
  entry_t    start_entry_3;
  run_seed_t start_seed_3;
  logic      start_close_3;
  more_t     start_more_3;
  desc_t     start_link_3;
  len_t      start_next_len_3;

  // S - bound is taken in the asymmetric window of the calculator: ahead by
  // less than AHEAD_WINDOW, otherwise behind. Behind by more than tau, the
  // bucket restarts at bound - tau.
  typedef logic signed [SPOINT_W+2:0] gap_t;

  localparam gap_t GAP_LIMIT = (gap_t'(START_LIMIT) - gap_t'(1)) <<< FRAC_W;

  time_t   bound_1;
  time_t   peak_ceil_1;
  spoint_t ahead_point;
  spoint_t behind_point;
  gap_t    tau_point;
  gap_t    next_gap;

  always_comb begin
    bound_1 = (time_diff(start_entry_1.eligible, now) > 0) ? start_entry_1.eligible : now;
    peak_ceil_1 = TIME_W'(start_entry_1.prod_peak >> FRAC_W)
        + TIME_W'(start_entry_1.prod_peak[FRAC_W-1:0] != '0);
    ahead_point = seed_read.s_point - {bound_1, FRAC_W'(0)};
    behind_point = {bound_1, FRAC_W'(0)} - seed_read.s_point;
    tau_point = gap_t'({seed_read.tau, FRAC_W'(0)});
    if (seed_read.full) begin
      next_gap = -tau_point;
    end else if (ahead_point[SPOINT_W-1:FRAC_W] < AHEAD_WINDOW) begin
      next_gap = gap_t'(ahead_point);
    end else if (gap_t'(behind_point) <= tau_point) begin
      next_gap = -gap_t'(behind_point);
    end else begin
      next_gap = -tau_point;
    end
    next_gap = next_gap + gap_t'(start_entry_1.prod_sustain);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_1 <= 1'b0;
      start_2 <= 1'b0;
      start_3 <= 1'b0;
    end else begin
      start_1 <= start_pick;
      start_2 <= start_1;
      start_3 <= start_2 && start_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    start_entry_1 <= start_entry;
    start_entry_2 <= start_entry_1;
    start_seed_2  <= seed_read;
    start_close_2 <= (peak_ceil_1 < START_LIMIT) && (next_gap <= GAP_LIMIT);
    start_pending_2 <= seed_pending;
    start_pending_3 <= start_pending_2;
    start_entry_3 <= start_entry_2;
    start_seed_3  <= start_seed_2;
    start_close_3 <= start_close_2;
    start_more_3  <= start_rsp_more;
    start_link_3  <= start_rsp_link;
    start_next_len_3 <= start_rsp_next_len;
  end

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
  logic         [OUT_W-1:0]  slot_out     [RUN_SLOTS];
  logic         [SINCE_W-1:0]  slot_since   [RUN_SLOTS];
  logic         [ IDLE_W-1:0]  slot_idle    [RUN_SLOTS];
  logic         [PICKS_W-1:0]  slot_picks   [RUN_SLOTS];
  more_t                       slot_more    [RUN_SLOTS];
  len_t                        slot_next_len[RUN_SLOTS];
  logic                        slot_first   [RUN_SLOTS];  // the chain has not taken its first step
  entry_t                      slot_entry   [RUN_SLOTS];

  logic        [RUN_SLOTS-1:0] ring_idle;
  logic        [RUN_SLOTS-1:0] ring_read_valid;
  desc_t                       ring_read_desc   [RUN_SLOTS];
  logic        [RUN_SLOTS-1:0] ring_written;
  ring_index_t                 ring_written_index[RUN_SLOTS];
  len_t                        ring_written_len [RUN_SLOTS];
  logic        [RUN_SLOTS-1:0] head_valid;
  handle_t                     head_handle      [RUN_SLOTS];
  len_t                        head_len         [RUN_SLOTS];
  logic        [RUN_SLOTS-1:0] head_link_valid;
  desc_t                       head_link        [RUN_SLOTS];
  len_t                        head_next_len    [RUN_SLOTS];
  product_t                    head_sustain     [RUN_SLOTS];
  product_t                    head_peak        [RUN_SLOTS];
  logic        [RUN_SLOTS-1:0] head_valid_q;
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  logic        [RUN_SLOTS-1:0] head_popped;  // no rewinds yet, so never set
  ring_index_t                 head_index       [RUN_SLOTS];
`pragma diagnostic pop

  logic        [RUN_SLOTS-1:0] chain_due_valid;
  run_offset_t                 chain_due        [RUN_SLOTS];
  logic        [RUN_SLOTS-1:0] chain_eligible_ready;
  logic        [RUN_SLOTS-1:0] chain_group_ready;
  logic        [RUN_SLOTS-1:0] chain_close;
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  logic        [RUN_SLOTS-1:0] chain_valid;  // chain state below is not read here
  logic        [RUN_SLOTS-1:0] chain_stepped;
  run_point_t                  chain_point      [RUN_SLOTS];
  run_offset_t                 chain_eligible   [RUN_SLOTS];
  run_offset_t                 chain_eligible_tau[RUN_SLOTS];
  run_offset_t                 chain_bound      [RUN_SLOTS];
`pragma diagnostic pop

  logic        [RUN_SLOTS-1:0] slot_pick;
  logic        [RUN_SLOTS-1:0] slot_alloc;
  logic        [RUN_SLOTS-1:0] offer;
  logic        [RUN_SLOTS-1:0] offer_q;
  class_t      [RUN_SLOTS-1:0] offer_class;
  run_offset_t [RUN_SLOTS-1:0] offer_due;

  // Shared products of new ring entries
  logic        product_valid;
  run_slot_t   product_slot;
  ring_index_t product_index;
  product_t    product_sustain;
  product_t    product_peak;
  logic        [RUN_SLOTS-1:0] read_grant;

  logic [RUN_SLOTS-1:0] slot_chain_loaded;
  logic [RUN_SLOTS-1:0] slot_loading;
  logic [RUN_SLOTS-1:0] stop_now;
  logic [RUN_SLOTS-1:0] next_free;
  logic [RUN_SLOTS-1:0] end_want;
  run_slot_t            end_slot;

  // Commits seen while a start is on its way
  logic commit_hit_1;
  logic commit_hit_2;
  logic commit_hit_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_hit_1 <= 1'b0;
      commit_hit_2 <= 1'b0;
      commit_hit_3 <= 1'b0;
    end else begin
      commit_hit_1 <= queue_commit_valid && queue_commit_queue == start_entry.queue;
      commit_hit_2 <= commit_hit_1
          || (queue_commit_valid && queue_commit_queue == start_entry_1.queue);
      commit_hit_3 <= commit_hit_2
          || (queue_commit_valid && queue_commit_queue == start_entry_2.queue);
    end
  end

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

  assign alloc_valid = (SLOTS > 0) && start_3 && start_group_valid && start_close_3
      && (start_more_3 != '0) && free_found && !commit_hit_3 && !start_pending_3
      && !(queue_commit_valid && queue_commit_queue == start_entry_3.queue)
      && (!start_group_enable || (start_group_ready && !start_group_pending))
      && !class_paused[start_entry_3.cls];
  assign alloc_slot = free_slot;

  // RING, CHAIN AND OFFER PER SLOT

  for (genvar s = 0; s < RUN_SLOTS; s++) begin : g_slot
    if (s < SLOTS) begin : g_used
      logic        ring_start;
      logic        ring_finish;
      logic        ring_depart;
      logic        chain_step;
      product_t    op_sustain;
      product_t    op_peak;
      run_offset_t op_group;
      tau_t        chain_tau;
      logic        ring_more_valid;
      logic        ring_product_valid;
      logic        ring_read_ready;
      logic        chain_group_valid;
      run_point_t  chain_load_point;
      run_offset_t chain_load_eligible;

      assign ring_more_valid = pick_rsp_valid && pick_rsp_slot == run_slot_t'(s);
      assign ring_product_valid = product_valid && product_slot == run_slot_t'(s);
      assign ring_read_ready = read_grant[s] && read_ready;
      assign chain_group_valid = ring_start ? start_group_enable : slot_grouped[s];
      assign chain_load_point = run_point_t'($signed(start_seed_3.s_point - {now, FRAC_W'(0)}));
      assign chain_load_eligible = to_offset(start_entry_3.eligible - now);

      assign ring_start  = alloc_valid && alloc_slot == run_slot_t'(s);
      assign ring_finish = state[s] != SLOT_FREE && next_free[s];
      assign ring_depart = (depart_valid && depart_slot == run_slot_t'(s) && depart_ring)
          || (handback_valid && handback_slot == run_slot_t'(s) && handback_ring);

      cbtm_run_ring u_ring (
          .clk            (clk),
          .rst_n          (rst_n),
          .slot           (run_slot_t'(s)),
          .start          (ring_start),
          .start_link     (start_link_3),
          .start_more     (start_more_3),
          .finish         (ring_finish),
          .read_valid     (ring_read_valid[s]),
          .read_desc      (ring_read_desc[s]),
          .read_ready     (ring_read_ready),
          .read_rsp_valid (read_rsp_valid),
          .read_rsp       (read_rsp),
          .written_valid  (ring_written[s]),
          .written_index  (ring_written_index[s]),
          .written_len    (ring_written_len[s]),
          .product_valid  (ring_product_valid),
          .product_index  (product_index),
          .product_sustain(product_sustain),
          .product_peak   (product_peak),
          .head_valid     (head_valid[s]),
          .head_popped    (head_popped[s]),
          .head_index     (head_index[s]),
          .head_handle    (head_handle[s]),
          .head_len       (head_len[s]),
          .head_link_valid(head_link_valid[s]),
          .head_link      (head_link[s]),
          .head_next_len  (head_next_len[s]),
          .head_sustain   (head_sustain[s]),
          .head_peak      (head_peak[s]),
          .pick           (slot_pick[s]),
          .more_valid     (ring_more_valid),
          .more           (pick_rsp_more),
          .more_from_pop  (pick_rsp_popped),
          .more_link      (pick_rsp_link),
          .depart         (ring_depart),
          .rewind         (1'b0),
          .rewind_index   ('0),
          .idle           (ring_idle[s])
      );

      // The chain is loaded with the starting packet and steps once with
      // its products, then once per run pick with the head's products.
      assign chain_step = slot_pick[s] || (slot_first[s] && slot_chain_loaded[s]);
      always_comb begin
        if (ring_start) begin
          op_sustain = start_entry_3.prod_sustain;
          op_peak    = start_entry_3.prod_peak;
          op_group   = to_offset(start_group_eligible - now);
        end else begin
          op_sustain = slot_first[s] ? slot_entry[s].prod_sustain : head_sustain[s];
          op_peak    = slot_first[s] ? slot_entry[s].prod_peak : head_peak[s];
          op_group   = to_offset(slot_group_e[s] - now);
        end
      end
      assign chain_tau = ring_start ? start_seed_3.tau : slot_tau[s];

      cbtm_run_chain u_chain (
          .clk             (clk),
          .rst_n           (rst_n),
          .tau             (chain_tau),
          .lead            (lead),
          .load            (ring_start),
          .load_point      (chain_load_point),
          .load_full       (start_seed_3.full),
          .load_eligible   (chain_load_eligible),
          .step            (chain_step),
          .next_sustain    (op_sustain),
          .next_peak       (op_peak),
          .next_group_valid(chain_group_valid),
          .next_group      (op_group),
          .valid           (chain_valid[s]),
          .stepped         (chain_stepped[s]),
          .point           (chain_point[s]),
          .eligible        (chain_eligible[s]),
          .eligible_tau    (chain_eligible_tau[s]),
          .departure_bound (chain_bound[s]),
          .due_valid       (chain_due_valid[s]),
          .due             (chain_due[s]),
          .eligible_ready  (chain_eligible_ready[s]),
          .group_ready     (chain_group_ready[s]),
          .close           (chain_close[s])
      );
    end else begin : g_unused
      assign ring_idle[s] = 1'b1;
      assign ring_read_valid[s] = 1'b0;
      assign ring_read_desc[s] = '0;
      assign ring_written[s] = 1'b0;
      assign ring_written_index[s] = '0;
      assign ring_written_len[s] = '0;
      assign head_valid[s] = 1'b0;
      assign head_popped[s] = 1'b0;
      assign head_index[s] = '0;
      assign chain_valid[s] = 1'b0;
      assign chain_stepped[s] = 1'b0;
      assign chain_point[s] = '0;
      assign chain_eligible[s] = '0;
      assign chain_eligible_tau[s] = '0;
      assign chain_bound[s] = '0;
      assign head_handle[s] = '0;
      assign head_len[s] = '0;
      assign head_link_valid[s] = 1'b0;
      assign head_link[s] = '0;
      assign head_next_len[s] = '0;
      assign head_sustain[s] = '0;
      assign head_peak[s] = '0;
      assign chain_due_valid[s] = 1'b0;
      assign chain_due[s] = '0;
      assign chain_eligible_ready[s] = 1'b0;
      assign chain_group_ready[s] = 1'b0;
      assign chain_close[s] = 1'b0;
    end
  end

  // CHAIN LOAD TIMING
  // A load reaches the chain registers two cycles later, so the first step
  // waits for it.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_loading      <= '0;
      slot_chain_loaded <= '0;
    end else begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        slot_loading[s] <= slot_alloc[s];
        slot_chain_loaded[s] <= slot_loading[s];
      end
    end
  end

  // SHARED MULTIPLIERS
  // Read responses come one per cycle at most, so one ring at a time has a
  // new record.
  logic        mult_valid;
  run_slot_t   mult_slot;
  ring_index_t mult_index;
  len_t        mult_wire;
  interval_t   mult_sustain;
  interval_t   mult_peak;
  logic        mult_valid_1;
  run_slot_t   mult_slot_1;
  ring_index_t mult_index_1;

  always_comb begin
    mult_valid   = 1'b0;
    mult_slot    = '0;
    mult_index   = '0;
    mult_wire    = '0;
    mult_sustain = '0;
    mult_peak    = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (ring_written[s]) begin
        mult_valid   = 1'b1;
        mult_slot    = run_slot_t'(s);
        mult_index   = ring_written_index[s];
        mult_wire    = ring_written_len[s] + len_t'(WIRE_EXTRA) + len_t'(overhead);
        mult_sustain = slot_sustain[s];
        mult_peak    = slot_peak[s];
      end
    end
  end

  cbtm_calc_mult u_mult_sustain (
      .clk     (clk),
      .len     (mult_wire),
      .interval(mult_sustain),
      .product (product_sustain)
  );

  cbtm_calc_mult u_mult_peak (
      .clk     (clk),
      .len     (mult_wire),
      .interval(mult_peak),
      .product (product_peak)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mult_valid_1  <= 1'b0;
      product_valid <= 1'b0;
    end else begin
      mult_valid_1  <= mult_valid;
      product_valid <= mult_valid_1;
    end
  end

  always_ff @(posedge clk) begin
    mult_slot_1   <= mult_slot;
    mult_index_1  <= mult_index;
    product_slot  <= mult_slot_1;
    product_index <= mult_index_1;
  end

  // READ ARBITER
  // Fixed priority from a rotating start, one read per cycle.
  run_slot_t read_turn;

  always_comb begin
    logic found;
    found      = 1'b0;
    read_grant = '0;
    read_slot  = '0;
    for (int i = 0; i < RUN_SLOTS; i++) begin
      run_slot_t s;
      s = read_turn + run_slot_t'(i);
      if (!found && ring_read_valid[s]) begin
        found         = 1'b1;
        read_grant[s] = 1'b1;
        read_slot     = s;
      end
    end
    read_valid = found;
    read_desc  = ring_read_desc[read_slot];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_turn <= '0;
    end else if (read_valid && read_ready) begin
      read_turn <= read_slot + 1'b1;
    end
  end

  // OFFERS
  // An offer is registered, ranked in the next cycle and picked in the one
  // after. The chain steps with operands presented two cycles before, so a
  // slot offers only once its last pick is two cycles old, and a pick is
  // taken only from an offer made after the last pick had stepped the chain.
  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      offer[s] = (s < SLOTS) && state[s] == SLOT_ACTIVE && !slot_first[s]
          && chain_due_valid[s] && chain_eligible_ready[s]
          && (!slot_grouped[s] || chain_group_ready[s]) && head_valid[s] && head_valid_q[s]
          && slot_since[s] >= SINCE_OFFER && !class_paused[slot_class[s]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q      <= '0;
      head_valid_q <= '0;
    end else begin
      offer_q      <= offer;
      head_valid_q <= head_valid & ~slot_pick;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      offer_class[s] <= slot_class[s];
      offer_due[s]   <= chain_due[s];
    end
  end

  logic        rank_valid;
  run_slot_t   rank_slot;
  class_t      rank_class;
  run_offset_t rank_due;

  cbtm_run_rank u_rank (
      .clk       (clk),
      .rst_n     (rst_n),
      .offer     (offer_q),
      .cls       (offer_class),
      .due       (offer_due),
      .best_valid(rank_valid),
      .best_slot (rank_slot),
      .best_class(rank_class),
      .best_due  (rank_due)
  );

  // The ranking registers its result two cycles after the offer, so its due
  // date is an offset from now of that cycle.
  time_t rank_due_abs;

  assign rank_due_abs = now - 2 * STEP + TIME_W'($unsigned(rank_due));

  assign best_valid = rank_valid && state[rank_slot] == SLOT_ACTIVE
      && slot_since[rank_slot] >= SINCE_PICK && head_valid[rank_slot]
      && !class_paused[rank_class] && !stop_now[rank_slot];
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
  // chain step, a failed group test or 16 cycles without a pick. It is freed
  // at the departure of its last picked packet, whose feedback is then the
  // final one, or by a run-end op when nothing of it is left in dispatch.

  always_comb begin
    for (int s = 0; s < RUN_SLOTS; s++) begin
      stop_now[s] = state[s] == SLOT_ACTIVE && (
          (queue_commit_valid && queue_commit_queue == slot_queue[s])
          || (group_commit_valid && group_commit_group == slot_group[s])
          || (!slot_first[s] && chain_due_valid[s] && !chain_close[s])
          || (slot_grouped[s] && !slot_first[s] && chain_due_valid[s] && !chain_group_ready[s])
          || slot_idle[s] >= IDLE_W'(unsigned'(IDLE_LIMIT))
          || slot_picks[s] >= PICKS_W'(unsigned'(PICK_LIMIT)));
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
        slot_out[s]   <= '0;
        slot_since[s] <= '0;
        slot_idle[s]  <= '0;
        slot_first[s] <= 1'b0;
        slot_picks[s] <= '0;
      end
    end else begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        if (slot_alloc[s]) begin
          slot_out[s]   <= OUT_W'(1);
          slot_since[s] <= '0;
          slot_idle[s]  <= '0;
          slot_first[s] <= 1'b1;
          slot_picks[s] <= '0;
        end else begin
          if (slot_pick[s]) begin
            slot_picks[s] <= slot_picks[s] + 1'b1;
          end
          slot_out[s] <= slot_out[s] + OUT_W'(slot_pick[s])
              - OUT_W'(depart_valid && depart_slot == run_slot_t'(s))
              - OUT_W'(handback_valid && handback_slot == run_slot_t'(s));
          if (slot_pick[s]) begin
            slot_since[s] <= '0;
            slot_idle[s]  <= '0;
          end else begin
            if (slot_since[s] != '1) begin
              slot_since[s] <= slot_since[s] + 1'b1;
            end
            if (slot_idle[s] != '1) begin
              slot_idle[s] <= slot_idle[s] + 1'b1;
            end
          end
          if (slot_first[s] && slot_chain_loaded[s]) begin
            slot_first[s] <= 1'b0;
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
        slot_entry[s]    <= start_entry_3;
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

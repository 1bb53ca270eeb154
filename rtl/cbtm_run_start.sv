// Seed RAM and start test of the run slots, three cycles behind the pick.
module cbtm_run_start
  import cbtm_pkg::*;
#(
    parameter int SLOTS = RUN_SLOTS
) (
    input logic  clk,
    input logic  rst_n,
    input time_t now,

    // Seed writes from the queue state table
    input logic      seed_valid,
    input queue_t    seed_queue,
    input run_seed_t seed_data,
    input logic      seed_pending, // a commit of the picked queue waits, one cycle after the pick

    // Heap pick and its pop response two cycles later
    input logic   start_pick,
    input entry_t start_entry,
    input logic   start_rsp_valid,
    input more_t  start_rsp_more,
    input desc_t  start_rsp_link,
    input len_t   start_rsp_next_len,

    // Commits offered
    input logic   queue_commit_valid,
    input queue_t queue_commit_queue,

    // The pick three cycles ago, with its test
    output logic      start_valid,
    output logic      start_close,      // the next packet comes within the turnaround
    output logic      start_held,       // a commit of the queue waits or was offered since the pick
    output entry_t    start_entry_3,
    output run_seed_t start_seed_3,
    output more_t     start_more_3,
    output desc_t     start_link_3,
    output len_t      start_next_len_3
);

  localparam time_t START_LIMIT = 80_000;  // 16 cycles, the longest first step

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
  logic      start_pending_2;
  logic      start_pending_3;
  logic      start_3;
  logic      start_close_3;

  // S - bound is taken in the asymmetric window of the calculator: ahead by
  // less than AHEAD_WINDOW, otherwise behind. Behind by more than tau, the
  // bucket restarts at bound - tau.
  typedef logic signed [SPOINT_W+2:0] gap_t;

  localparam gap_t GAP_LIMIT = (gap_t'(START_LIMIT) - gap_t'(1)) <<< FRAC_W;

  time_t   bound_1;
  time_t   peak_ceil_1;
  spoint_t ahead_point;
  spoint_t behind_point;
  gap_t    sustain_1;

  always_comb begin
    bound_1 = (time_diff(start_entry_1.eligible, now) > 0) ? start_entry_1.eligible : now;
    peak_ceil_1 = TIME_W'(start_entry_1.prod_peak >> FRAC_W)
        + TIME_W'(start_entry_1.prod_peak[FRAC_W-1:0] != '0);
    ahead_point = seed_read.s_point - {bound_1, FRAC_W'(0)};
    behind_point = {bound_1, FRAC_W'(0)} - seed_read.s_point;
    sustain_1 = gap_t'(start_entry_1.prod_sustain);
  end

  // The test is split over two cycles, with the room under the limit taken
  // before the gap is known. The gap plus P_s fits gap_t, so the gap is
  // compared against GAP_LIMIT - P_s instead of adding P_s after the select.
  spoint_t ahead_2;
  spoint_t behind_2;
  gap_t    room_2;  // GAP_LIMIT - P_s
  gap_t    overdrawn_2;  // P_s - GAP_LIMIT
  logic    peak_close_2;
  gap_t    tau_point_2;
  logic    gap_close_2;

  always_ff @(posedge clk) begin
    ahead_2      <= ahead_point;
    behind_2     <= behind_point;
    room_2       <= GAP_LIMIT - sustain_1;
    overdrawn_2  <= sustain_1 - GAP_LIMIT;
    peak_close_2 <= peak_ceil_1 < START_LIMIT;
  end

  always_comb begin
    tau_point_2 = gap_t'({start_seed_2.tau, FRAC_W'(0)});
    if (start_seed_2.full) begin
      gap_close_2 = tau_point_2 >= overdrawn_2;
    end else if (ahead_2[SPOINT_W-1:FRAC_W] < AHEAD_WINDOW) begin
      gap_close_2 = gap_t'(ahead_2) <= room_2;
    end else if (gap_t'(behind_2) <= tau_point_2) begin
      gap_close_2 = gap_t'(behind_2) >= overdrawn_2;
    end else begin
      gap_close_2 = tau_point_2 >= overdrawn_2;
    end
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
    start_seed_2 <= seed_read;
    start_pending_2 <= seed_pending;
    start_pending_3 <= start_pending_2;
    start_entry_3 <= start_entry_2;
    start_seed_3 <= start_seed_2;
    start_close_3 <= peak_close_2 && gap_close_2;
    start_more_3 <= start_rsp_more;
    start_link_3 <= start_rsp_link;
    start_next_len_3 <= start_rsp_next_len;
  end

  // COMMITS SINCE THE PICK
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

  assign start_valid = start_3;
  assign start_close = start_close_3;
  assign start_held = commit_hit_3 || start_pending_3
      || (queue_commit_valid && queue_commit_queue == start_entry_3.queue);

endmodule

// Scheduler invariants: bounded insert stalls, one entry per queue, class occupancy and a fresh output slot.
module cbtm_sched_checker
  import cbtm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ins_valid,
    input logic                     ins_ready,
    input queue_t                   ins_queue,
    input class_t                   ins_class,
    input time_t                    ins_tie,
    input logic                     picked_valid,
    input logic                     picked_ready,
    input entry_t                   picked_data,
    input logic   [NUM_CLASSES-1:0] class_paused,
    input logic   [NUM_CLASSES-1:0] heap_insert,
    input logic   [NUM_CLASSES-1:0] heap_extract,
    input logic   [NUM_CLASSES-1:0] root_valid,
    input time_t                    root_due    [NUM_CLASSES],
    input time_t                    root_tie    [NUM_CLASSES]
);

  localparam int OCCUPANCY_W = $clog2(NUM_QUEUES + 1);
  localparam logic [OCCUPANCY_W-1:0] ONE = 1;
  localparam logic [OCCUPANCY_W-1:0] CAPACITY = OCCUPANCY_W'(NUM_QUEUES);
  localparam int TOTAL_W = OCCUPANCY_W + $clog2(NUM_CLASSES) + 1;

  // A same-class better root is seen through a registered compare, and an
  // arrival into the slot's class puts the return off by one more cycle.
  localparam int STALE_W = 8;
  localparam logic [STALE_W-1:0] STALE_LIMIT = 2;

  function automatic logic key_precedes(time_t a_due, time_t a_tie, time_t b_due, time_t b_tie);
    logic signed [TIME_W-1:0] due_diff;
    logic signed [TIME_W-1:0] tie_diff;
    due_diff = time_diff(a_due, b_due);
    tie_diff = time_diff(a_tie, b_tie);
    return (a_due == b_due) ? tie_diff[TIME_W-1] : due_diff[TIME_W-1];
  endfunction

  queue_t picked_queue;
  class_t picked_class;
  assign picked_queue = picked_data.queue;
  assign picked_class = picked_data.cls;

  // SHADOW STATE
  logic                   out_of_reset;
  logic [ NUM_QUEUES-1:0] in_sched;
  logic [OCCUPANCY_W-1:0] occupancy    [NUM_CLASSES];
  logic                   accept;
  logic                   handshake;

  assign accept    = ins_valid && ins_ready;
  assign handshake = picked_valid && picked_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      in_sched     <= '0;
    end else begin
      out_of_reset <= 1'b1;
      if (handshake) begin
        in_sched[picked_queue] <= 1'b0;
      end
      if (accept) begin
        in_sched[ins_queue] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        occupancy[c] <= '0;
      end else if (heap_insert[c] && !heap_extract[c]) begin
        occupancy[c] <= occupancy[c] + ONE;
      end else if (heap_extract[c] && !heap_insert[c]) begin
        occupancy[c] <= occupancy[c] - ONE;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        heap_insert[c] && !heap_extract[c] |-> occupancy[c] < CAPACITY)
    else $error("class %0d heap beyond capacity", c);

    assert property (@(posedge clk) disable iff (!rst_n) root_valid[c] == (occupancy[c] != '0))
    else $error("class %0d root valid disagrees with occupancy", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        heap_extract[c] |-> root_valid[c] && !class_paused[c])
    else $error("extract from class %0d while empty or paused", c);

    // Strict priority at the slot load
    if (c > 0) begin : g_priority
      assert property (@(posedge clk) disable iff (!rst_n)
          heap_extract[c] |-> (root_valid[c-1:0] & ~class_paused[c-1:0]) == '0)
      else $error("class %0d extracted over a higher class", c);
    end
  end

  // CONSERVATION
  // Entries held by the heaps and the slot always equal inserts less
  // handshakes, so a return neither loses nor duplicates an entry.
  logic [TOTAL_W-1:0] held_total;
  logic [TOTAL_W-1:0] expected_total;

  always_comb begin
    held_total = TOTAL_W'(picked_valid);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      held_total = held_total + TOTAL_W'(occupancy[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_total <= '0;
    end else begin
      expected_total <= expected_total + TOTAL_W'(accept) - TOTAL_W'(handshake);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) held_total == expected_total)
  else $error("%0d entries held against %0d inserted and not taken", held_total, expected_total);

  // PEEK ORDER
  // The picked channel is a peek at the current best entry. Its data may
  // change, and valid may fall, until the handshake, so the handshake rules
  // of a stream do not apply. Dispatch samples the data only in the handshake
  // cycle. Instead, a presented entry must not lag a better candidate (its
  // own class paused, a higher unpaused class with entries, or a smaller key
  // in its class) for more than STALE_LIMIT cycles.
  time_t                tie_of           [NUM_QUEUES];
  time_t                slot_tie;
  logic                 higher_eligible;
  logic                 same_class_ahead;
  logic                 beaten;
  logic                 held_before;
  queue_t               held_queue;
  logic                 same_entry;
  logic   [STALE_W-1:0] stale_before;
  logic   [STALE_W-1:0] stale;

  always_ff @(posedge clk) begin
    if (accept) begin
      tie_of[ins_queue] <= ins_tie;
    end
  end

  assign slot_tie = tie_of[picked_queue];

  always_comb begin
    higher_eligible = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_t'(c) < picked_class && root_valid[c] && !class_paused[c]) begin
        higher_eligible = 1'b1;
      end
    end
  end

  assign same_class_ahead = root_valid[picked_class] && key_precedes(
      root_due[picked_class], root_tie[picked_class], picked_data.due, slot_tie
  );
  assign beaten = picked_valid
      && (class_paused[picked_class] || higher_eligible || same_class_ahead);
  assign same_entry = held_before && picked_valid && picked_queue == held_queue;
  assign stale = same_entry ? stale_before : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_before  <= 1'b0;
      held_queue   <= '0;
      stale_before <= '0;
    end else begin
      held_before  <= picked_valid && !picked_ready;
      held_queue   <= picked_queue;
      stale_before <= stale + STALE_W'(beaten && stale != '1);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) handshake |-> stale <= STALE_LIMIT)
  else $error("queue %0d taken %0d cycles after a better candidate appeared", picked_queue, stale);

  assert property (@(posedge clk) disable iff (!rst_n)
      picked_valid && !picked_ready |-> stale <= STALE_LIMIT)
  else $error("queue %0d held %0d cycles behind a better candidate", picked_queue, stale);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(picked_valid))
  else $error("picked.valid is unknown");

  assert property (@(posedge clk) disable iff (!rst_n) picked_valid |-> !$isunknown(picked_data))
  else $error("picked.data is unknown while valid");

  // PORT RULES
  // ins.ready falls for one cycle at a time, and only after an arrival into
  // the class of a held entry.
  logic collision_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collision_before <= 1'b0;
    end else begin
      collision_before <= accept && picked_valid && !picked_ready && ins_class == picked_class;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && !ins_ready |=> ins_ready)
  else $error("ins.ready low for two cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && !ins_ready |-> collision_before)
  else $error("ins.ready low without an arrival into the class of a held entry");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(heap_extract))
  else $error("more than one class extracted");

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !in_sched[ins_queue])
  else $error("queue %0d inserted while it has an entry", ins_queue);

  assert property (@(posedge clk) disable iff (!rst_n) handshake |-> in_sched[picked_queue])
  else $error("queue %0d picked without an entry", picked_queue);

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !$isunknown(ins_queue))
  else $error("inserted queue is unknown");

endmodule

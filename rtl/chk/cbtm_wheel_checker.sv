// Timing wheel rules: one entry per node, no early release, every entry within its level.
module cbtm_wheel_checker
  import cbtm_pkg::*;
#(
    parameter int NUM_NODES = NUM_QUEUES,
    localparam int NODE_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1,
    localparam int LIST_CNT_W = $clog2(NUM_NODES + 1),
    localparam logic [LIST_CNT_W-1:0] LIST_DEPTH = LIST_CNT_W'(NUM_NODES),
    localparam int POINT_W = TIME_W - WHEEL_SLOT_SHIFT,
    localparam int POINT1_W = POINT_W - WHEEL_SLOT_W,
    localparam int POINT2_W = POINT1_W - WHEEL_SLOT_W,
    localparam int SCAN_WORD_W = 64,
    localparam int SCAN_WORDS = (1 << WHEEL_SLOT_W) / SCAN_WORD_W,
    localparam int SCAN_INDEX_W = $clog2(SCAN_WORDS)
) (
    input logic clk,
    input logic rst_n,

    input logic              ins_valid,
    input logic              ins_ready,
    input logic [NODE_W-1:0] ins_node,
    input logic              ins_node_valid, // the queue field is a node number

    input logic released_valid,
    input logic released_ready,
    input logic [NODE_W-1:0] released_node,
    input time_t released_eligible,

    input time_t              now,
    input logic  [LEAD_W-1:0] release_lead,

    input logic                    scan_release,
    input logic [WHEEL_SLOT_W-1:0] scan_slot,
    input logic [     POINT_W-1:0] scan_point,
    input logic [SCAN_INDEX_W-1:0] scan_word_index,
    input logic [ SCAN_WORD_W-1:0] scan_word_bits,
    input logic [ SCAN_WORD_W-1:0] scan_bitmap_word,
    input logic [  SCAN_WORDS-1:0] scan_summary,
    input logic                    scan_jump,
    input logic [  SCAN_INDEX_W:0] scan_jump_words,
    input logic                    scan_commit,
    input logic [SCAN_INDEX_W-1:0] scan_commit_word,

    input logic                    stage0_valid,
    input logic [     POINT_W-1:0] stage0_point,
    input logic                    stage0_to_level0,
    input logic                    stage0_to_level1,
    input logic                    stage0_to_level2,
    input logic                    level1_insert_valid,
    input logic                    level1_from_cascade,
    input logic [WHEEL_SLOT_W-1:0] level2_cascade_slot,
    input logic [    POINT1_W-1:0] level1_point,
    input logic [    POINT2_W-1:0] level2_point,
    input logic                    level0_from_cascade,
    input logic [WHEEL_SLOT_W-1:0] level1_cascade_slot,
    input logic                    level1_cascade_late,

    input logic                  list_valid,
    input logic [LIST_CNT_W-1:0] list_stored
);


  logic  [NUM_NODES-1:0] in_wheel;
  logic                  insert;
  logic                  leave;
  time_t                 horizon;

  assign insert  = ins_valid && ins_ready;
  assign leave   = released_valid && released_ready;
  assign horizon = now + time_t'(release_lead);

  // IN-WHEEL SHADOW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_wheel <= '0;
    end else begin
      if (leave) begin
        in_wheel[released_node] <= 1'b0;
      end
      if (insert) begin
        in_wheel[ins_node] <= 1'b1;
      end
    end
  end

  // ONE ENTRY PER NODE
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid |-> ins_node_valid)
  else $error("entry offered with a queue field beyond the %0d nodes", NUM_NODES);

  assert property (@(posedge clk) disable iff (!rst_n)
      insert |-> !in_wheel[ins_node]
                 || (leave && released_node == ins_node))
  else $error("node %0d inserted while it already has an entry in the wheel", ins_node);

  assert property (@(posedge clk) disable iff (!rst_n) released_valid |-> in_wheel[released_node])
  else $error("node %0d released without an entry in the wheel", released_node);

  // NO EARLY RELEASE
  // Every released entry's slot ended before the largest now + R since
  // reset, so its eligible time is strictly before it as well. The scan never
  // moves back, so after R is lowered that horizon stays put until now + R
  // passes it again.
  time_t horizon_reached;
  logic  horizon_known;
  time_t horizon_in_force;

  assign horizon_in_force = (horizon_known && time_diff(horizon_reached, horizon) > 0) ?
      horizon_reached : horizon;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      horizon_known <= 1'b0;
    end else begin
      horizon_known <= 1'b1;
    end
    horizon_reached <= horizon_in_force;
  end

  assert property (@(posedge clk) disable iff (!rst_n) leave |-> time_diff(
      released_eligible, horizon_in_force
  ) < 0)
  else
    $error(
        "node %0d released early: eligible %0d, largest now + lead %0d",
        released_node,
        released_eligible,
        horizon_in_force
    );

  // ORDER WITHIN A SLOT
  // Entries that share a fine slot leave in insertion order. The last
  // departure is kept per slot index with its absolute slot, and a departure
  // from another lap of that index starts the record again.
  logic [31:0] insert_count;
  logic [31:0] insert_order[NUM_NODES];
  logic [POINT_W-1:0] last_point[1 << WHEEL_SLOT_W];
  logic [31:0] last_order[1 << WHEEL_SLOT_W];
  logic [(1 << WHEEL_SLOT_W)-1:0] last_valid;
  logic [POINT_W-1:0] leave_point;
  logic [WHEEL_SLOT_W-1:0] leave_slot;
  logic same_slot_before;

  assign leave_point = released_eligible[TIME_W-1:WHEEL_SLOT_SHIFT];
  assign leave_slot = leave_point[WHEEL_SLOT_W-1:0];
  assign same_slot_before = last_valid[leave_slot] && (last_point[leave_slot] == leave_point);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_count <= '0;
      last_valid   <= '0;
    end else begin
      if (insert) begin
        insert_count <= insert_count + 1'b1;
      end
      if (leave) begin
        last_valid[leave_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      insert_order[ins_node] <= insert_count;
    end
    if (leave) begin
      last_point[leave_slot] <= leave_point;
      last_order[leave_slot] <= insert_order[released_node];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      leave && same_slot_before |-> insert_order[released_node] > last_order[leave_slot])
  else
    $error(
        "node %0d left slot %0h ahead of an entry inserted before it", released_node, leave_point
    );

  // SCAN AGAINST ITS HORIZON
  // The scan works from now + R as it was three cycles earlier, so every slot
  // it releases must have ended by then.
  time_t                    horizon_1;
  time_t                    horizon_2;
  time_t                    horizon_3;
  logic  [WHEEL_SLOT_W-1:0] scan_slot_ahead;
  logic  [     POINT_W-1:0] scan_slot_point;
  time_t                    scan_slot_end;

  always_ff @(posedge clk) begin
    horizon_1 <= horizon;
    horizon_2 <= horizon_1;
    horizon_3 <= horizon_2;
  end

  assign scan_slot_ahead = scan_slot - scan_point[WHEEL_SLOT_W-1:0];
  assign scan_slot_point = scan_point + POINT_W'(scan_slot_ahead);
  assign scan_slot_end   = {scan_slot_point + 1'b1, WHEEL_SLOT_SHIFT'(0)};

  assert property (@(posedge clk) disable iff (!rst_n) scan_release |-> time_diff(
      scan_slot_end, horizon_3
  ) <= 0)
  else
    $error("slot %0h released before its end %0h came within the lead", scan_slot, scan_slot_end);

  // SCAN WORDS
  // The current word is held apart from the bitmap and must match it. A jump
  // leaves only empty words behind, counting the commit of the same cycle.
  logic [SCAN_WORDS-1:0] scan_skipped;
  logic [SCAN_WORDS-1:0] scan_filled;

  always_comb begin
    for (int k = 0; k < SCAN_WORDS; k++) begin
      scan_skipped[scan_word_index+SCAN_INDEX_W'(unsigned'(k))] =
          (SCAN_INDEX_W + 1)'(unsigned'(k)) < scan_jump_words;
    end
    scan_filled = scan_summary;
    if (scan_commit) begin
      scan_filled[scan_commit_word] = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) scan_word_bits == scan_bitmap_word)
  else $error("scan word copy %0h differs from bitmap word %0h", scan_word_bits, scan_bitmap_word);

  assert property (@(posedge clk) disable iff (!rst_n)
      scan_jump |-> scan_word_bits == '0 && (scan_skipped & scan_filled) == '0)
  else
    $error(
        "scan jumped %0d words over occupied words %0h", scan_jump_words, scan_skipped & scan_filled
    );

  // LEVEL SPANS
  // Recomputed in full width: an entry placed in a level lies in a slot that
  // level has not passed and within one lap of its point.
  logic [ POINT_W-1:0] direct_offset;
  logic [POINT1_W-1:0] direct_level1_offset;
  logic [POINT2_W-1:0] direct_level2_offset;
  logic [POINT1_W-1:0] level1_insert_point;
  logic [POINT1_W-1:0] level1_insert_offset;
  logic [ POINT_W-1:0] cascade_offset;

  assign direct_offset = stage0_point - scan_point;
  assign direct_level1_offset = stage0_point[POINT_W-1:WHEEL_SLOT_W] - level1_point;
  assign direct_level2_offset = stage0_point[POINT_W-1:2*WHEEL_SLOT_W] - level2_point;
  assign level1_insert_point = level1_from_cascade ? {level2_point, level2_cascade_slot}
      : stage0_point[POINT_W-1:WHEEL_SLOT_W];
  assign level1_insert_offset = level1_insert_point - level1_point;
  assign cascade_offset = {level1_point, level1_cascade_slot} - scan_point;

  assert property (@(posedge clk) disable iff (!rst_n) stage0_valid |-> $onehot(
      {stage0_to_level0, stage0_to_level1, stage0_to_level2}
  ))
  else $error("insert routed to no level or to several");

  assert property (@(posedge clk) disable iff (!rst_n) stage0_to_level0 |->
      direct_offset[POINT_W-1] || direct_offset[POINT_W-2:WHEEL_SLOT_W] == '0)
  else $error("insert routed to level 0 beyond its span, offset %0d", direct_offset);

  assert property (@(posedge clk) disable iff (!rst_n)
      stage0_to_level1 || stage0_to_level2 |-> !direct_level1_offset[POINT1_W-1])
  else $error("insert routed past level 0 into a level-1 slot already cascaded");

  assert property (@(posedge clk) disable iff (!rst_n)
      stage0_to_level2 |-> !direct_level2_offset[POINT2_W-1])
  else $error("insert routed to a level-2 slot already cascaded");

  assert property (@(posedge clk) disable iff (!rst_n)
      level1_insert_valid |-> level1_insert_offset[POINT1_W-1:WHEEL_SLOT_W] == '0)
  else $error("level-1 insert outside its span, offset %0d", level1_insert_offset);

  assert property (@(posedge clk) disable iff (!rst_n) level0_from_cascade |->
      (cascade_offset[POINT_W-1] == level1_cascade_late)
      && (cascade_offset[POINT_W-1] || cascade_offset[POINT_W-2:WHEEL_SLOT_W] == '0))
  else $error("cascade into level 0 outside its span, offset %0d", cascade_offset);

  // LEVEL POSITIONS
  // Level 1 is at most one lap of the fine scan ahead, and level 2 is at most
  // one slot ahead of the level-1 slot above it.
  logic [POINT1_W-1:0] scan_lap_lead;
  logic [POINT2_W-1:0] level1_lap_lead;

  assign scan_lap_lead   = level1_point - scan_point[POINT_W-1:WHEEL_SLOT_W];
  assign level1_lap_lead = level2_point - level1_point[POINT1_W-1:WHEEL_SLOT_W];

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 8
  ) |-> scan_lap_lead[POINT1_W-1] || scan_lap_lead <= 1)
  else $error("level-1 point %0h more than a lap ahead of the scan", level1_point);

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 8
  ) |-> level1_lap_lead <= 1)
  else $error("level-2 point %0h apart from level-1 point %0h", level2_point, level1_point);

  // RELEASED LIST FIFO
  assert property (@(posedge clk) disable iff (!rst_n) list_valid |-> list_stored < LIST_DEPTH)
  else $error("released list FIFO overflow");

endmodule

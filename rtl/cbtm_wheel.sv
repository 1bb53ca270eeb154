// Timing wheel that holds queue entries until their eligible time is within the release lead.
module cbtm_wheel
  import cbtm_pkg::*;
#(
    parameter int NUM_NODES = NUM_QUEUES  // an entry's queue field is its node number
) (
    input logic clk,
    input logic rst_n,
    cbtm_entry_if.sink ins,
    cbtm_entry_if.source released,
    cbtm_cfg_if.user cfg,
    cbtm_time_if.user tm
);

  localparam int NODE_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam int SLOTS = 1 << WHEEL_SLOT_W;
  localparam int POINT_W = TIME_W - WHEEL_SLOT_SHIFT;
  localparam int STEP_W = WHEEL_SLOT_W + 1;
  localparam logic [1:0] WARMUP_DONE = 2'd3;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [WHEEL_SLOT_W-1:0] slot_t;
  typedef logic [POINT_W-1:0] point_t;
  typedef logic [STEP_W-1:0] step_t;

  // Offset of a staged insert after the scan moved on by one step. The top
  // bit is set when the scan has passed the slot.
  function automatic logic [WHEEL_SLOT_W:0] offset_after(slot_t offset, step_t advance);
    logic [STEP_W:0] difference;
    difference = {2'b00, offset} - {1'b0, advance};
    return {difference[STEP_W], difference[WHEEL_SLOT_W-1:0]};
  endfunction

  // BUILD CHECKS
  if (WHEEL_SLOT_SHIFT + 3 * WHEEL_SLOT_W < WHEEL_SPAN_W) begin : g_span_error
    $error("three wheel levels reach only 2^%0d ticks", WHEEL_SLOT_SHIFT + 3 * WHEEL_SLOT_W);
  end

  // HORIZON
  time_t        horizon_time;
  point_t       horizon_point;
  point_t       horizon_step;
  logic   [1:0] warmup;
  logic         running;
  logic         start;

  always_ff @(posedge clk) begin
    horizon_time  <= tm.now + time_t'(cfg.global_cfg.release_lead);
    horizon_point <= point_t'(horizon_time >> WHEEL_SLOT_SHIFT);
    horizon_step  <= point_t'(horizon_time >> WHEEL_SLOT_SHIFT) - horizon_point;
  end

  // The horizon registers need a few cycles after reset before the scan can
  // start from them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warmup  <= '0;
      running <= 1'b0;
    end else begin
      if (!running) begin
        warmup <= warmup + 1'b1;
      end
      if (start) begin
        running <= 1'b1;
      end
    end
  end

  assign start = !running && (warmup == WARMUP_DONE);

  // SCAN
  point_t scan_point;
  step_t  scan_step;
  logic   release_valid;
  slot_t  release_slot;
  logic   commit;
  logic   bypass;
  logic   commit_occupied;
  slot_t  stage2_slot;

  cbtm_wheel_scan u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_point    (horizon_point),
      .running        (running),
      .horizon_step   (horizon_step),
      .hold           (bypass),
      .insert_valid   (commit),
      .insert_slot    (stage2_slot),
      .insert_occupied(commit_occupied),
      .release_valid  (release_valid),
      .release_slot   (release_slot),
      .point          (scan_point),
      .step           (scan_step)
  );

  // LEVEL POSITIONS
  localparam int POINT1_W = POINT_W - WHEEL_SLOT_W;
  localparam int POINT2_W = POINT1_W - WHEEL_SLOT_W;
  localparam int EBITS1_W = WHEEL_SLOT_W;
  localparam int EBITS2_W = 2 * WHEEL_SLOT_W;

  typedef logic [POINT1_W-1:0] point1_t;
  typedef logic [POINT2_W-1:0] point2_t;

  point1_t level1_point;
  point1_t level1_point_before;
  logic    level1_clear;
  logic    level1_parent_done;
  logic    level1_lap_reached;
  point2_t level2_point;
  point2_t level2_point_before;
  logic    level2_clear;
  logic    level2_lap_reached;

  // A finer position is never more than one slot of the coarser level ahead
  // of the coarser point, and never behind the slot before it, so equality
  // with the slot before decides on which side it lies. Level 1 may walk its
  // point once level 2 has moved on from the slot above it, and passes its
  // point once the fine scan has entered that slot's lap.
  assign level2_lap_reached = (level1_point[POINT1_W-1:WHEEL_SLOT_W] != level2_point_before);
  assign level1_parent_done = !level2_lap_reached;
  assign level1_lap_reached = (scan_point[POINT_W-1:WHEEL_SLOT_W] != level1_point_before);

  // INSERT STAGE 0
  // An entry goes to level 0 when its level-1 slot has been cascaded, or when
  // that slot is the one at the level-1 point, holds nothing, and the entry
  // fits level 0. Otherwise it goes to level 1 on the same terms against
  // level 2, and to level 2 last. This keeps entries of one fine slot in
  // insertion order across the levels.
  logic    stage0_valid;
  entry_t  stage0_entry;
  point_t  stage0_offset;
  logic    stage0_late;
  logic    stage0_fits;
  point1_t stage0_level1_offset;
  point2_t stage0_level2_offset;
  logic    stage0_level1_fits;
  logic    stage0_to_level0;
  logic    stage0_to_level1;
  logic    stage0_to_level2;
  logic    stage0_move;

  assign stage0_offset = stage0_entry.eligible[TIME_W-1:WHEEL_SLOT_SHIFT] - scan_point;
  assign stage0_late = stage0_offset[POINT_W-1];
  assign stage0_fits = stage0_late || !(|stage0_offset[POINT_W-2:WHEEL_SLOT_W]);
  assign stage0_level1_offset = stage0_entry.eligible[TIME_W-1:WHEEL_SLOT_SHIFT+WHEEL_SLOT_W]
      - level1_point;
  assign stage0_level2_offset = stage0_entry.eligible[TIME_W-1:WHEEL_SLOT_SHIFT+2*WHEEL_SLOT_W]
      - level2_point;
  assign stage0_level1_fits = !(|stage0_level1_offset[POINT1_W-1:WHEEL_SLOT_W]);

  assign stage0_to_level0 = stage0_valid && (stage0_level1_offset[POINT1_W-1]
      || (stage0_level1_offset == '0 && level1_parent_done && level1_clear && stage0_fits));
  assign stage0_to_level1 = stage0_valid && !stage0_to_level0
      && (stage0_level2_offset[POINT2_W-1]
      || (stage0_level2_offset == '0 && level2_clear && stage0_level1_fits));
  assign stage0_to_level2 = stage0_valid && !stage0_to_level0 && !stage0_to_level1;

  // CASCADE ARBITRATION
  // When a direct insert and a cascade meet on one level, the two take turns,
  // so ready drops for one cycle at a time.
  logic                 level1_cascade_valid;
  logic                 level1_cascade_ready;
  node_t                level1_cascade_node;
  logic  [EBITS1_W-1:0] level1_cascade_ebits;
  logic                 level1_cascade_fits;
  logic                 level1_cascade_late;
  logic                 level2_cascade_valid;
  logic                 level2_cascade_ready;
  node_t                level2_cascade_node;
  logic  [EBITS2_W-1:0] level2_cascade_ebits;
  slot_t                level2_cascade_slot;
  logic                 level2_cascade_fits;
  logic                 scan_lap_before;
  logic                 scan_lap_at;
  logic                 level1_cascade_passed;
  logic                 level0_want_cascade;
  logic                 level0_take_cascade;
  logic                 level0_take_direct;
  logic                 level0_turn;
  logic                 level1_want_cascade;
  logic                 level1_take_cascade;
  logic                 level1_take_direct;
  logic                 level1_turn;

  assign scan_lap_before = !level1_lap_reached;
  assign scan_lap_at = (scan_point[POINT_W-1:WHEEL_SLOT_W] == level1_point);
  assign level1_cascade_passed = level1_cascade_ebits < scan_point[WHEEL_SLOT_W-1:0];
  assign level1_cascade_fits = !scan_lap_before || level1_cascade_passed;
  assign level1_cascade_late = !scan_lap_before && (!scan_lap_at || level1_cascade_passed);

  assign level2_cascade_slot = level2_cascade_ebits[EBITS2_W-1:WHEEL_SLOT_W];
  assign level2_cascade_fits = level2_lap_reached
      || level2_cascade_slot < level1_point[WHEEL_SLOT_W-1:0];

  assign level0_want_cascade = level1_cascade_valid && level1_cascade_fits;
  assign level0_take_cascade = level0_want_cascade && (!stage0_to_level0 || level0_turn);
  assign level0_take_direct = stage0_to_level0 && !level0_take_cascade;
  assign level1_cascade_ready = level0_take_cascade;

  assign level1_want_cascade = level2_cascade_valid && level2_cascade_fits;
  assign level1_take_cascade = level1_want_cascade && (!stage0_to_level1 || level1_turn);
  assign level1_take_direct = stage0_to_level1 && !level1_take_cascade;
  assign level2_cascade_ready = level1_take_cascade;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level0_turn <= 1'b0;
      level1_turn <= 1'b0;
    end else begin
      if (level0_want_cascade && stage0_to_level0) begin
        level0_turn <= !level0_turn;
      end
      if (level1_want_cascade && stage0_to_level1) begin
        level1_turn <= !level1_turn;
      end
    end
  end

  assign stage0_move = level0_take_direct || level1_take_direct || stage0_to_level2;
  assign ins.ready   = running && (!stage0_valid || stage0_move);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage0_valid <= 1'b0;
    end else if (ins.ready) begin
      stage0_valid <= ins.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ins.ready) begin
      stage0_entry <= ins.data;
    end
  end

  // COARSE LEVELS
  cbtm_wheel_coarse #(
      .NUM_NODES(NUM_NODES),
      .EBITS_W  (EBITS1_W),
      .POINT_W  (POINT1_W)
  ) u_level1 (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_point(horizon_point[POINT_W-1:WHEEL_SLOT_W] + 1'b1),
      .running(running),
      .parent_done(level1_parent_done),
      .lap_reached(level1_lap_reached),
      .insert_valid(level1_take_cascade || level1_take_direct),
      .insert_node(level1_take_cascade ? level2_cascade_node : node_t'(stage0_entry.queue)),
      .insert_slot  (level1_take_cascade ? level2_cascade_slot
          : stage0_entry.eligible[WHEEL_SLOT_SHIFT+WHEEL_SLOT_W+:WHEEL_SLOT_W]),
      .insert_ebits (level1_take_cascade ? level2_cascade_ebits[WHEEL_SLOT_W-1:0]
          : stage0_entry.eligible[WHEEL_SLOT_SHIFT+:WHEEL_SLOT_W]),
      .point(level1_point),
      .point_before(level1_point_before),
      .clear(level1_clear),
      .cascade_valid(level1_cascade_valid),
      .cascade_ready(level1_cascade_ready),
      .cascade_node(level1_cascade_node),
      .cascade_ebits(level1_cascade_ebits)
  );

  cbtm_wheel_coarse #(
      .NUM_NODES(NUM_NODES),
      .EBITS_W  (EBITS2_W),
      .POINT_W  (POINT2_W)
  ) u_level2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_point  (horizon_point[POINT_W-1:2*WHEEL_SLOT_W] + 1'b1),
      .running      (running),
      .parent_done  (1'b1),
      .lap_reached  (level2_lap_reached),
      .insert_valid (stage0_to_level2),
      .insert_node  (node_t'(stage0_entry.queue)),
      .insert_slot  (stage0_entry.eligible[WHEEL_SLOT_SHIFT+2*WHEEL_SLOT_W+:WHEEL_SLOT_W]),
      .insert_ebits (stage0_entry.eligible[WHEEL_SLOT_SHIFT+:EBITS2_W]),
      .point        (level2_point),
      .point_before (level2_point_before),
      .clear        (level2_clear),
      .cascade_valid(level2_cascade_valid),
      .cascade_ready(level2_cascade_ready),
      .cascade_node (level2_cascade_node),
      .cascade_ebits(level2_cascade_ebits)
  );

  // INSERT STAGE 1
  // Level 0 takes a direct insert or a level-1 cascade. A cascaded entry's
  // offset from the scan is its slot index less the scan's, because the scan
  // is within a lap of the level-1 point.
  logic stage1_valid;
  logic stage1_late;
  node_t stage1_node;
  slot_t stage1_slot;
  slot_t stage1_offset;
  logic [WHEEL_SLOT_W:0] stage1_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= level0_take_direct || level0_take_cascade;
    end
  end

  always_ff @(posedge clk) begin
    if (level0_take_cascade) begin
      stage1_late   <= level1_cascade_late;
      stage1_node   <= level1_cascade_node;
      stage1_slot   <= level1_cascade_ebits;
      stage1_offset <= level1_cascade_ebits - scan_point[WHEEL_SLOT_W-1:0];
    end else begin
      stage1_late   <= stage0_late;
      stage1_node   <= node_t'(stage0_entry.queue);
      stage1_slot   <= stage0_entry.eligible[WHEEL_SLOT_SHIFT+:WHEEL_SLOT_W];
      stage1_offset <= stage0_offset[WHEEL_SLOT_W-1:0];
    end
  end

  assign stage1_next = offset_after(stage1_offset, scan_step);

  // INSERT STAGE 2
  logic stage2_valid;
  logic stage2_late;
  node_t stage2_node;
  slot_t stage2_offset;
  logic [WHEEL_SLOT_W:0] stage2_next;
  node_t tail_read;
  node_t tail_before;
  logic last_commit;
  slot_t last_commit_slot;
  node_t last_commit_node;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage2_late   <= stage1_late || stage1_next[WHEEL_SLOT_W];
    stage2_node   <= stage1_node;
    stage2_slot   <= stage1_slot;
    stage2_offset <= stage1_next[WHEEL_SLOT_W-1:0];
  end

  // An entry whose slot the scan has already passed goes straight to the
  // list FIFO as a list of its own. It follows every list released before it,
  // so it still leaves after the earlier entries of its slot.
  assign stage2_next = offset_after(stage2_offset, scan_step);
  assign bypass = stage2_valid && (stage2_late || stage2_next[WHEEL_SLOT_W]);
  assign commit = stage2_valid && !bypass;

  // The tail read in stage 1 misses a commit to the same slot in the cycle
  // after it, so that commit is forwarded.
  assign tail_before = (last_commit && last_commit_slot == stage2_slot)
      ? last_commit_node : tail_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_commit <= 1'b0;
    end else begin
      last_commit <= commit;
    end
  end

  always_ff @(posedge clk) begin
    last_commit_slot <= stage2_slot;
    last_commit_node <= stage2_node;
  end

  // SLOT RAMS
  // The insert path and the release path each read their own copy of the
  // tails, written in lockstep.
  node_t head_read;
  node_t release_tail_read;

  cbtm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(NODE_W)
  ) u_heads (
      .clk    (clk),
      .wr_en  (commit && !commit_occupied),
      .wr_addr(stage2_slot),
      .wr_data(stage2_node),
      .rd_en  (release_valid),
      .rd_addr(release_slot),
      .rd_data(head_read)
  );

  cbtm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(NODE_W)
  ) u_insert_tails (
      .clk    (clk),
      .wr_en  (commit),
      .wr_addr(stage2_slot),
      .wr_data(stage2_node),
      .rd_en  (stage1_valid),
      .rd_addr(stage1_slot),
      .rd_data(tail_read)
  );

  cbtm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(NODE_W)
  ) u_release_tails (
      .clk    (clk),
      .wr_en  (commit),
      .wr_addr(stage2_slot),
      .wr_data(stage2_node),
      .rd_en  (release_valid),
      .rd_addr(release_slot),
      .rd_data(release_tail_read)
  );

  // LINK RAM
  logic  link_rd_en;
  node_t link_rd_addr;
  node_t link_rd_data;

  cbtm_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(NODE_W)
  ) u_links (
      .clk    (clk),
      .wr_en  (commit && commit_occupied),
      .wr_addr(tail_before),
      .wr_data(stage2_node),
      .rd_en  (link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data)
  );

  // PAYLOAD RAM
  logic   payload_rd_en;
  node_t  payload_rd_addr;
  entry_t payload_rd_data;

  cbtm_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH($bits(entry_t))
  ) u_payload (
      .clk    (clk),
      .wr_en  (stage0_move),
      .wr_addr(node_t'(stage0_entry.queue)),
      .wr_data(stage0_entry),
      .rd_en  (payload_rd_en),
      .rd_addr(payload_rd_addr),
      .rd_data(payload_rd_data)
  );

  // RELEASED LISTS
  // A slot released in the same cycle as a commit into it takes the new node
  // as its tail, and as its head too when the commit found the slot empty.
  logic  list_valid;
  logic  list_from_slot;
  logic  list_from_bypass;
  logic  list_forward;
  logic  list_forward_head;
  node_t list_node;
  node_t list_head;
  node_t list_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_from_slot   <= 1'b0;
      list_from_bypass <= 1'b0;
    end else begin
      list_from_slot   <= release_valid;
      list_from_bypass <= bypass;
    end
  end

  always_ff @(posedge clk) begin
    list_node         <= stage2_node;
    list_forward      <= commit && (stage2_slot == release_slot);
    list_forward_head <= !commit_occupied;
  end

  assign list_valid = list_from_slot || list_from_bypass;
  assign list_head = (list_from_bypass || (list_forward && list_forward_head))
      ? list_node : head_read;
  assign list_tail = (list_from_bypass || list_forward) ? list_node : release_tail_read;

  // DRAIN
  cbtm_wheel_drain #(
      .NUM_NODES(NUM_NODES)
  ) u_drain (
      .clk            (clk),
      .rst_n          (rst_n),
      .list_valid     (list_valid),
      .list_head      (list_head),
      .list_tail      (list_tail),
      .link_rd_en     (link_rd_en),
      .link_rd_addr   (link_rd_addr),
      .link_rd_data   (link_rd_data),
      .payload_rd_en  (payload_rd_en),
      .payload_rd_addr(payload_rd_addr),
      .payload_rd_data(payload_rd_data),
      .out_valid      (released.valid),
      .out_ready      (released.ready),
      .out_data       (released.data)
  );


endmodule

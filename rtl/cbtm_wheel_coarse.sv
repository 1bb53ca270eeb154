// Coarse timing wheel level with its slot lists, occupancy and cascade walk.
module cbtm_wheel_coarse
  import cbtm_pkg::*;
#(
    parameter int NUM_NODES = NUM_QUEUES,
    parameter int EBITS_W = WHEEL_SLOT_W,  // eligible-time bits kept for the next cascade
    parameter int POINT_W = TIME_W - WHEEL_SLOT_SHIFT - WHEEL_SLOT_W,
    localparam int NODE_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1,
    localparam int SLOTS = 1 << WHEEL_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // CONTROL
    input logic               start,
    input logic [POINT_W-1:0] start_point,
    input logic               running,
    input logic               parent_done,  // the coarser slot above point has been cascaded
    input logic               lap_reached,  // every entry of point fits the finer level

    // INSERT
    input logic                    insert_valid,
    input logic [      NODE_W-1:0] insert_node,
    input logic [WHEEL_SLOT_W-1:0] insert_slot,
    input logic [     EBITS_W-1:0] insert_ebits,

    // POSITION
    output logic [POINT_W-1:0] point,         // slot being cascaded, or the next one
    output logic [POINT_W-1:0] point_before,  // point - 1
    output logic               clear,         // point has no entry here and none on its way

    // CASCADE
    output logic               cascade_valid,
    input  logic               cascade_ready,
    output logic [ NODE_W-1:0] cascade_node,
    output logic [EBITS_W-1:0] cascade_ebits
);

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [WHEEL_SLOT_W-1:0] slot_t;

  typedef struct packed {
    node_t              node;
    logic [EBITS_W-1:0] ebits;
  } item_t;

  slot_t point_slot;

  assign point_slot = point[WHEEL_SLOT_W-1:0];

  // INSERT STAGE 1
  logic                stage1_valid;
  node_t               stage1_node;
  slot_t               stage1_slot;
  logic  [EBITS_W-1:0] stage1_ebits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= insert_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_node  <= insert_node;
    stage1_slot  <= insert_slot;
    stage1_ebits <= insert_ebits;
  end

  // INSERT STAGE 2
  logic                stage2_valid;
  node_t               stage2_node;
  slot_t               stage2_slot;
  logic  [EBITS_W-1:0] stage2_ebits;
  logic                commit_occupied;
  node_t               tail_read;
  node_t               tail_before;
  logic                last_commit;
  slot_t               last_commit_slot;
  node_t               last_commit_node;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
      last_commit  <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
      last_commit  <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage2_node      <= stage1_node;
    stage2_slot      <= stage1_slot;
    stage2_ebits     <= stage1_ebits;
    last_commit_slot <= stage2_slot;
    last_commit_node <= stage2_node;
  end

  // The tail read in stage 1 misses a commit to the same slot in the cycle
  // after it, so that commit is forwarded.
  assign tail_before = (last_commit && last_commit_slot == stage2_slot)
      ? last_commit_node : tail_read;

  // OCCUPANCY
  // A take never meets a commit to its slot, so each bit has one writer per cycle.
  logic [SLOTS-1:0] occupied;
  logic             take;

  assign commit_occupied = occupied[stage2_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
    end else begin
      if (stage2_valid) begin
        occupied[stage2_slot] <= 1'b1;
      end
      if (take) begin
        occupied[point_slot] <= 1'b0;
      end
    end
  end

  // SLOT RAMS
  item_t head_read;
  node_t take_tail;

  cbtm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(item_t))
  ) u_heads (
      .clk    (clk),
      .wr_en  (stage2_valid && !commit_occupied),
      .wr_addr(stage2_slot),
      .wr_data({stage2_node, stage2_ebits}),
      .rd_en  (take),
      .rd_addr(point_slot),
      .rd_data(head_read)
  );

  cbtm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(NODE_W)
  ) u_insert_tails (
      .clk    (clk),
      .wr_en  (stage2_valid),
      .wr_addr(stage2_slot),
      .wr_data(stage2_node),
      .rd_en  (stage1_valid),
      .rd_addr(stage1_slot),
      .rd_data(tail_read)
  );

  cbtm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(NODE_W)
  ) u_take_tails (
      .clk    (clk),
      .wr_en  (stage2_valid),
      .wr_addr(stage2_slot),
      .wr_data(stage2_node),
      .rd_en  (take),
      .rd_addr(point_slot),
      .rd_data(take_tail)
  );

  // LINK RAM
  logic  link_rd_en;
  item_t link_read;

  cbtm_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH($bits(item_t))
  ) u_links (
      .clk    (clk),
      .wr_en  (stage2_valid && commit_occupied),
      .wr_addr(tail_before),
      .wr_data({stage2_node, stage2_ebits}),
      .rd_en  (link_rd_en),
      .rd_addr(cascade_node),
      .rd_data(link_read)
  );

  // TAKE
  // The list of the slot at point is taken whole and walked to the tail read
  // with it. Later inserts into that slot start a new list, taken afterwards.
  logic walk_valid;
  logic walk_from_link;
  logic list_end;

  assign take = running && !walk_valid && occupied[point_slot] && parent_done
      && !(stage2_valid && stage2_slot == point_slot);

  // WALK
  // The head, tail and link read registers hold their words until the next
  // read, so a candidate simply waits while the finer level refuses it.
  assign cascade_valid = walk_valid;
  assign cascade_node = walk_from_link ? link_read.node : head_read.node;
  assign cascade_ebits = walk_from_link ? link_read.ebits : head_read.ebits;
  assign list_end = (cascade_node == take_tail);
  assign link_rd_en = cascade_valid && cascade_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid     <= 1'b0;
      walk_from_link <= 1'b0;
    end else if (take) begin
      walk_valid     <= 1'b1;
      walk_from_link <= 1'b0;
    end else if (cascade_valid && cascade_ready) begin
      walk_valid     <= !list_end;
      walk_from_link <= 1'b1;
    end
  end

  // POSITION
  // Point passes a slot only once nothing of it is left here or in flight,
  // so an insert routed to this level always lands in a slot not yet passed.
  logic advance;

  assign clear = !occupied[point_slot] && !walk_valid
      && !(stage1_valid && stage1_slot == point_slot)
      && !(stage2_valid && stage2_slot == point_slot);
  assign advance = running && clear && parent_done && lap_reached;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      point        <= '0;
      point_before <= '0;
    end else if (start) begin
      point        <= start_point;
      point_before <= start_point - 1'b1;
    end else if (advance) begin
      point        <= point + 1'b1;
      point_before <= point;
    end
  end

endmodule

// Heap invariants of one class: no overflow, sorted root and node pairs, and a root that never moves back on delete.
module cbtm_sched_heap_checker
  import cbtm_pkg::*;
#(
    parameter  int LEVELS    = 8,
    localparam int ROOT_ITEMS = 4,
    localparam int SUBTREE_W = LEVELS,
    localparam int ITEM_W    = 2 * TIME_W + QUEUE_W,
    localparam int NODE_W    = 2 * ITEM_W + 2 * SUBTREE_W
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           extract,
    input logic                           root_valid,
    input logic                           leaf_insert,
    input logic                           leaf_full,
    input logic [                    2:0] root_held,
    input logic [ROOT_ITEMS*2*TIME_W-1:0] root_keys,
    input logic                           root_delete,
    input logic [           2*TIME_W-1:0] next_root_key,
    input logic [           2*TIME_W-1:0] root_last_key,
    input logic [                    1:0] root_next_op,
    input logic [           2*TIME_W-1:0] root_carried_key,
    input logic                           write_en        [LEVELS],
    input logic [                    1:0] stage_op        [LEVELS],
    input logic [                    1:0] stage_held      [LEVELS],
    input logic [             NODE_W-1:0] write_node      [LEVELS],
    input logic [                    1:0] next_op         [LEVELS],
    input logic [             ITEM_W-1:0] next_item       [LEVELS]
);

  // Node layout: item 1, item 0, then the two subtree counts. An item is its
  // key above its queue.
  localparam int ITEM0_KEY_LSB = 2 * SUBTREE_W + QUEUE_W;
  localparam int ITEM1_KEY_LSB = ITEM0_KEY_LSB + ITEM_W;
  localparam logic [1:0] TWO_ITEMS = 2'd2;
  localparam logic [2:0] ROOT_FULL = 3'(ROOT_ITEMS);
  localparam logic [1:0] OP_INSERT = 2'd1;
  localparam logic [1:0] OP_DELETE = 2'd2;
  localparam logic [1:0] OP_REPLACE = 2'd3;

  function automatic logic key_precedes(logic [2*TIME_W-1:0] a, logic [2*TIME_W-1:0] b);
    time_t a_due;
    time_t b_due;
    logic signed [TIME_W-1:0] due_diff;
    logic signed [TIME_W-1:0] tie_diff;
    a_due    = a[2*TIME_W-1:TIME_W];
    b_due    = b[2*TIME_W-1:TIME_W];
    due_diff = time_diff(a_due, b_due);
    tie_diff = time_diff(a[TIME_W-1:0], b[TIME_W-1:0]);
    return (a_due == b_due) ? tie_diff[TIME_W-1] : due_diff[TIME_W-1];
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) extract |-> root_valid)
  else $error("extract from an empty heap");

  assert property (@(posedge clk) disable iff (!rst_n) !(leaf_insert && leaf_full))
  else $error("insert reached a full leaf");

  // ROOT
  logic [2*TIME_W-1:0] root_key[ROOT_ITEMS];

  for (genvar i = 0; i < ROOT_ITEMS; i++) begin : g_root_key
    assign root_key[i] = root_keys[i*2*TIME_W+:2*TIME_W];
  end

  for (genvar i = 0; i + 1 < ROOT_ITEMS; i++) begin : g_root
    assert property (@(posedge clk) disable iff (!rst_n) int'(root_held) > i + 1 |-> key_precedes(
        root_key[i], root_key[i+1]
    ))
    else $error("root items %0d and %0d out of order", i, i + 1);
  end

  assert property (@(posedge clk) disable iff (!rst_n) root_held <= ROOT_FULL)
  else $error("root holds more than %0d items", ROOT_ITEMS);

  // Every item of the root precedes the subtrees, so the root never moves
  // backwards on a plain delete.
  assert property (@(posedge clk) disable iff (!rst_n)
      root_delete && root_held > 3'd1 |-> !key_precedes(
      next_root_key, root_key[0]
  ))
  else $error("heap order broken below the root");

  assert property (@(posedge clk) disable iff (!rst_n)
      root_next_op == OP_INSERT || root_next_op == OP_REPLACE |-> root_held == ROOT_FULL
      && key_precedes(
      root_last_key, root_carried_key
  ))
  else $error("item carried below a root it precedes");

  // Every node written with two items keeps them in order, and an item
  // carried further down never precedes what stays behind. A node keeps two
  // items after an insert into a non-empty node, a delete that pulls an item
  // up from below, and a replace of a full node.
  for (genvar level = 1; level < LEVELS; level++) begin : g_level
    logic [2*TIME_W-1:0] first_key;
    logic [2*TIME_W-1:0] second_key;
    logic [2*TIME_W-1:0] carried_key;
    logic                carries;
    logic                two_items;

    assign first_key = write_node[level][ITEM0_KEY_LSB+:2*TIME_W];
    assign second_key = write_node[level][ITEM1_KEY_LSB+:2*TIME_W];
    assign carried_key = next_item[level][QUEUE_W+:2*TIME_W];
    assign carries = next_op[level] == OP_INSERT || next_op[level] == OP_REPLACE;

    always_comb begin
      case (stage_op[level])
        OP_INSERT:  two_items = stage_held[level] != '0;
        OP_DELETE:  two_items = next_op[level] == OP_DELETE;
        OP_REPLACE: two_items = stage_held[level] == TWO_ITEMS;
        default:    two_items = 1'b0;
      endcase
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        write_en[level] && two_items |-> key_precedes(
        first_key, second_key
    ))
    else $error("level %0d node pair out of order", level);

    assert property (@(posedge clk) disable iff (!rst_n)
        write_en[level] && carries |-> key_precedes(
        second_key, carried_key
    ))
    else $error("level %0d carried item precedes the node it leaves", level);
  end

endmodule

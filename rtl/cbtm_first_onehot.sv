// Lowest set bit of a vector as a one-hot vector, granted down a tree of two-input nodes.
module cbtm_first_onehot #(
    parameter int WIDTH = 512
) (
    input  logic [WIDTH-1:0] bits,
    output logic             found,
    output logic [WIDTH-1:0] first
);

  // Node n of level l covers bits n * 2^l up to (n + 1) * 2^l - 1. The any
  // flags are formed from the leaves up, and the grant goes from the root
  // down to the left child, or to the right child when the left one is empty.
  localparam int LEVELS = $clog2(WIDTH);

  if (WIDTH != (1 << LEVELS)) begin : g_width_error
    $error("cbtm_first_onehot needs a power of two width, got %0d", WIDTH);
  end

  if (LEVELS == 0) begin : g_single
    assign found = bits[0];
    assign first = bits;
  end else begin : g_tree
    for (genvar level = 0; level <= LEVELS; level++) begin : g_level
      localparam int NODES = WIDTH >> level;
      logic [NODES-1:0] any;
      logic [NODES-1:0] grant;

      if (level == 0) begin : g_leaf
        assign any = bits;
      end else begin : g_join
        for (genvar node = 0; node < NODES; node++) begin : g_node
          assign any[node] = g_level[level-1].any[2*node] || g_level[level-1].any[2*node+1];
        end
      end

      if (level == LEVELS) begin : g_root
        assign grant = 1'b1;
      end else begin : g_split
        for (genvar node = 0; node < NODES; node++) begin : g_node
          if (node % 2 == 0) begin : g_left
            assign grant[node] = g_level[level+1].grant[node/2];
          end else begin : g_right
            assign grant[node] = g_level[level+1].grant[node/2] && !any[node-1];
          end
        end
      end
    end

    assign found = g_level[LEVELS].any[0];
    assign first = bits & g_level[0].grant;
  end

endmodule

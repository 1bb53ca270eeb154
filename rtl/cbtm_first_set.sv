// Lowest set bit of a vector, found by a tree of two-input selects.
module cbtm_first_set #(
    parameter  int WIDTH   = 512,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] bits,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  // A priority chain over every bit is as deep as the vector is wide, so the
  // vector is halved level by level instead. Node n of level l covers bits
  // n * 2^l up to (n + 1) * 2^l - 1 and keeps the offset of its lowest set bit.
  localparam int LEVELS = $clog2(WIDTH);

  if (WIDTH != (1 << LEVELS)) begin : g_width_error
    $error("cbtm_first_set needs a power of two width, got %0d", WIDTH);
  end

  if (LEVELS == 0) begin : g_single
    assign found = bits[0];
    assign index = '0;
  end else begin : g_tree
    for (genvar level = 0; level <= LEVELS; level++) begin : g_level
      localparam int NODES = WIDTH >> level;
      logic [NODES-1:0] any;
      logic [INDEX_W-1:0] offset[NODES];

      if (level == 0) begin : g_leaf
        assign any = bits;
        for (genvar node = 0; node < NODES; node++) begin : g_node
          assign offset[node] = '0;
        end
      end else begin : g_join
        localparam logic [INDEX_W-1:0] HALF = INDEX_W'(1) << (level - 1);
        for (genvar node = 0; node < NODES; node++) begin : g_node
          assign any[node] = g_level[level-1].any[2*node] || g_level[level-1].any[2*node+1];
          assign offset[node] = g_level[level-1].any[2*node] ? g_level[level-1].offset[2*node]
              : (g_level[level-1].offset[2*node+1] | HALF);
        end
      end
    end

    assign found = g_level[LEVELS].any[0];
    assign index = g_level[LEVELS].offset[0];
  end

endmodule

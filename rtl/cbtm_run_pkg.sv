// Widths and types of the run slot units.
package cbtm_run_pkg;
  import cbtm_pkg::*;

  localparam int RUN_OFFSET_W = 52;  // signed offset from now, past the largest tau twice over
  localparam int RUN_POINT_W = RUN_OFFSET_W + FRAC_W;

  typedef logic signed [RUN_OFFSET_W-1:0] run_offset_t;
  typedef logic signed [RUN_POINT_W-1:0] run_point_t;  // with FRAC_W fraction bits

  localparam int RING_INDEX_W = $clog2(RING_DEPTH);

  typedef logic [RING_INDEX_W-1:0] ring_index_t;
  typedef logic [RING_INDEX_W:0] ring_pointer_t;  // modulo twice the depth

  localparam int RING_WINDOW = 8;  // entries from the head on kept in flops

  // One word of the ring RAM
  typedef struct packed {
    handle_t  handle;
    len_t     len;
    desc_t    link;
    len_t     next_len;
    logic     link_valid;
    product_t sustain;
    product_t peak;
  } ring_entry_t;
endpackage

// Read arbiter and shared product multipliers of the run slots.
module cbtm_run_reads
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
#(
    parameter int SLOTS = RUN_SLOTS
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [OVERHEAD_W-1:0] overhead,

    // Read requests of the rings
    input  logic        [RUN_SLOTS-1:0] ring_read_valid,
    input  desc_t                       ring_read_desc  [RUN_SLOTS],
    input  run_number_t                 ring_read_run   [RUN_SLOTS],
    input  more_t                       ring_read_behind[RUN_SLOTS],
    output logic        [RUN_SLOTS-1:0] read_grant,

    output logic        read_valid,
    output run_slot_t   read_slot,
    output desc_t       read_desc,
    output run_number_t read_run,
    output more_t       read_behind,
    input  logic        read_ready,

    // New records of the rings and their products
    input  logic        [RUN_SLOTS-1:0] ring_written,
    input  ring_index_t                 ring_written_index[RUN_SLOTS],
    input  len_t                        ring_written_len  [RUN_SLOTS],
    input  interval_t                   slot_sustain      [RUN_SLOTS],
    input  interval_t                   slot_peak         [RUN_SLOTS],
    output logic                        product_valid,
    output run_slot_t                   product_slot,
    output ring_index_t                 product_index,
    output product_t                    product_sustain,
    output product_t                    product_peak
);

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
  // Fixed priority from a rotating start, one read per cycle. The request
  // valid bits come from registers, and only the descriptor of a direct
  // read comes from the store's response.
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
    read_valid  = found;
    read_desc   = ring_read_desc[read_slot];
    read_run    = ring_read_run[read_slot];
    read_behind = ring_read_behind[read_slot];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_turn <= '0;
    end else if (read_valid && read_ready) begin
      read_turn <= read_slot + 1'b1;
    end
  end

endmodule

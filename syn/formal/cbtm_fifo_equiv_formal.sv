// The RAM form of the FIFO against the flop form, driven alike.
module cbtm_fifo_equiv_formal #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 2,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  logic             flop_in_ready;
  logic             flop_out_valid;
  logic [WIDTH-1:0] flop_out_data;
  logic [CNT_W-1:0] flop_count;
  logic             ram_in_ready;
  logic             ram_out_valid;
  logic [WIDTH-1:0] ram_out_data;
  logic [CNT_W-1:0] ram_count;

  // DUTS
  cbtm_fifo #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .RAM_MIN_BITS(DEPTH * WIDTH + 1)
  ) u_flops (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (flop_in_ready),
      .in_data  (in_data),
      .out_valid(flop_out_valid),
      .out_ready(out_ready),
      .out_data (flop_out_data),
      .count    (flop_count)
  );

  cbtm_fifo #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .RAM_MIN_BITS(0)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (ram_in_ready),
      .in_data  (in_data),
      .out_valid(ram_out_valid),
      .out_ready(out_ready),
      .out_data (ram_out_data),
      .count    (ram_count)
  );

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (started && rst_n) begin
      ap_in_ready : assert (ram_in_ready == flop_in_ready);
      ap_out_valid : assert (ram_out_valid == flop_out_valid);
      ap_count : assert (ram_count == flop_count);
      ap_out_data : assert (!flop_out_valid || (ram_out_data == flop_out_data));
    end
  end
`endif

endmodule

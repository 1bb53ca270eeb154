// Random stimulus for the stream harnesses, with the concurrent checkers bound.
module cbtm_stream_formal_tb;

  localparam int CYCLES = 200_000;
  localparam int WIDTH = 2;

  logic clk = 1'b0;
  logic rst_n;
  logic [3:0] in_valid;
  logic [3:0] out_ready;
  logic [3:0] mark;
  logic [WIDTH-1:0] other_data[4];
  int unsigned second_pops[4];

  always #5 clk = ~clk;

  // HARNESSES
  cbtm_stream_formal #(
      .SKID (1'b0),
      .DEPTH(4),
      .WIDTH(WIDTH)
  ) u_fifo4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid[0]),
      .other_data  (other_data[0]),
      .out_ready   (out_ready[0]),
      .mark        (mark[0]),
      .first_value (2'd0),
      .second_value(2'd1)
  );

  cbtm_stream_formal #(
      .SKID (1'b0),
      .DEPTH(3),
      .WIDTH(WIDTH)
  ) u_fifo3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid[1]),
      .other_data  (other_data[1]),
      .out_ready   (out_ready[1]),
      .mark        (mark[1]),
      .first_value (2'd0),
      .second_value(2'd1)
  );

  cbtm_stream_formal #(
      .SKID (1'b1),
      .WIDTH(WIDTH)
  ) u_skid (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid[2]),
      .other_data  (other_data[2]),
      .out_ready   (out_ready[2]),
      .mark        (mark[2]),
      .first_value (2'd0),
      .second_value(2'd1)
  );

  cbtm_stream_formal #(
      .SKID        (1'b0),
      .DEPTH       (5),
      .WIDTH       (WIDTH),
      .RAM_MIN_BITS(0)
  ) u_fifo_ram5 (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid[3]),
      .other_data  (other_data[3]),
      .out_ready   (out_ready[3]),
      .mark        (mark[3]),
      .first_value (2'd0),
      .second_value(2'd1)
  );

  // STIMULUS
  initial begin
    void'($urandom(32'd7));
    rst_n = 1'b0;
    in_valid = '0;
    out_ready = '0;
    mark = '0;
    for (int i = 0; i < 4; i++) begin
      other_data[i]  = 2'd2;
      second_pops[i] = 0;
    end
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = ($urandom_range(4999) != 0);
      for (int i = 0; i < 4; i++) begin
        in_valid[i] = ($urandom_range(3) != 0);
        out_ready[i] = ($urandom_range(3) != 0);
        mark[i] = ($urandom_range(7) == 0);
        other_data[i] = 2'd2 + WIDTH'($urandom_range(1));
      end
    end

    if (second_pops[0] == 0 || second_pops[1] == 0 || second_pops[2] == 0 || second_pops[3] == 0)
    begin
      $error("a tracked token pair never completed");
    end
    $display("stream harness: %0d cycles, second-token pops %0d %0d %0d %0d", CYCLES,
             second_pops[0], second_pops[1], second_pops[2], second_pops[3]);
    $finish;
  end

  always_ff @(posedge clk) begin
    if (u_fifo4.second_pop) second_pops[0] <= second_pops[0] + 1;
    if (u_fifo3.second_pop) second_pops[1] <= second_pops[1] + 1;
    if (u_skid.second_pop) second_pops[2] <= second_pops[2] + 1;
    if (u_fifo_ram5.second_pop) second_pops[3] <= second_pops[3] + 1;
  end

endmodule

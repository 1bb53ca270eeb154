// Synchronous FIFO with valid/ready on both sides, in flops or in a RAM by size.
module cbtm_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int RAM_MIN_BITS = 2048,  // smallest FIFO kept in a RAM
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [CNT_W-1:0] count
);

  // Both forms have the same ports and the same cycle behaviour, so a unit
  // never sees which one it got.
  localparam bit IN_RAM = (DEPTH >= 4) && (WIDTH * DEPTH >= RAM_MIN_BITS);

  if (IN_RAM) begin : g_ram

    cbtm_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

  end else begin : g_flops

    localparam logic [CNT_W-1:0] FULL = CNT_W'(unsigned'(DEPTH));
    localparam logic [PTR_W-1:0] LAST = PTR_W'(unsigned'(DEPTH - 1));

    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_W-1:0] wr_ptr;
    logic [PTR_W-1:0] rd_ptr;
    logic push;
    logic pop;

    assign in_ready = (count != FULL);
    assign out_valid = (count != '0);
    assign out_data = mem[rd_ptr];
    assign push = in_valid && in_ready;
    assign pop = out_valid && out_ready;

    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr] <= in_data;
      end
    end

    // POINTERS
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
        count  <= '0;
      end else begin
        if (push) begin
          wr_ptr <= (wr_ptr == LAST) ? '0 : wr_ptr + 1'b1;
        end
        if (pop) begin
          rd_ptr <= (rd_ptr == LAST) ? '0 : rd_ptr + 1'b1;
        end
        count <= count + CNT_W'(push) - CNT_W'(pop);
      end
    end

  end

endmodule

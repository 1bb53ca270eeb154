// Occupancy rules of the RAM-backed FIFO.
module cbtm_fifo_ram_checker #(
    parameter int DEPTH = 8,
    localparam int CNT_W = $clog2(DEPTH + 1),
    localparam int RAM_DEPTH = DEPTH - 2,
    localparam int ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1,
    localparam int RAM_CNT_W = $clog2(RAM_DEPTH + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          1:0] held,
    input logic                 read_pending,
    input logic                 bypass,
    input logic                 ram_write,
    input logic                 ram_read,
    input logic [   ADDR_W-1:0] wr_addr,
    input logic [   ADDR_W-1:0] rd_addr,
    input logic [RAM_CNT_W-1:0] ram_count,
    input logic                 out_valid,
    input logic [    CNT_W-1:0] count
);

  localparam logic [RAM_CNT_W-1:0] RAM_FULL = RAM_CNT_W'(unsigned'(RAM_DEPTH));

  logic [2:0] booked;

  assign booked = 3'(held) + 3'(read_pending);

  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= RAM_FULL)
  else $error("FIFO RAM count past its depth");
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write |-> ram_count != RAM_FULL || ram_read)
  else $error("FIFO RAM written while full");
  assert property (@(posedge clk) disable iff (!rst_n) booked + 3'(bypass) <= 3'd3)
  else $error("FIFO output registers overbooked");
  assert property (@(posedge clk) disable iff (!rst_n) ram_count != '0 |-> booked >= 3'd2)
  else $error("FIFO RAM holds a word while the output registers run low");
  assert property (@(posedge clk) disable iff (!rst_n) CNT_W'(ram_count) + CNT_W'(booked) == count)
  else $error("FIFO count differs from the words held");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
  else $error("FIFO output valid differs from a non-zero count");
  assert property (@(posedge clk) disable iff (!rst_n) ram_write && ram_read |-> wr_addr != rd_addr)
  else $error("FIFO RAM read of the word written in the same cycle");

endmodule

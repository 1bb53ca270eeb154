// Walks released slot lists and reads out one entry per cycle.
module cbtm_wheel_drain
  import cbtm_pkg::*;
#(
    parameter int NUM_NODES = NUM_QUEUES,
    localparam int NODE_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1
) (
    input logic clk,
    input logic rst_n,

    // RELEASED LISTS
    input logic              list_valid,
    input logic [NODE_W-1:0] list_head,
    input logic [NODE_W-1:0] list_tail,

    // LINK RAM READ PORT
    output logic              link_rd_en,
    output logic [NODE_W-1:0] link_rd_addr,
    input  logic [NODE_W-1:0] link_rd_data,

    // PAYLOAD RAM READ PORT
    output logic                payload_rd_en,
    output logic   [NODE_W-1:0] payload_rd_addr,
    input  entry_t              payload_rd_data,

    // RELEASED ENTRIES
    output logic   out_valid,
    input  logic   out_ready,
    output entry_t out_data
);

  logic              next_valid;
  logic              next_ready;
  logic [NODE_W-1:0] next_head;
  logic [NODE_W-1:0] next_tail;

  logic              walk_valid;
  logic              walk_from_link;  // the node to read is the last link read
  logic [NODE_W-1:0] walk_node;
  logic [NODE_W-1:0] walk_tail;
  logic [NODE_W-1:0] node;
  logic              list_end;
  logic              issue;
  logic              read_valid;
  logic              read_taken;

  // LIST FIFO
  cbtm_wheel_list_fifo #(
      .DEPTH(NUM_NODES),
      .WIDTH(2 * NODE_W)
  ) u_lists (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (list_valid),
      .in_data  ({list_head, list_tail}),
      .out_valid(next_valid),
      .out_ready(next_ready),
      .out_data ({next_head, next_tail})
  );

  // WALK
  assign node = walk_from_link ? link_rd_data : walk_node;
  assign list_end = (node == walk_tail);
  assign issue = walk_valid && (!read_valid || read_taken);
  assign next_ready = next_valid && (!walk_valid || (issue && list_end));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid     <= 1'b0;
      walk_from_link <= 1'b0;
      read_valid     <= 1'b0;
    end else begin
      read_valid <= issue || (read_valid && !read_taken);
      if (next_ready) begin
        walk_valid     <= 1'b1;
        walk_from_link <= 1'b0;
      end else if (issue) begin
        walk_valid     <= !list_end;
        walk_from_link <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (next_ready) begin
      walk_node <= next_head;
      walk_tail <= next_tail;
    end
  end

  // READS
  assign link_rd_en = issue;
  assign link_rd_addr = node;
  assign payload_rd_en = issue;
  assign payload_rd_addr = node;

  // OUTPUT
  // The payload and link read registers hold their words until the next
  // read, so the walk simply waits while the output is blocked.
  cbtm_skid #(
      .WIDTH($bits(entry_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (read_taken),
      .in_data  (payload_rd_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

endmodule

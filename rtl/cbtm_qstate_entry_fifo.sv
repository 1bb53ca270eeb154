// Entry FIFO that takes up to two entries per cycle and hands out one, stored in two RAM banks.
module cbtm_qstate_entry_fifo
  import cbtm_pkg::*;
#(
    parameter  int DEPTH = 20,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Writes, first before second when both are valid
    input logic   first_valid,
    input entry_t first_data,
    input logic   second_valid,
    input entry_t second_data,

    output logic               out_valid,
    input  logic               out_ready,
    output entry_t             out_data,
    output logic   [CNT_W-1:0] count
);

  // Entries go to the RAM banks in turn, so two writes in one cycle always
  // land in different banks. A small flop buffer in front of the output
  // keeps the registered RAM read off the unobstructed path: an entry that
  // finds the RAM empty goes straight into it. The second writer is also
  // presented in its own cycle when the FIFO is empty, and is kept only if
  // the output does not take it.
  localparam int BANK_DEPTH = (DEPTH + 1) / 2;
  localparam int SEQ_W = $clog2(2 * BANK_DEPTH);
  localparam int BANK_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int BUF_DEPTH = 3;  // output entry, one read in flight, one more
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam logic [SEQ_W-1:0] LAST_SEQ = SEQ_W'(2 * BANK_DEPTH - 1);

  typedef logic [BUF_CNT_W-1:0] buf_count_t;

  localparam buf_count_t BUF_FULL = buf_count_t'(BUF_DEPTH);

  function automatic logic [SEQ_W-1:0] advance(logic [SEQ_W-1:0] seq);
    return (seq == LAST_SEQ) ? '0 : seq + 1'b1;
  endfunction

  // OUTPUT BUFFER
  entry_t                 buffer       [BUF_DEPTH];
  logic   [BUF_CNT_W-1:0] buffer_count;
  logic                   pop;

  logic                   bypass;
  logic                   bypass_taken;

  assign out_valid = (buffer_count != '0) || bypass;
  assign out_data = (buffer_count != '0) ? buffer[0] : second_data;
  assign pop = (buffer_count != '0) && out_ready;
  assign bypass_taken = bypass && out_ready;

  // RAM STATE
  logic   [    SEQ_W-1:0] wr_seq;
  logic   [    SEQ_W-1:0] rd_seq;
  logic   [    CNT_W-1:0] ram_count;
  logic                   read_valid;  // read issued last cycle
  logic                   read_bank;

  // Entries bypass the RAM only when nothing older is stored or on its way
  // out of it. The pop of this cycle is not counted, to keep the output
  // handshake out of the write decision.
  logic                   ram_empty;
  logic   [BUF_CNT_W-1:0] room;
  logic                   first_direct;
  logic                   second_direct;
  logic                   first_store;
  logic                   second_store;

  assign ram_empty = (ram_count == '0) && !read_valid;
  assign room = BUF_FULL - buffer_count;
  assign first_direct = first_valid && ram_empty && (room != '0);
  assign second_direct = second_valid && ram_empty
      && (room > buf_count_t'(first_valid));
  assign first_store = first_valid && !first_direct;
  assign second_store = second_valid && !second_direct;
  assign bypass = second_valid && ram_empty && (buffer_count == '0);

  // BANK WRITES
  logic             bank_wr_en  [2];
  logic [BANK_W-1:0] bank_wr_addr[2];
  entry_t           bank_wr_data[2];
  logic [SEQ_W-1:0] second_seq;

  assign second_seq = first_store ? advance(wr_seq) : wr_seq;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_wr_en[b] = 1'b0;
      bank_wr_addr[b] = '0;
      bank_wr_data[b] = first_data;
    end
    if (first_store) begin
      bank_wr_en[wr_seq[0]] = 1'b1;
      bank_wr_addr[wr_seq[0]] = BANK_W'(wr_seq >> 1);
      bank_wr_data[wr_seq[0]] = first_data;
    end
    if (second_store) begin
      bank_wr_en[second_seq[0]] = 1'b1;
      bank_wr_addr[second_seq[0]] = BANK_W'(second_seq >> 1);
      bank_wr_data[second_seq[0]] = second_data;
    end
  end

  // BANK READS
  // One read per cycle while the buffer has room for everything in flight.
  logic   read_issue;
  entry_t bank_rd_data[2];
  entry_t read_data;

  assign read_issue = (ram_count != '0)
      && (buffer_count + buf_count_t'(read_valid) < BUF_FULL);
  assign read_data = bank_rd_data[read_bank];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    cbtm_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(entry_t))
    ) u_bank (
        .clk    (clk),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_data(bank_wr_data[b]),
        .rd_en  (read_issue && (rd_seq[0] == (b != 0))),
        .rd_addr(BANK_W'(rd_seq >> 1)),
        .rd_data(bank_rd_data[b])
    );
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_seq     <= '0;
      rd_seq     <= '0;
      ram_count  <= '0;
      read_valid <= 1'b0;
      read_bank  <= 1'b0;
    end else begin
      if (first_store && second_store) begin
        wr_seq <= advance(advance(wr_seq));
      end else if (first_store || second_store) begin
        wr_seq <= advance(wr_seq);
      end
      if (read_issue) begin
        rd_seq <= advance(rd_seq);
      end
      ram_count  <= ram_count + CNT_W'(first_store) + CNT_W'(second_store) - CNT_W'(read_issue);
      read_valid <= read_issue;
      read_bank  <= rd_seq[0];
    end
  end

  // BUFFER UPDATE
  // A read return and a direct write never meet, because direct writes wait
  // until no read is in flight.
  entry_t                 buffer_next      [BUF_DEPTH];
  logic   [BUF_CNT_W-1:0] buffer_count_next;

  always_comb begin
    logic [BUF_CNT_W-1:0] tail;
    for (int i = 0; i < BUF_DEPTH; i++) begin
      buffer_next[i] = buffer[i];
    end
    tail = buffer_count;
    if (pop) begin
      for (int i = 0; i < BUF_DEPTH - 1; i++) begin
        buffer_next[i] = buffer[i+1];
      end
      tail = tail - 1'b1;
    end
    if (read_valid) begin
      buffer_next[tail] = read_data;
      tail = tail + 1'b1;
    end
    // A presented second entry that was not taken goes first, so the output
    // holds it steady.
    if (bypass && !bypass_taken) begin
      buffer_next[tail] = second_data;
      tail = tail + 1'b1;
    end
    if (first_direct) begin
      buffer_next[tail] = first_data;
      tail = tail + 1'b1;
    end
    if (second_direct && !bypass) begin
      buffer_next[tail] = second_data;
      tail = tail + 1'b1;
    end
    buffer_count_next = tail;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BUF_DEPTH; i++) begin
      buffer[i] <= buffer_next[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_count <= '0;
    end else begin
      buffer_count <= buffer_count_next;
    end
  end

  // The credit rule upstream keeps count plus pushes within DEPTH, so there
  // is no in_ready.
  assign count = CNT_W'(buffer_count) + CNT_W'(read_valid) + ram_count;

endmodule

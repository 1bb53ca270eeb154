// Show-ahead FIFO kept in a 1R1W RAM behind two output registers.
module cbtm_fifo_ram #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 8,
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

  // While the RAM holds a word, the two output registers and the read in
  // flight hold two more, so the RAM needs two words less than the FIFO.
  localparam int RAM_DEPTH = DEPTH - 2;
  localparam int ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int RAM_CNT_W = $clog2(RAM_DEPTH + 1);
  localparam logic [CNT_W-1:0] FULL = CNT_W'(unsigned'(DEPTH));
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(unsigned'(RAM_DEPTH - 1));

  logic                 push;
  logic                 pop;
  logic [          1:0] held;  // words in the output registers
  logic [          1:0] kept;  // of those, words left after this cycle's pop
  logic                 read_pending;  // RAM read of last cycle, its word on ram_data
  logic                 room;
  logic                 bypass;
  logic                 ram_write;
  logic                 ram_read;
  logic [RAM_CNT_W-1:0] ram_count;
  logic [   ADDR_W-1:0] wr_addr;
  logic [   ADDR_W-1:0] rd_addr;
  logic [    WIDTH-1:0] ram_data;
  logic [    WIDTH-1:0] head_data;
  logic [    WIDTH-1:0] next_data;
  logic [    WIDTH-1:0] first_in;
  logic [    WIDTH-1:0] head_load;
  logic [    WIDTH-1:0] next_load;

  assign in_ready = (count != FULL);
  assign out_valid = (held != '0);
  assign out_data = head_data;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // ROUTING
  // A push goes straight to the output registers only while the RAM is
  // empty, so every word in the RAM is younger than those in front of it.
  assign kept = held - 2'(pop);
  assign room = (kept + 2'(read_pending)) < 2'd2;
  assign bypass = push && (ram_count == '0) && room;
  assign ram_write = push && !bypass;
  assign ram_read = (ram_count != '0) && room;

  cbtm_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_addr),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(rd_addr),
      .rd_data(ram_data)
  );

  // OUTPUT REGISTERS
  // The word read from the RAM is older than a bypassed push of the same
  // cycle, so it takes the first free register.
  assign first_in = read_pending ? ram_data : in_data;

  always_comb begin
    head_load = pop ? next_data : head_data;
    next_load = next_data;
    if (kept == 2'd0) begin
      head_load = first_in;
      next_load = in_data;
    end else if (kept == 2'd1) begin
      next_load = first_in;
    end
  end

  always_ff @(posedge clk) begin
    head_data <= head_load;
    next_data <= next_load;
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held         <= '0;
      read_pending <= 1'b0;
      ram_count    <= '0;
      wr_addr      <= '0;
      rd_addr      <= '0;
      count        <= '0;
    end else begin
      held         <= kept + 2'(read_pending) + 2'(bypass);
      read_pending <= ram_read;
      ram_count    <= ram_count + RAM_CNT_W'(ram_write) - RAM_CNT_W'(ram_read);
      if (ram_write) begin
        wr_addr <= (wr_addr == LAST) ? '0 : wr_addr + 1'b1;
      end
      if (ram_read) begin
        rd_addr <= (rd_addr == LAST) ? '0 : rd_addr + 1'b1;
      end
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

endmodule

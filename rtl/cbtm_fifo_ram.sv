// Show-ahead FIFO kept in a 1R1W RAM behind three output registers.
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

  // While the RAM holds a word, the output registers and the read in flight
  // hold at least two more, so the RAM needs two words less than the FIFO.
  localparam int SLOTS = 3;
  localparam logic [2:0] SLOT_COUNT = 3'(unsigned'(SLOTS));
  localparam int RAM_DEPTH = DEPTH - 2;
  localparam int ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int RAM_CNT_W = $clog2(RAM_DEPTH + 1);
  localparam logic [CNT_W-1:0] FULL = CNT_W'(unsigned'(DEPTH));
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(unsigned'(RAM_DEPTH - 1));

  typedef logic [1:0] slot_t;

  function automatic slot_t slot_after(slot_t slot, logic [1:0] step);
    logic [2:0] sum;
    sum = 3'(slot) + 3'(step);
    return (sum >= SLOT_COUNT) ? slot_t'(sum - SLOT_COUNT) : slot_t'(sum);
  endfunction

  logic                  push;
  logic                  pop;
  logic  [          1:0] held;  // words in the output registers
  logic                  read_pending;  // RAM read of last cycle, its word on ram_data
  logic  [          1:0] booked;
  logic                  room;
  logic                  bypass;
  logic                  ram_write;
  logic                  ram_read;
  logic  [RAM_CNT_W-1:0] ram_count;
  logic  [   ADDR_W-1:0] wr_addr;
  logic  [   ADDR_W-1:0] rd_addr;
  logic  [    WIDTH-1:0] ram_data;
  logic  [    WIDTH-1:0] slot_data                                                     [SLOTS];
  slot_t                 head_slot;
  slot_t                 land_slot;
  slot_t                 bypass_slot;

  assign in_ready = (count != FULL);
  assign out_valid = (held != '0);
  assign out_data = slot_data[head_slot];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // ROUTING
  // Room is judged without this cycle's pop, so out_ready steers no data.
  // A push goes straight to an output register only while the RAM is empty,
  // so every word in the RAM is younger than those in front of it.
  assign booked = held + 2'(read_pending);
  assign room = (3'(held) + 3'(read_pending)) < SLOT_COUNT;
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
  assign land_slot   = slot_after(head_slot, held);
  assign bypass_slot = slot_after(head_slot, booked);

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (read_pending && land_slot == slot_t'(slot)) begin
        slot_data[slot] <= ram_data;
      end else if (bypass && bypass_slot == slot_t'(slot)) begin
        slot_data[slot] <= in_data;
      end
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held         <= '0;
      head_slot    <= '0;
      read_pending <= 1'b0;
      ram_count    <= '0;
      wr_addr      <= '0;
      rd_addr      <= '0;
      count        <= '0;
    end else begin
      held         <= held - 2'(pop) + 2'(read_pending) + 2'(bypass);
      read_pending <= ram_read;
      ram_count    <= ram_count + RAM_CNT_W'(ram_write) - RAM_CNT_W'(ram_read);
      if (pop) begin
        head_slot <= slot_after(head_slot, 2'd1);
      end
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

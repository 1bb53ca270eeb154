// One RAM of per-queue counters with its read-modify-write pipeline.
module cbtm_regs_counter_bank
  import cbtm_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int AMOUNT_W = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                sweeping,
    input  queue_t              sweep_queue,
    input  logic                event_valid,
    input  queue_t              event_queue,
    input  logic [AMOUNT_W-1:0] event_amount,
    input  logic                access_valid,
    input  logic                access_clear,  // write zero instead of reading
    input  queue_t              access_queue,
    output logic                access_ready,
    output logic                result_valid,
    output logic [   WIDTH-1:0] result
);

  typedef logic [WIDTH-1:0] count_value_t;

  // STAGE 0
  // Events own the pipeline. An access takes a cycle without one.
  logic   op_valid;
  queue_t op_queue;

  assign access_ready = !event_valid && !sweeping;
  assign op_valid = event_valid || (access_valid && access_ready);
  assign op_queue = event_valid ? event_queue : access_queue;

  logic                s1_valid;
  queue_t              s1_queue;
  logic [AMOUNT_W-1:0] s1_amount;
  logic                s1_write;
  logic                s1_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      s1_queue  <= op_queue;
      s1_amount <= event_valid ? event_amount : '0;
      s1_write  <= event_valid || access_clear;
      s1_zero   <= !event_valid && access_clear;
    end
  end

  // RAM
  logic         ram_wr_en;
  queue_t       ram_wr_addr;
  count_value_t ram_wr_data;
  count_value_t ram_rd_data;

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (op_valid),
      .rd_addr(op_queue),
      .rd_data(ram_rd_data)
  );

  // LAST WRITE
  logic         last_valid;
  queue_t       last_queue;
  count_value_t last_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= ram_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    last_queue <= ram_wr_addr;
    last_data  <= ram_wr_data;
  end

  // STAGE 1
  // The read missed the write of the edge that returned it and the write of
  // the op now in stage 2. The first is taken here, the second in stage 2 from
  // the last-write register, which keeps the add away from the RAM output.
  logic                s2_valid;
  queue_t              s2_queue;
  logic [AMOUNT_W-1:0] s2_amount;
  logic                s2_write;
  logic                s2_zero;
  logic                s2_use_last;
  count_value_t        s2_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_queue    <= s1_queue;
      s2_amount   <= s1_amount;
      s2_write    <= s1_write;
      s2_zero     <= s1_zero;
      s2_use_last <= s2_valid && s2_write && (s2_queue == s1_queue);
      s2_base     <= (last_valid && (last_queue == s1_queue)) ? last_data : ram_rd_data;
    end
  end

  // STAGE 2
  count_value_t base;
  count_value_t sum;

  always_comb begin
    if (s2_zero) begin
      base = '0;
    end else if (s2_use_last) begin
      base = last_data;
    end else begin
      base = s2_base;
    end
  end

  assign sum = base + WIDTH'(s2_amount);

  // The sweep owns the write port until it ends
  always_comb begin
    if (sweeping) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = sweep_queue;
      ram_wr_data = '0;
    end else begin
      ram_wr_en   = s2_valid && s2_write;
      ram_wr_addr = s2_queue;
      ram_wr_data = sum;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= s2_valid && !s2_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && !s2_write) begin
      result <= base;
    end
  end

endmodule

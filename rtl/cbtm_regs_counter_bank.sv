// One kind of per-queue counter, with an event lane and an access lane that run side by side.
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
    input  logic                access_clear,  // mark the count cleared instead of reading it
    input  queue_t              access_queue,
    output logic                result_valid,
    output logic [   WIDTH-1:0] result,
    output logic                clear_written
);

  // A count word is live while its epoch bit equals the queue's clear epoch.
  // A clear flips the clear epoch away from the word, so it never writes the
  // count RAMs, whose write port belongs to the events.
  typedef struct packed {
    logic             epoch;
    logic [WIDTH-1:0] value;
  } count_word_t;

  // EVENT STAGE 0
  logic   s1_valid;
  queue_t s1_queue;
  logic [AMOUNT_W-1:0] s1_amount;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid) begin
      s1_queue  <= event_queue;
      s1_amount <= event_amount;
    end
  end

  // ACCESS STAGE 0
  logic   a1_valid;
  logic   a1_clear;
  queue_t a1_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
    end else begin
      a1_valid <= access_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (access_valid) begin
      a1_clear <= access_clear;
      a1_queue <= access_queue;
    end
  end

  // RAMS
  // Both count RAMs take every write. The first is read by events, the copy
  // by accesses. The two epoch RAMs are split the same way.
  logic        count_we;
  queue_t      count_wr_addr;
  count_word_t count_wr_data;
  count_word_t event_word_rd;
  count_word_t access_word_rd;
  logic        epoch_we;
  queue_t      epoch_wr_addr;
  logic        epoch_wr_data;
  logic        event_epoch_rd;
  logic        access_epoch_rd;

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(count_word_t))
  ) u_ram (
      .clk    (clk),
      .wr_en  (count_we),
      .wr_addr(count_wr_addr),
      .wr_data(count_wr_data),
      .rd_en  (event_valid),
      .rd_addr(event_queue),
      .rd_data(event_word_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(count_word_t))
  ) u_copy_ram (
      .clk    (clk),
      .wr_en  (count_we),
      .wr_addr(count_wr_addr),
      .wr_data(count_wr_data),
      .rd_en  (access_valid),
      .rd_addr(access_queue),
      .rd_data(access_word_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(1)
  ) u_epoch_ram (
      .clk    (clk),
      .wr_en  (epoch_we),
      .wr_addr(epoch_wr_addr),
      .wr_data(epoch_wr_data),
      .rd_en  (event_valid),
      .rd_addr(event_queue),
      .rd_data(event_epoch_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(1)
  ) u_epoch_copy_ram (
      .clk    (clk),
      .wr_en  (epoch_we),
      .wr_addr(epoch_wr_addr),
      .wr_data(epoch_wr_data),
      .rd_en  (access_valid),
      .rd_addr(access_queue),
      .rd_data(access_epoch_rd)
  );

  // LAST WRITE
  logic        last_valid;
  queue_t      last_queue;
  count_word_t last_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= count_we;
    end
  end

  always_ff @(posedge clk) begin
    last_queue <= count_wr_addr;
    last_word  <= count_wr_data;
  end

  // EVENT STAGE 1
  // The read missed the write of the edge that returned it, taken here, and
  // the write of the event now in stage 2, taken there from the last-write
  // register so that the add starts from flops.
  logic                s2_valid;
  queue_t              s2_queue;
  logic [AMOUNT_W-1:0] s2_amount;
  logic                s2_epoch;
  logic                s2_use_last;
  count_word_t         s2_word;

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
      s2_epoch    <= event_epoch_rd;
      s2_use_last <= s2_valid && (s2_queue == s1_queue);
      s2_word     <= (last_valid && (last_queue == s1_queue)) ? last_word : event_word_rd;
    end
  end

  // EVENT STAGE 2
  count_word_t      event_word;
  logic [WIDTH-1:0] event_base;
  logic [WIDTH-1:0] event_sum;

  assign event_word = s2_use_last ? last_word : s2_word;
  assign event_base = (event_word.epoch == s2_epoch) ? event_word.value : '0;
  assign event_sum  = event_base + WIDTH'(s2_amount);

  // The sweep owns the write ports until it ends
  always_comb begin
    if (sweeping) begin
      count_we      = 1'b1;
      count_wr_addr = sweep_queue;
      count_wr_data = '0;
    end else begin
      count_we      = s2_valid;
      count_wr_addr = s2_queue;
      count_wr_data = '{epoch: s2_epoch, value: event_sum};
    end
  end

  // ACCESS STAGE 1
  // Same forwarding as an event in the same stage. The event that read the
  // RAM in the access's own cycle is not included.
  logic        a2_valid;
  logic        a2_clear;
  queue_t      a2_queue;
  logic        a2_epoch;
  logic        a2_use_last;
  count_word_t a2_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a2_valid <= 1'b0;
    end else begin
      a2_valid <= a1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a1_valid) begin
      a2_clear    <= a1_clear;
      a2_queue    <= a1_queue;
      a2_epoch    <= access_epoch_rd;
      a2_use_last <= s2_valid && (s2_queue == a1_queue);
      a2_word     <= (last_valid && (last_queue == a1_queue)) ? last_word : access_word_rd;
    end
  end

  // ACCESS STAGE 2
  count_word_t access_word;

  assign access_word = a2_use_last ? last_word : a2_word;

  // A clear sets the clear epoch against the word as it stands, so a second
  // clear with no event in between leaves it unchanged.
  always_comb begin
    if (sweeping) begin
      epoch_we      = 1'b1;
      epoch_wr_addr = sweep_queue;
      epoch_wr_data = 1'b0;
    end else begin
      epoch_we      = a2_valid && a2_clear;
      epoch_wr_addr = a2_queue;
      epoch_wr_data = !access_word.epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid  <= 1'b0;
      clear_written <= 1'b0;
    end else begin
      result_valid  <= a2_valid && !a2_clear;
      clear_written <= a2_valid && a2_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (a2_valid && !a2_clear) begin
      result <= (access_word.epoch == a2_epoch) ? access_word.value : '0;
    end
  end

endmodule

// Per-queue counters of conforming bytes, drops and late departures.
module cbtm_regs_counters
  import cbtm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
           cbtm_count_if.counters cnt,
    output logic                  sweep_done,
    input  logic                  access_start,   // one cycle, with the register below
    input  logic           [ 2:0] access_offset,  // word offset within the counter window
    input  queue_t                access_queue,
    output logic                  access_done,
    output logic           [31:0] access_data,
    output logic           [31:0] bytes_high      // captured by the last low-word read
);

  localparam int BYTES_W = 64;
  localparam int EVENTS_W = 32;

  // Word offsets within the counter window
  localparam logic [2:0] OFFSET_BYTES_LO = 3'd1;
  localparam logic [2:0] OFFSET_DROPS = 3'd3;
  localparam logic [2:0] OFFSET_LATE = 3'd4;
  localparam logic [2:0] OFFSET_CLEAR = 3'd5;

  localparam int BANK_BYTES = 0;
  localparam int BANK_DROPS = 1;
  localparam int BANK_LATE = 2;
  localparam int NUM_BANKS = 3;

  // INIT SWEEP
  logic   sweeping;
  queue_t sweep_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping    <= 1'b1;
      sweep_queue <= '0;
      sweep_done  <= 1'b0;
    end else if (sweeping) begin
      sweep_queue <= sweep_queue + 1'b1;
      if (int'(sweep_queue) == NUM_QUEUES - 1) begin
        sweeping   <= 1'b0;
        sweep_done <= 1'b1;
      end
    end
  end

  // EVENT REGISTERS
  // Departures and late events arrive without backpressure and are taken
  // into flops first, because dep_valid follows m_axis_disp_tready.
  logic   dep_valid;
  queue_t dep_queue;
  len_t   dep_wire;
  logic   late_valid;
  queue_t late_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dep_valid  <= 1'b0;
      late_valid <= 1'b0;
    end else begin
      dep_valid  <= cnt.dep_valid;
      late_valid <= cnt.late_valid;
    end
  end

  always_ff @(posedge clk) begin
    dep_queue  <= cnt.dep_queue;
    dep_wire   <= cnt.dep_wire;
    late_queue <= cnt.late_queue;
  end

  // ACCESS
  // Every bank has an access lane beside its event lane, so an access is
  // never held by events. A read goes to one bank, a clear to all three.
  logic                 access_clear;
  queue_t               access_target;
  logic [NUM_BANKS-1:0] access_banks;
  logic [NUM_BANKS-1:0] start_banks;
  logic                 read_open;
  logic [NUM_BANKS-1:0] result_valid;
  logic [NUM_BANKS-1:0] clear_written;

  always_comb begin
    start_banks = '0;
    case (access_offset)
      OFFSET_BYTES_LO: start_banks[BANK_BYTES] = 1'b1;
      OFFSET_DROPS: start_banks[BANK_DROPS] = 1'b1;
      OFFSET_LATE: start_banks[BANK_LATE] = 1'b1;
      OFFSET_CLEAR: start_banks = '1;
      default: start_banks = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_banks <= '0;
      read_open    <= 1'b0;
    end else begin
      access_banks <= access_start ? start_banks : '0;
      if (access_start) begin
        read_open <= (access_offset != OFFSET_CLEAR);
      end else if (|result_valid) begin
        read_open <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (access_start) begin
      access_clear  <= (access_offset == OFFSET_CLEAR);
      access_target <= access_queue;
    end
  end

  // BANKS
  logic [ BYTES_W-1:0] bytes_result;
  logic [EVENTS_W-1:0] drops_result;
  logic [EVENTS_W-1:0] late_result;

  // No access takes a bank cycle from an event, so drops are only held by the sweep
  assign cnt.drop_ready = !sweeping;

  cbtm_regs_counter_bank #(
      .WIDTH   (BYTES_W),
      .AMOUNT_W(LEN_W)
  ) u_bytes (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweeping     (sweeping),
      .sweep_queue  (sweep_queue),
      .event_valid  (dep_valid),
      .event_queue  (dep_queue),
      .event_amount (dep_wire),
      .access_valid (access_banks[BANK_BYTES]),
      .access_clear (access_clear),
      .access_queue (access_target),
      .result_valid (result_valid[BANK_BYTES]),
      .result       (bytes_result),
      .clear_written(clear_written[BANK_BYTES])
  );

  cbtm_regs_counter_bank #(
      .WIDTH   (EVENTS_W),
      .AMOUNT_W(1)
  ) u_drops (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweeping     (sweeping),
      .sweep_queue  (sweep_queue),
      .event_valid  (cnt.drop_valid && cnt.drop_ready),
      .event_queue  (cnt.drop_queue),
      .event_amount (1'b1),
      .access_valid (access_banks[BANK_DROPS]),
      .access_clear (access_clear),
      .access_queue (access_target),
      .result_valid (result_valid[BANK_DROPS]),
      .result       (drops_result),
      .clear_written(clear_written[BANK_DROPS])
  );

  cbtm_regs_counter_bank #(
      .WIDTH   (EVENTS_W),
      .AMOUNT_W(1)
  ) u_late (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweeping     (sweeping),
      .sweep_queue  (sweep_queue),
      .event_valid  (late_valid),
      .event_queue  (late_queue),
      .event_amount (1'b1),
      .access_valid (access_banks[BANK_LATE]),
      .access_clear (access_clear),
      .access_queue (access_target),
      .result_valid (result_valid[BANK_LATE]),
      .result       (late_result),
      .clear_written(clear_written[BANK_LATE])
  );

  // RESPONSE
  // The three banks take a clear in the same cycle, so one of them stands
  // for all.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_done <= 1'b0;
      bytes_high  <= '0;
    end else begin
      access_done <= clear_written[BANK_BYTES] || (read_open && (|result_valid));
      if (result_valid[BANK_BYTES]) begin
        bytes_high <= bytes_result[BYTES_W-1:32];
      end
    end
  end

  always_ff @(posedge clk) begin
    case (1'b1)
      result_valid[BANK_BYTES]: access_data <= bytes_result[31:0];
      result_valid[BANK_DROPS]: access_data <= drops_result;
      result_valid[BANK_LATE]: access_data <= late_result;
      default: access_data <= '0;
    endcase
  end

endmodule

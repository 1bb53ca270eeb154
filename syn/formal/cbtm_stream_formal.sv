// Tracked-token harness for the FIFO in either form and the skid buffer.
module cbtm_stream_formal #(
    parameter bit SKID = 1'b0,
    parameter int DEPTH = 4,
    parameter int WIDTH = 2,
    parameter int RAM_MIN_BITS = 2048,
    localparam int CAPACITY = SKID ? 2 : DEPTH,
    localparam int CNT_W = $clog2(CAPACITY + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] other_data,   // data of every untracked push
    input logic             out_ready,
    input logic             mark,         // the push of this cycle becomes the first token
    input logic [WIDTH-1:0] first_value,
    input logic [WIDTH-1:0] second_value
);

  localparam logic [CNT_W-1:0] FULL = CNT_W'(CAPACITY);

  typedef enum logic [1:0] {
    WAITING,
    INSIDE,
    GONE
  } token_state_e;

  // DUT
  logic [CNT_W-1:0] shadow_count;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;
  logic             push;
  logic             pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  if (SKID) begin : g_skid
    cbtm_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count = '0;  // the skid buffer has no count port
  end else begin : g_fifo
    cbtm_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .RAM_MIN_BITS(RAM_MIN_BITS)
    ) u_dut (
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
  end

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // TOKEN VALUES
  logic [WIDTH-1:0] first_held;
  logic [WIDTH-1:0] second_held;

  always_ff @(posedge clk) begin
    first_held  <= first_value;
    second_held <= second_value;
  end

  always_comb begin
    assume (first_value != second_value);
    assume (other_data != first_value);
    assume (other_data != second_value);
    if (started) begin
      assume (first_value == first_held);
      assume (second_value == second_held);
    end
  end

  // SHADOW COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_count <= '0;
    end else begin
      shadow_count <= shadow_count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // TRACKED TOKENS
  // The first token is the push chosen by mark, the second is the next push
  // after it. Every other push carries a value that neither token has.
  token_state_e     first_state;
  token_state_e     second_state;
  logic [CNT_W-1:0] first_ahead;
  logic [CNT_W-1:0] second_ahead;
  logic [CNT_W-1:0] first_wait;  // ready cycles since the first token entered
  logic [CNT_W-1:0] second_wait;
  logic             first_push;
  logic             second_push;
  logic             first_pop;
  logic             second_pop;

  assign first_push = push && mark && (first_state == WAITING);
  assign second_push = push && (first_state != WAITING) && (second_state == WAITING);
  assign first_pop = pop && (first_state == INSIDE) && (first_ahead == '0);
  assign second_pop = pop && (second_state == INSIDE) && (second_ahead == '0);

  always_comb begin
    if (first_push) begin
      in_data = first_value;
    end else if (second_push) begin
      in_data = second_value;
    end else begin
      in_data = other_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_state  <= WAITING;
      second_state <= WAITING;
      first_ahead  <= '0;
      second_ahead <= '0;
      first_wait   <= '0;
      second_wait  <= '0;
    end else begin
      if (first_push) begin
        first_state <= INSIDE;
        first_ahead <= shadow_count - CNT_W'(pop);
        first_wait  <= '0;
      end else if (first_pop) begin
        first_state <= GONE;
      end else if (first_state == INSIDE) begin
        first_ahead <= first_ahead - CNT_W'(pop);
        first_wait  <= first_wait + CNT_W'(out_ready);
      end

      if (second_push) begin
        second_state <= INSIDE;
        second_ahead <= shadow_count - CNT_W'(pop);
        second_wait  <= '0;
      end else if (second_pop) begin
        second_state <= GONE;
      end else if (second_state == INSIDE) begin
        second_ahead <= second_ahead - CNT_W'(pop);
        second_wait  <= second_wait + CNT_W'(out_ready);
      end
    end
  end

  // PROPERTIES
  logic             was_stalled;
  logic [WIDTH-1:0] stalled_data;

  always_ff @(posedge clk) begin
    was_stalled  <= rst_n && out_valid && !out_ready;
    stalled_data <= out_data;
  end

  // Simulation checks the concurrent forms in cbtm_stream_token_checker instead
`ifdef FORMAL
  always_comb begin
    if (started && rst_n) begin
      // count and ready/valid
      ap_count : assert (SKID || (count == shadow_count));
      ap_bound : assert (shadow_count <= FULL);
      ap_in_ready : assert (in_ready == (shadow_count != FULL));
      ap_out_valid : assert (out_valid == (shadow_count != '0));
      ap_held : assert (!was_stalled || (out_valid && (out_data == stalled_data)));

      // tokens leave exactly once and in order
      ap_first_data : assert (!first_pop || (out_data == first_value));
      ap_first_once : assert (!pop || (out_data != first_value) || first_pop);
      ap_second_data : assert (!second_pop || (out_data == second_value));
      ap_second_once : assert (!pop || (out_data != second_value) || second_pop);
      ap_order : assert (!second_pop || (first_state == GONE));
      ap_first_inside : assert ((first_state != INSIDE) || (first_ahead < shadow_count));

      // progress
      ap_first_progress : assert ((first_state != INSIDE) || (first_wait < FULL));
      ap_second_progress : assert ((second_state != INSIDE) || (second_wait < FULL));
    end
  end
`endif

endmodule

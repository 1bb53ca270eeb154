// Due dates and gates of a run slot's next packets, as offsets from now.
module cbtm_run_keys
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [LEAD_W-1:0] lead,
    input logic              clear,

    // Key of the entry at a place from the head, counted after this cycle's pop
    input logic                       write,
    input logic [$clog2(DEPTH+1)-1:0] write_place,
    input run_offset_t                write_due,
    input run_offset_t                write_eligible,
    input logic                       write_close,
    input logic                       pop,
    input logic                       shift,  // move every key, the written one too
    input run_offset_t                shift_amount,

    output logic                              head_valid,
    output run_offset_t                       head_due,
    output logic                              head_ready,    // E~ within the lead
    output logic                              head_close,
    output logic                              second_valid,
    output run_offset_t                       second_due,
    output logic                              second_ready,
    output logic        [$clog2(DEPTH+1)-1:0] count
);

  localparam run_offset_t STEP = RUN_OFFSET_W'(TICKS_PER_CYCLE);

  typedef logic [$clog2(DEPTH+1)-1:0] count_t;

  run_offset_t             due                                                       [DEPTH];
  run_offset_t             eligible                                                  [DEPTH];
  logic        [DEPTH-1:0] close;
  count_t                  count_q;
  logic        [      1:0] ready_q;

  // NEXT CONTENTS
  // Every held offset loses one cycle, or moves by a chain shift less one
  // cycle, and the head leaves at a pop. A write at the place behind the last
  // entry left appends, and a write at an earlier place replaces that entry's
  // key, which a chain restart does.
  run_offset_t             due_next                                                  [DEPTH];
  run_offset_t             eligible_next                                             [DEPTH];
  logic        [DEPTH-1:0] close_next;
  count_t                  count_next;
  count_t                  count_left;
  logic                    append;
  run_offset_t             move;

  assign move = shift ? shift_amount - STEP : -STEP;

  assign count_left = count_q - count_t'(pop);
  assign append = write && write_place == count_left;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (pop && i + 1 < DEPTH) begin
        due_next[i]      = due[i+1] + move;
        eligible_next[i] = eligible[i+1] + move;
        close_next[i]    = close[i+1];
      end else begin
        due_next[i]      = due[i] + move;
        eligible_next[i] = eligible[i] + move;
        close_next[i]    = close[i];
      end
      if (write && write_place == count_t'(i)) begin
        due_next[i]      = write_due + move;
        eligible_next[i] = write_eligible + move;
        close_next[i]    = write_close;
      end
    end
    count_next = clear ? '0 : count_left + count_t'(append);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      ready_q <= '0;
    end else begin
      count_q <= count_next;
      ready_q <= {
        eligible_next[1] <= $signed(RUN_OFFSET_W'(lead)),
        eligible_next[0] <= $signed(RUN_OFFSET_W'(lead))
      };
    end
  end

  always_ff @(posedge clk) begin
    due      <= due_next;
    eligible <= eligible_next;
    close    <= close_next;
  end

  assign head_valid = count_q != '0;
  assign head_due = due[0];
  assign head_ready = ready_q[0];
  assign head_close = close[0];
  assign second_valid = count_q > count_t'(1);
  assign second_due = due[1];
  assign second_ready = ready_q[1];
  assign count = count_q;

endmodule

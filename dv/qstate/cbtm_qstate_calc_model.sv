// Behavioural stand-in for the conformance calculator in the queue state table testbench.
module cbtm_qstate_calc_model
  import cbtm_pkg::*;
#(
    parameter int LATENCY = 6
) (
    input logic                  clk,
    input logic                  rst_n,
          cbtm_calc_if.calc_side calc
);

  // The arithmetic is replaced by counters the testbench can predict: every
  // feedback and commit adds one to S, every scrub adds one to the due slack
  // and sets full when no entry is out, a feedback clears full,
  // an entry takes E from its arrival, and bit 0 of the carried eligible time
  // of a feedback reports a late departure.
  logic     stage_valid[LATENCY];
  calc_op_t stage_op   [LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) begin
        stage_valid[i] <= 1'b0;
      end
    end else begin
      stage_valid[0] <= calc.op_valid;
      for (int i = 1; i < LATENCY; i++) begin
        stage_valid[i] <= stage_valid[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_op[0] <= calc.op;
    for (int i = 1; i < LATENCY; i++) begin
      stage_op[i] <= stage_op[i-1];
    end
  end

  calc_op_t last;

  assign last = stage_op[LATENCY-1];
  assign calc.res_valid = stage_valid[LATENCY-1];

  always_comb begin
    calc.res = '0;
    calc.res.kind = last.kind;
    calc.res.queue = last.queue;
    calc.res.times = last.times;
    if (last.kind == CALC_FEEDBACK || last.kind == CALC_COMMIT) begin
      calc.res.times.s_point = last.times.s_point + 1'b1;
    end
    if (last.kind == CALC_FEEDBACK) begin
      calc.res.times.full = 1'b0;
    end
    if (last.kind == CALC_SCRUB) begin
      calc.res.times.d_slack = last.times.d_slack + 1'b1;
      calc.res.times.full = last.times.full || !last.entry_out;
    end
    calc.res.entry_valid = last.form_entry;
    calc.res.entry.queue = last.queue;
    calc.res.entry.cls = last.cls;
    calc.res.entry.group = last.group;
    calc.res.entry.gen = last.gen;
    calc.res.entry.wire_len = last.wire_len;
    calc.res.entry.eligible = last.arrival;
    calc.res.entry.due = last.arrival;
    calc.res.late = (last.kind == CALC_FEEDBACK) && last.carried_eligible[0];
  end

endmodule

// Command rules and carried-register invariants of a run chain.
module cbtm_run_chain_checker
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        load,
    input logic        step,
    input logic        load_q,
    input logic        valid,
    input logic        stepped,
    input run_offset_t tau_q,
    input run_point_t  point,
    input run_offset_t eligible,
    input run_offset_t eligible_tau,
    input run_point_t  gap,
    input run_offset_t departure_bound,
    input logic        due_valid
);

  // COMMANDS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({load, step, valid, due_valid}))
  else $error("run chain: unknown command or flag");

  // A step needs a loaded chain, and a step in the cycle after a load is
  // replaced by the load.
  assert property (@(posedge clk) disable iff (!rst_n) step |-> valid || load_q)
  else $error("run chain: step before any load");
  assert property (@(posedge clk) disable iff (!rst_n) load_q |-> !step)
  else $error("run chain: step in the cycle after a load is lost");

  // The tau register must not change under a loaded chain
  assert property (@(posedge clk) disable iff (!rst_n) valid && !load_q |-> $stable(tau_q))
  else $error("run chain: tau changed during a run");

  // CARRIED REGISTERS
  // The tau register takes a new contract in the cycle of the load register
  assert property (@(posedge clk) disable iff (!rst_n) valid && !load_q |-> eligible_tau == eligible - tau_q)
  else $error("run chain: E - tau register out of step with E");
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> gap == $signed(
      {eligible, FRAC_W'(0)}
  ) - point)
  else $error("run chain: gap register out of step with E and S");

  // A stepped packet comes due after its departure bound, and not before its
  // bucket point.
  assert property (@(posedge clk) disable iff (!rst_n) valid && stepped |-> eligible > departure_bound)
  else $error("run chain: eligible time not after the departure bound");
  assert property (@(posedge clk) disable iff (!rst_n) valid && stepped |-> gap >= 0)
  else $error("run chain: eligible time before the bucket point");

  // SECOND STAGE
  assert property (@(posedge clk) disable iff (!rst_n) due_valid |-> $past(valid && stepped))
  else $error("run chain: due date without a stepped packet");

endmodule

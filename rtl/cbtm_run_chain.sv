// Provisional queue recurrence of one run slot, one packet per cycle.
module cbtm_run_chain
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input tau_t              tau,
    input logic [LEAD_W-1:0] lead,

    // Restart, times as offsets from now
    input logic        load,
    input logic        load_keep,     // a restart, which keeps tau
    input run_point_t  load_point,
    input logic        load_full,
    input run_offset_t load_eligible,

    // Operands of the packet stepped two cycles later
    input logic        step,
    input product_t    next_sustain,
    input product_t    next_peak,
    input logic        next_group_valid,
    input run_offset_t next_group,
    input logic        next_floor,  // the packet departs after now
    input logic        shift,             // move the chain by shift_amount at that step
    input run_offset_t shift_amount,

    // Chain state, offsets from now
    output logic        valid,
    output logic        stepped,
    output run_point_t  point,
    output run_offset_t eligible,
    output run_offset_t eligible_tau,
    output run_offset_t departure_bound,
    output logic        made,             // a step was made in the last cycle
    output logic        kept,             // and it kept a bucket point above bound - tau
    output logic        bounded,          // and its bound came from the floor or the group
    output logic        shifting,         // the registers move by shifting_amount in this cycle
    output run_offset_t shifting_amount,

    // Second stage
    output logic        due_valid,
    output run_offset_t due,
    output logic        eligible_ready,
    output logic        group_ready,
    output logic        close
);

  localparam run_offset_t STEP = RUN_OFFSET_W'(TICKS_PER_CYCLE);
  localparam run_point_t FRAC_UP = RUN_POINT_W'((1 << FRAC_W) - 1);
  localparam run_offset_t HORIZON = RUN_OFFSET_W'(DUE_HORIZON);
  localparam run_offset_t STEP_LIMIT = 80_000;  // 16 cycles, the longest chain step a run keeps
  localparam run_offset_t NO_BOUND = -(run_offset_t'(1) <<< (RUN_OFFSET_W - 3));

  typedef logic [FRAC_W-1:0] frac_t;

  function automatic run_point_t to_point(run_offset_t x);
    return $signed({x, FRAC_W'(0)});
  endfunction

  function automatic run_point_t from_product(product_t x);
    return run_point_t'({{(RUN_POINT_W - PROD_W) {1'b0}}, x});
  endfunction

  function automatic run_offset_t whole(run_point_t x);
    return RUN_OFFSET_W'(x >>> FRAC_W);
  endfunction

  // Distance from a fraction up to the next whole tick
  function automatic run_point_t up_frac(frac_t x);
    frac_t low;
    low = frac_t'(0) - x;
    return run_point_t'({{(RUN_POINT_W - FRAC_W) {1'b0}}, low});
  endfunction

  // CONTRACT CONSTANTS
  run_offset_t tau_q;
  run_offset_t lead_step_q;  // R + one cycle
  run_offset_t tau_horizon_q;  // tau - H
  logic        tau_over_horizon_q;
  run_offset_t tau_step_q;  // tau - one cycle
  run_point_t  tau_due_q;  // tau - one cycle, plus the ceiling round-up

  run_offset_t tau_in;
  run_offset_t lead_in;

  assign tau_in  = $signed(RUN_OFFSET_W'(tau));
  assign lead_in = $signed(RUN_OFFSET_W'(lead));

  always_ff @(posedge clk) begin
    tau_q <= tau_in;
    lead_step_q <= lead_in + STEP;
    tau_horizon_q <= tau_in - HORIZON;
    tau_over_horizon_q <= tau_in > HORIZON;
    tau_step_q <= tau_in - STEP;
    tau_due_q <= to_point(tau_in - STEP) + FRAC_UP;
  end

  // LOAD REGISTER
  logic        load_q;
  logic        load_keep_q;
  run_point_t  load_point_q;
  logic        load_full_q;
  run_offset_t load_eligible_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q <= 1'b0;
    end else begin
      load_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    load_keep_q     <= load_keep;
    load_point_q    <= load_point;
    load_full_q     <= load_full;
    load_eligible_q <= load_eligible;
  end

  // LOADED STATE
  // A bucket whose TDT is at or before E restarts at the next step whatever
  // its point, because the departure bound is never before E, so it is held
  // as TDT = E and needs no full flag. The loaded values are written two
  // cycles after the load, so two cycles are taken off.
  logic        loaded_full;
  run_point_t  loaded_point;
  run_offset_t loaded_eligible;
  run_offset_t loaded_eligible_tau;
  run_point_t  loaded_gap;

  assign loaded_full = load_full_q || load_point_q + to_point(tau_q) <= to_point(load_eligible_q);
  assign loaded_eligible = load_eligible_q - 2 * STEP;
  assign loaded_eligible_tau = load_eligible_q - tau_q - 2 * STEP;
  assign loaded_point = loaded_full ? to_point(
      loaded_eligible_tau
  ) : load_point_q - to_point(
      2 * STEP
  );
  assign loaded_gap = loaded_full ? to_point(tau_q) : to_point(load_eligible_q) - load_point_q;

  // OPERAND REGISTER
  product_t    sustain_a;
  product_t    peak_a;
  logic        group_valid_a;
  run_offset_t group_a;
  logic        floor_a;
  run_offset_t shift_a;  // zero without a shift

  always_ff @(posedge clk) begin
    sustain_a     <= next_sustain;
    peak_a        <= next_peak;
    group_valid_a <= next_group_valid;
    group_a       <= next_group;
    floor_a       <= next_floor;
    shift_a       <= shift ? shift_amount : run_offset_t'(0);
  end

  // PRECOMPUTED OPERANDS
  // Everything the step needs that does not depend on the chain state is
  // formed here, one cycle ahead, so that each candidate of the step is one
  // add of a chain register and an operand. group_base less two cycles is
  // the bound at the step, and NO_BOUND stands for a disabled group. A bound
  // floored at now takes 2 * STEP for a bound at or before now. A shift is
  // added to the operands that are summed with a chain register and taken
  // off those compared with one, so the step made with them is the step of
  // the moved state.
  run_point_t  sustain_p;
  run_point_t  peak_p;
  run_point_t  peak_ceil_p;  // ceil(P_p) with zero fraction
  run_offset_t group_base;
  run_point_t  group_point;

  assign sustain_p = from_product(sustain_a);
  assign peak_p = from_product(peak_a);
  assign peak_ceil_p = peak_p + up_frac($unsigned(peak_p[FRAC_W-1:0]));
  always_comb begin
    if (!floor_a) begin
      group_base = group_valid_a ? group_a : NO_BOUND;
    end else begin
      group_base = (group_valid_a && group_a > 2 * STEP) ? group_a : 2 * STEP;
    end
  end
  assign group_point = to_point(group_base);

  run_offset_t op_group;  // group bound at the step, less the shift
  run_offset_t op_group_gate;  // the same without the shift
  run_offset_t op_hold;  // shift - one cycle, for held registers and the bound
  run_offset_t op_shift;
  run_point_t  op_keep_group;  // (bound - tau) for the keep test
  run_point_t  op_peak_gap;  // P_s - ceil(P_p)
  run_point_t  op_peak_group;  // bound + ceil(P_p) - P_s
  logic        op_restart_peak;  // peak term wins after a restart
  run_point_t  op_sustain_step;  // P_s - one cycle
  run_point_t  op_sustain_up_step;  // P_s + round-up - one cycle
  run_point_t  op_sustain_up_tau_step;  // the same, less tau
  run_offset_t op_peak_step;  // ceil(P_p) - one cycle
  run_point_t  op_point_group;  // restart at the bound
  run_offset_t op_eligible_peak_group;
  run_offset_t op_eligible_ceil_group;
  run_offset_t op_tau_peak_group;
  run_offset_t op_tau_ceil_group;
  run_point_t  op_gap_restart;  // E - S after a restart taken by the peak term
  run_point_t  op_frac_restart;  // E - S after a restart taken by the ceiling
  run_offset_t op_bound_group;
  run_offset_t op_slack_gap;  // ceil(P_s - P_p)
  run_offset_t op_slack_gap_step;
  run_offset_t op_tau_less_gap;  // tau - ceil(P_s - P_p)
  logic        op_gap_over_horizon;

  always_ff @(posedge clk) begin
    op_group <= group_base - 2 * STEP - shift_a;
    op_group_gate <= group_base - 2 * STEP;
    op_hold <= shift_a - STEP;
    op_shift <= shift_a;
    op_keep_group <= to_point(group_base - tau_q - 2 * STEP - shift_a);
    op_peak_gap <= sustain_p - peak_ceil_p;
    op_peak_group <= group_point - to_point(2 * STEP + shift_a) + peak_ceil_p - sustain_p;
    op_restart_peak <= peak_ceil_p + to_point(tau_q) - sustain_p >= 0;
    op_sustain_step <= sustain_p + to_point(shift_a - STEP);
    op_sustain_up_step <= sustain_p + FRAC_UP + to_point(shift_a - STEP);
    op_sustain_up_tau_step <= sustain_p + FRAC_UP + to_point(shift_a - tau_q - STEP);
    op_peak_step <= whole(peak_p + FRAC_UP + to_point(shift_a - STEP));
    op_point_group <= to_point(group_base - tau_q - 3 * STEP) + sustain_p;
    op_eligible_peak_group <= whole(to_point(group_base - 3 * STEP) + peak_p + FRAC_UP);
    op_eligible_ceil_group <= whole(to_point(group_base - tau_q - 3 * STEP) + sustain_p + FRAC_UP);
    op_tau_peak_group <= whole(to_point(group_base - tau_q - 3 * STEP) + peak_p + FRAC_UP);
    op_tau_ceil_group <= whole(
        to_point(group_base - tau_q - tau_q - 3 * STEP) + sustain_p + FRAC_UP
    );
    op_gap_restart <= peak_ceil_p + to_point(tau_q) - sustain_p;
    op_frac_restart <= up_frac($unsigned(sustain_p[FRAC_W-1:0]));
    op_bound_group <= group_base - 3 * STEP;
    op_slack_gap <= whole(sustain_p - peak_p + FRAC_UP);
    op_slack_gap_step <= whole(sustain_p - peak_p + FRAC_UP - to_point(STEP));
    op_tau_less_gap <= whole(to_point(tau_q) + peak_p - sustain_p);
    op_gap_over_horizon <= whole(sustain_p - peak_p + FRAC_UP) > HORIZON;
  end

  // CHAIN REGISTERS
  logic        valid_q;
  logic        stepped_q;
  run_point_t  point_q;  // S~
  run_offset_t eligible_q;  // E~
  run_offset_t eligible_tau_q;  // E~ - tau
  run_point_t  gap_q;  // E~ - S~, never negative after a step
  run_offset_t bound_q;  // departure bound of the last step
  run_offset_t slack_gap_q;
  run_offset_t slack_gap_step_q;
  run_offset_t tau_less_gap_q;
  logic        gap_over_horizon_q;

  // STEP DECISIONS
  // The departure bound is the later of E~ and the group or floor bound. The
  // bucket keeps S~ when S~ + tau is not before that bound, and E~ of the
  // next packet is the peak term when it is not before the new S~.
  logic        from_eligible;
  logic        keep_eligible;
  logic        keep_group;
  logic        keep;
  logic        peak_eligible;
  logic        peak_group;
  logic        peak;

  assign from_eligible = eligible_q > op_group;
  assign keep_eligible = point_q >= to_point(eligible_tau_q);
  assign keep_group = point_q >= op_keep_group;
  assign keep = from_eligible ? keep_eligible : keep_group;

  // A strict keep leaves the point above bound - tau, so a later departure
  // of this packet would not move the point
  logic keep_strict;

  assign keep_strict = from_eligible ? point_q > to_point(eligible_tau_q) : point_q > op_keep_group;
  assign peak_eligible = gap_q >= op_peak_gap;
  assign peak_group = op_peak_group >= point_q;
  assign peak = keep ? (from_eligible ? peak_eligible : peak_group) : op_restart_peak;

  // STEP CANDIDATES
  // The ceilings of P_s are the whole parts of the rounded-up operands.
  run_offset_t op_sustain_ceil_step;
  run_offset_t op_sustain_ceil_tau_step;

  assign op_sustain_ceil_step = whole(op_sustain_up_step);
  assign op_sustain_ceil_tau_step = whole(op_sustain_up_tau_step);

  run_point_t  point_keep;
  run_point_t  point_restart;
  run_offset_t eligible_peak;
  run_offset_t eligible_ceil_keep;
  run_offset_t eligible_ceil_restart;
  run_offset_t tau_peak;
  run_offset_t tau_ceil_keep;
  run_offset_t tau_ceil_restart;
  run_point_t  gap_peak_keep;
  run_point_t  gap_ceil_keep;

  assign point_keep = point_q + op_sustain_step;
  assign point_restart = from_eligible ? to_point(
      eligible_tau_q
  ) + op_sustain_step : op_point_group;
  assign eligible_peak = from_eligible ? eligible_q + op_peak_step : op_eligible_peak_group;
  assign eligible_ceil_keep = whole(point_q + op_sustain_up_step);
  assign eligible_ceil_restart = from_eligible ?
      eligible_tau_q + op_sustain_ceil_step : op_eligible_ceil_group;
  assign tau_peak = from_eligible ? eligible_tau_q + op_peak_step : op_tau_peak_group;
  assign tau_ceil_keep = whole(point_q + op_sustain_up_tau_step);
  assign tau_ceil_restart = from_eligible ?
      eligible_tau_q + op_sustain_ceil_tau_step : op_tau_ceil_group;
  assign gap_peak_keep = from_eligible ? gap_q - op_peak_gap : op_peak_group - point_q;
  assign gap_ceil_keep = up_frac($unsigned(point_keep[FRAC_W-1:0]));

  run_point_t  point_next;
  run_offset_t eligible_next;
  run_offset_t eligible_tau_next;
  run_point_t  gap_next;
  run_offset_t bound_next;

  always_comb begin
    point_next = keep ? point_keep : point_restart;
    if (peak) begin
      eligible_next = eligible_peak;
      eligible_tau_next = tau_peak;
      gap_next = keep ? gap_peak_keep : op_gap_restart;
    end else begin
      eligible_next = keep ? eligible_ceil_keep : eligible_ceil_restart;
      eligible_tau_next = keep ? tau_ceil_keep : tau_ceil_restart;
      gap_next = keep ? gap_ceil_keep : op_frac_restart;
    end
    bound_next = from_eligible ? eligible_q + op_hold : op_bound_group;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      stepped_q <= 1'b0;
    end else if (load_q) begin
      valid_q   <= 1'b1;
      stepped_q <= 1'b0;
    end else if (step && valid_q) begin
      stepped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_q) begin
      point_q        <= loaded_point;
      eligible_q     <= loaded_eligible;
      eligible_tau_q <= loaded_eligible_tau;
      gap_q          <= loaded_gap;
      bound_q        <= loaded_eligible;
    end else if (step) begin
      point_q            <= point_next;
      eligible_q         <= eligible_next;
      eligible_tau_q     <= eligible_tau_next;
      gap_q              <= gap_next;
      bound_q            <= bound_next;
      slack_gap_q        <= op_slack_gap;
      slack_gap_step_q   <= op_slack_gap_step;
      tau_less_gap_q     <= op_tau_less_gap;
      gap_over_horizon_q <= op_gap_over_horizon;
    end else begin
      point_q        <= point_q + to_point(op_hold);
      eligible_q     <= eligible_q + op_hold;
      eligible_tau_q <= eligible_tau_q + op_hold;
      bound_q        <= bound_q + op_hold;
    end
  end

  // SECOND STAGE: DUE DATE AND GATES
  // A load may bring a new tau into the constants one cycle before the
  // chain registers take the loaded state, so the due date of that cycle is
  // marked invalid.
  // D~ = E~ + min(max(ceil(S~) + tau - E~, d), H), where ceil(S~) - E~ is
  // the negated whole part of the gap register and d = min(ceil(P_s - P_p),
  // tau). Each outcome is one add, and the compares pick one.
  run_offset_t gap_whole;
  logic        point_slack;
  logic        point_over_horizon;
  run_offset_t due_point;
  run_offset_t due_gap;
  run_offset_t due_tau;
  run_offset_t due_horizon;
  run_offset_t due_next;

  assign gap_whole = whole(gap_q);
  assign point_slack = gap_whole <= tau_less_gap_q;
  assign point_over_horizon = gap_whole < tau_horizon_q;
  assign due_point = whole(point_q + tau_due_q);
  assign due_gap = eligible_q + slack_gap_step_q;
  assign due_tau = eligible_q + tau_step_q;
  assign due_horizon = eligible_q + (HORIZON - STEP);

  always_comb begin
    if (point_slack) begin
      due_next = point_over_horizon ? due_horizon : due_point;
    end else if (slack_gap_q >= tau_q) begin
      due_next = tau_over_horizon_q ? due_horizon : due_tau;
    end else begin
      due_next = gap_over_horizon_q ? due_horizon : due_gap;
    end
  end

  // STEP RECORD
  logic made_q;
  logic kept_q;
  logic bounded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      made_q <= 1'b0;
    end else begin
      made_q <= step && !load_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      kept_q    <= keep_strict;
      bounded_q <= !from_eligible;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_valid <= 1'b0;
    end else begin
      due_valid <= valid_q && stepped_q && !(load_q && !load_keep_q);
    end
  end

  always_ff @(posedge clk) begin
    due            <= due_next;
    eligible_ready <= eligible_q <= lead_step_q;
    group_ready    <= op_group_gate <= lead_step_q;
    close          <= eligible_q - bound_q < STEP_LIMIT;
  end

  assign valid           = valid_q;
  assign stepped         = stepped_q;
  assign point           = point_q;
  assign eligible        = eligible_q;
  assign eligible_tau    = eligible_tau_q;
  assign departure_bound = bound_q;
  assign made            = made_q;
  assign kept            = kept_q;
  assign bounded         = bounded_q;
  assign shifting        = op_shift != '0 && !load_q;
  assign shifting_amount = op_shift;

endmodule

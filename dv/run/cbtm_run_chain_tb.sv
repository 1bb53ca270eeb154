// Unit testbench of the run chain, checked against dv/run/run_ref.c.
module cbtm_run_chain_tb;
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;

  import "DPI-C" function void run_chain_ref(
    input longint unsigned now,
    input longint unsigned s_point,
    input int full,
    input longint unsigned eligible,
    input longint unsigned tau,
    input longint unsigned sustain,
    input longint unsigned peak,
    input int group_valid,
    input longint unsigned group_eligible,
    input int floor,
    output longint unsigned res_s_point,
    output longint unsigned res_eligible,
    output longint unsigned res_due,
    output longint unsigned res_bound,
    output int res_close,
    output int res_bounded
  );

  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);
  localparam int HISTORY = 8;
  localparam longint unsigned TAU_MAX = 64'd214_748_364_800_000;  // 2^24 bytes at 1 Mb/s
  localparam longint unsigned INTERVAL_LOW = 64'd64 << 16;
  localparam longint unsigned INTERVAL_HIGH = 64'd12_800_000 << 16;
  localparam int CORNER_LOADS = 24;
  localparam time_t AHEAD_LIMIT = AHEAD_WINDOW - (time_t'(1) << 38);  // room for one more step

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  tau_t tau;
  logic [LEAD_W-1:0] lead;
  logic load;
  logic load_keep;
  run_point_t load_point;
  logic load_full;
  run_offset_t load_eligible;
  logic step;
  product_t next_sustain;
  product_t next_peak;
  logic next_group_valid;
  run_offset_t next_group;
  logic next_floor;
  logic shift;
  run_offset_t shift_amount;
  logic valid;
  logic stepped;
  run_point_t point;
  run_offset_t eligible;
  run_offset_t eligible_tau;
  run_offset_t departure_bound;
  logic made;
  logic kept;
  logic bounded;
  logic shifting;
  run_offset_t shifting_amount;
  logic due_valid;
  run_offset_t due;
  logic eligible_ready;
  logic group_ready;
  logic close;

  cbtm_run_chain u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tau             (tau),
      .lead            (lead),
      .load            (load),
      .load_keep       (load_keep),
      .load_point      (load_point),
      .load_full       (load_full),
      .load_eligible   (load_eligible),
      .step            (step),
      .next_sustain    (next_sustain),
      .next_peak       (next_peak),
      .next_group_valid(next_group_valid),
      .next_group      (next_group),
      .next_floor      (next_floor),
      .shift           (shift),
      .shift_amount    (shift_amount),
      .valid           (valid),
      .stepped         (stepped),
      .point           (point),
      .eligible        (eligible),
      .eligible_tau    (eligible_tau),
      .departure_bound (departure_bound),
      .made            (made),
      .kept            (kept),
      .bounded         (bounded),
      .shifting        (shifting),
      .shifting_amount (shifting_amount),
      .due_valid       (due_valid),
      .due             (due),
      .eligible_ready  (eligible_ready),
      .group_ready     (group_ready),
      .close           (close)
  );

  always #5 clk = ~clk;

  // REFERENCE STATE
  typedef struct {
    bit valid;
    bit stepped;
    longint unsigned s_point;
    bit full;
    time_t eligible;
    time_t due;
    time_t bound;
    bit close;
    bit kept;
    bit bounded;
    longint unsigned tau;
  } chain_t;

  typedef struct {
    product_t sustain;
    product_t peak;
    bit group_valid;
    run_offset_t group;
    bit floor;
    time_t now;
    logic [LEAD_W-1:0] lead;
  } operands_t;

  chain_t cur;
  chain_t prev;
  chain_t loaded;
  chain_t step_result;
  operands_t history[HISTORY];
  time_t now;
  longint cycle;
  longint load_at;
  longint keep_load_at;  // a restart load, which keeps the due date valid
  longint step_at;
  run_offset_t shift_due[longint];  // shifts by the update that they reach, two may be in flight
  run_offset_t shift_value;
  longint made_at;
  longint steps_left;
  longint unsigned tau_value;
  int errors;
  longint checks;
  longint steps_made;
  longint loads_made;
  longint steps_with_load;
  longint restarts_seen;
  longint peaks_seen;
  longint group_bounds_seen;
  longint shifts_made;
  longint keep_loads;
  longint kept_seen;
  longint bounded_seen;
  longint shifts_in_flight;  // presented while another was in flight

  // HELPERS
  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic longint unsigned rand_below(longint unsigned limit);
    return (limit == 0) ? 0 : rand64() % limit;
  endfunction

  // Windowed offset of x from r, as the specification compares times
  function automatic longint window(time_t x, time_t r);
    time_t d;
    d = x - r;
    return (d < AHEAD_WINDOW) ? longint'(d) : longint'(d) - (longint'(1) << TIME_W);
  endfunction

  function automatic time_t from_offset(run_offset_t x, time_t r);
    return r + time_t'(x);
  endfunction

  function automatic longint unsigned point_from_offset(run_point_t x, time_t r);
    return {r, FRAC_W'(0)} + longint'(x);
  endfunction

  task automatic mismatch(string what, longint unsigned seen, longint unsigned expected);
    errors++;
    if (errors <= 20) begin
      $display("cycle %0d: %s is %h, expected %h", cycle, what, seen, expected);
    end
  endtask

  function automatic longint unsigned draw_interval();
    case ($urandom_range(
        0, 3
    ))
      0: return INTERVAL_LOW;
      1: return INTERVAL_LOW + rand_below(64'd1 << 24);
      2: return INTERVAL_LOW + rand_below(64'd1 << 32);
      default: return INTERVAL_LOW + rand_below(INTERVAL_HIGH - INTERVAL_LOW + 1);
    endcase
  endfunction

  function automatic longint unsigned draw_tau(longint unsigned sustain);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return 0;
      3: return TAU_MAX;
      4: return rand_below(64'd200_000);
      default: return (rand_below((64'd1 << 24) + 1) * sustain) >> 16;
    endcase
  endfunction

  // A bound near now half of the time, so that it competes with E
  function automatic run_offset_t draw_near_offset();
    case ($urandom_range(
        0, 3
    ))
      0: return run_offset_t'(longint'(rand_below(64'd200_000)) - 64'sd100_000);
      1: return run_offset_t'(longint'(rand_below(64'd1 << 30)) - (64'sd1 << 29));
      2: return run_offset_t'(longint'(rand_below(64'd1 << 42)));
      default: return -run_offset_t'(longint'(rand_below(64'd1 << 44)));
    endcase
  endfunction

  // OPERANDS
  longint unsigned sustain_interval;
  longint unsigned peak_interval;

  task automatic draw_operands();
    int wire_bytes;
    wire_bytes = $urandom_range(LEN_MIN + WIRE_EXTRA, LEN_MAX + WIRE_EXTRA + 255);
    if ($urandom_range(0, 7) == 0) begin
      peak_interval = sustain_interval;
    end else if ($urandom_range(0, 7) == 0) begin
      peak_interval = draw_interval();
      if (peak_interval > sustain_interval) begin
        peak_interval = sustain_interval;
      end
    end
    next_sustain = product_t'(64'(wire_bytes) * sustain_interval);
    next_peak = product_t'(64'(wire_bytes) * peak_interval);
    next_group_valid = $urandom_range(0, 1) == 1;
    next_group = draw_near_offset();
    next_floor = $urandom_range(0, 1) == 1;
  endtask

  // LOADS
  // Corner loads first: full buckets, TDT exactly at now and one fraction
  // either side, TDT 2^40 behind now, the ahead and behind window edges of
  // S and E, and the behind limit of the scrubber.
  task automatic draw_load(int index, bit keep);
    longint unsigned tau_point;
    if (!keep) begin
      sustain_interval = draw_interval();
      peak_interval = sustain_interval - rand_below(sustain_interval - INTERVAL_LOW + 1);
      tau_value = draw_tau(sustain_interval);
    end
    tau_point = tau_value << 16;
    load_full = 1'b0;
    load_eligible = draw_near_offset();
    case (index)
      0: load_full = 1'b1;
      1: load_point = -run_point_t'(tau_point);
      2: load_point = -run_point_t'(tau_point) - 1;
      3: load_point = -run_point_t'(tau_point) + 1;
      4: load_point = -run_point_t'(tau_point) - (run_point_t'(1) << 56);
      5: load_point = -run_point_t'(tau_point) - (run_point_t'(1) << 56) + 1;
      6: load_point = run_point_t'({AHEAD_LIMIT, FRAC_W'(0)}) - 1;
      7:
      load_point = -((run_point_t'(1) << (TIME_W + FRAC_W)) - (run_point_t'(1) << (45 + FRAC_W)));
      8: begin
        load_point = '0;
        load_eligible = run_offset_t'(AHEAD_LIMIT) - 1;
      end
      9: begin
        load_point = '0;
        load_eligible = -((run_offset_t'(1) << TIME_W) - (run_offset_t'(1) << AHEAD_WINDOW_W));
      end
      10: begin
        load_point = '0;
        load_eligible = '0;
        tau_value = 0;
      end
      11: begin
        tau_value = TAU_MAX;
        load_point = -run_point_t'(TAU_MAX << 16);
        load_eligible = '0;
      end
      12: begin
        tau_value  = 0;
        load_full  = 1'b1;
        load_point = '0;
      end
      13: load_point = -(run_point_t'(1) << (40 + FRAC_W));
      14: load_eligible = -(run_offset_t'(1) << 40);
      15: load_eligible = -run_offset_t'(1);
      default: begin
        load_full = $urandom_range(0, 5) == 0;
        case ($urandom_range(
            0, 3
        ))
          0: load_point = run_point_t'(longint'(rand_below(64'd1 << 40)) - (64'sd1 << 39));
          1:
          load_point = -run_point_t'(tau_point) + run_point_t'(longint'(rand_below(64'd1 << 36))) -
              (run_point_t'(1) << 35);
          2: load_point = run_point_t'(longint'(rand_below(64'd1 << 58)));
          default: load_point = -run_point_t'(rand_below(64'hE000_0000_0000_0000));
        endcase
      end
    endcase
    // The chain has no floor at now, so its compares are made from E. A
    // bucket point is never further ahead of E than the window allows S
    // ahead of now.
    if (load_point - run_point_t'({load_eligible, FRAC_W'(0)}) >= {AHEAD_LIMIT, FRAC_W'(0)}) begin
      load_point = run_point_t'({load_eligible, FRAC_W'(0)})
          + run_point_t'(rand_below(64'd1 << (40 + FRAC_W)));
    end
    tau = tau_t'(tau_value);
    if ($urandom_range(0, 7) == 0) begin
      lead = $urandom();
    end
  endtask

  // STATE WITHIN THE WINDOW
  // The specification keeps S and E less than 2^43 ahead of now, so a chain
  // that has run far ahead is loaded again before its next step.
  function automatic bit in_window(chain_t state, time_t at);
    time_t e_ahead;
    time_t s_ahead;
    e_ahead = state.eligible - at;
    s_ahead = time_t'(state.s_point >> FRAC_W) - at;
    return (e_ahead < AHEAD_LIMIT || e_ahead >= AHEAD_WINDOW)
        && (state.full || s_ahead < AHEAD_LIMIT || s_ahead >= (time_t'(1) << 45));
  endfunction

  // CHECKS
  task automatic check_outputs();
    operands_t older;
    bit prev_due_valid;
    longint group_offset;
    bit group_expected;

    if (valid !== cur.valid) mismatch("valid", 64'(valid), 64'(cur.valid));
    if (stepped !== cur.stepped) mismatch("stepped", 64'(stepped), 64'(cur.stepped));
    if (cur.valid && cur.stepped) begin
      checks++;
      if (point_from_offset(point, now) != cur.s_point) begin
        mismatch("S", point_from_offset(point, now), cur.s_point);
      end
      if (from_offset(eligible, now) != cur.eligible) begin
        mismatch("E", 64'(from_offset(eligible, now)), 64'(cur.eligible));
      end
      if (from_offset(eligible_tau, now) != cur.eligible - time_t'(cur.tau)) begin
        mismatch("E - tau", 64'(from_offset(eligible_tau, now)),
                 64'(cur.eligible - time_t'(cur.tau)));
      end
      if (from_offset(departure_bound, now) != cur.bound) begin
        mismatch("departure bound", 64'(from_offset(departure_bound, now)), 64'(cur.bound));
      end
    end

    // Step record and shift
    if (made !== (made_at == cycle)) mismatch("made", 64'(made), 64'(made_at == cycle));
    if (made_at == cycle) begin
      checks++;
      if (kept !== cur.kept) mismatch("kept", 64'(kept), 64'(cur.kept));
      if (bounded !== cur.bounded) mismatch("bounded", 64'(bounded), 64'(cur.bounded));
      if (cur.bounded) bounded_seen++;
      if (cur.kept) kept_seen++;
    end
    if (shifting !== shift_due.exists(cycle)) begin
      mismatch("shifting", 64'(shifting), 64'(shift_due.exists(cycle)));
    end
    if (shift_due.exists(cycle) && shifting_amount != shift_due[cycle]) begin
      mismatch("shift amount", 64'(shifting_amount), 64'(shift_due[cycle]));
    end

    // Second stage, from the chain state of the last cycle
    // The cycle after a start load takes the new tau, so its due date is
    // invalid, and a restart load keeps it
    prev_due_valid = prev.valid && prev.stepped && (load_at != cycle || keep_load_at == cycle);
    if (due_valid !== prev_due_valid) begin
      mismatch("due valid", 64'(due_valid), 64'(prev_due_valid));
    end
    if (prev_due_valid) begin
      checks++;
      if (from_offset(due, now) != prev.due) begin
        mismatch("D", 64'(from_offset(due, now)), 64'(prev.due));
        if (errors <= 5)
          $display(
              "  S %h E %h bound %h tau %h now %h",
              prev.s_point,
              prev.eligible,
              prev.bound,
              prev.tau,
              now
          );
      end
      if (close !== prev.close) mismatch("close", 64'(close), 64'(prev.close));
      if (eligible_ready !== (window(prev.eligible, now) <= longint'(history[1].lead))) begin
        mismatch("eligible ready", 64'(eligible_ready), 64'(window(prev.eligible, now
                 ) <= longint'(history[1].lead)));
      end
    end

    // Group gate of the operands that were in the operand stage last cycle
    if (cycle >= HISTORY) begin
      older = history[2];
      group_offset = window(older.now + time_t'(older.group), history[0].now);
      group_expected = (older.group_valid && group_offset > 0) ?
          (group_offset - longint'(STEP) <= longint'(history[1].lead)) : 1'b1;
      checks++;
      if (group_ready !== group_expected)
        mismatch("group ready", 64'(group_ready), 64'(group_expected));
    end
  endtask

  // REFERENCE STEP
  task automatic reference_step();
    operands_t ops;
    longint unsigned s_next;
    longint unsigned e_next;
    longint unsigned due_next;
    longint unsigned bound;
    int close_next;
    int bounded_next;
    ops = history[1];
    run_chain_ref(64'(now), cur.s_point, int'(cur.full), 64'(cur.eligible), tau_value,
                  64'(ops.sustain), 64'(ops.peak), int'(ops.group_valid),
                  64'(ops.now + time_t'(ops.group)), int'(ops.floor), s_next, e_next, due_next, bound,
                  close_next, bounded_next);
    step_result = '{
        valid: 1'b1,
        stepped: 1'b1,
        s_point: s_next,
        full: 1'b0,
        eligible: time_t'(e_next),
        due: time_t'(due_next),
        bound: time_t'(bound),
        close: close_next != 0,
        kept: (s_next - 64'(ops.sustain)) != (64'(time_t'(bound - tau_value)) << FRAC_W),
        bounded: bounded_next != 0,
        tau: tau_value
    };
    if (time_t'(bound) != now && time_t'(bound) != cur.eligible) group_bounds_seen++;
    if (s_next != cur.s_point + 64'(ops.sustain)) restarts_seen++;
    if (time_t'(e_next) != time_t'((s_next + 64'hFFFF) >> FRAC_W)) peaks_seen++;
  endtask

  // MAIN
  longint cycles;
  int seed;
  longint unsigned now_start;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200_000;
    // now crosses the 2^48 wrap a quarter of the way in
    now_start = (64'd1 << TIME_W) - 64'(STEP) * 64'(cycles / 4);
    void'($urandom(seed));

    errors = 0;
    checks = 0;
    steps_made = 0;
    loads_made = 0;
    steps_with_load = 0;
    restarts_seen = 0;
    peaks_seen = 0;
    group_bounds_seen = 0;
    load = 1'b0;
    load_keep = 1'b0;
    step = 1'b0;
    shift = 1'b0;
    shift_amount = '0;
    tau = '0;
    tau_value = 0;
    lead = RELEASE_LEAD_RESET;
    load_point = '0;
    load_full = 1'b0;
    load_eligible = '0;
    sustain_interval = INTERVAL_LOW;
    peak_interval = INTERVAL_LOW;
    draw_operands();
    cur = '{default: 0};
    prev = cur;
    load_at = -1;
    keep_load_at = -1;
    step_at = -1;
    shift_value = '0;
    made_at = -1;
    shifts_made = 0;
    keep_loads = 0;
    kept_seen = 0;
    bounded_seen = 0;
    shifts_in_flight = 0;
    steps_left = 0;
    for (int i = 0; i < HISTORY; i++) history[i] = '{default: 0};

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      now = time_t'(now_start) + time_t'(cycle) * STEP;

      // Effects of the commands of earlier cycles
      if (step_at == cycle) cur = step_result;
      if (load_at == cycle) cur = loaded;

      check_outputs();
      prev = cur;

      // A shift moves the state that this cycle's update starts from
      if (shift_due.exists(cycle)) begin
        cur.s_point += 64'(shift_due[cycle]) << FRAC_W;
        cur.eligible += time_t'(shift_due[cycle]);
        cur.bound += time_t'(shift_due[cycle]);
        cur.due += time_t'(shift_due[cycle]);
      end

      // New commands. A load lands one cycle after it is presented, so none
      // is presented in the cycle after a shift, whose update it would replace.
      load = 1'b0;
      load_keep = 1'b0;
      step = 1'b0;
      shift = 1'b0;
      if (load_at <= cycle && !shift_due.exists(cycle + 1)
          && (steps_left <= 0 || !in_window(cur, now))) begin
        // A restart reloads the chain while the step issued before it is
        // still being made, under the old tau.
        if (cur.valid && in_window(cur, now) && $urandom_range(0, 3) == 0) begin
          step = 1'b1;
          reference_step();
          step_at = cycle + 1;
          made_at = cycle + 1;
          steps_made++;
          steps_with_load++;
        end
        // A restart load keeps the contract and tau
        load_keep = cur.valid && loads_made >= CORNER_LOADS && $urandom_range(0, 2) == 0;
        draw_load(loads_made < CORNER_LOADS ? int'(loads_made) : CORNER_LOADS, load_keep);
        if (load_keep) begin
          keep_load_at = cycle + 2;
          keep_loads++;
        end
        load = 1'b1;
        loaded = '{
            valid: 1'b1,
            stepped: 1'b0,
            s_point: {now, FRAC_W'(0)} + longint'(load_point),
            full: load_full,
            eligible: now + time_t'(load_eligible),
            due: '0,
            bound: '0,
            close: 1'b0,
            kept: 1'b0,
            bounded: 1'b0,
            tau: tau_value
        };
        load_at = cycle + 2;
        steps_left = (loads_made < CORNER_LOADS) ? 4 : longint'($urandom_range(1, 40));
        loads_made++;
      end else if (cur.valid && load_at <= cycle && $urandom_range(0, 9) < 7) begin
        step = 1'b1;
        reference_step();
        step_at = cycle + 1;
        made_at = cycle + 1;
        steps_left--;
        steps_made++;
      end
      if (!load && cur.valid && load_at <= cycle && in_window(cur, now)
          && $urandom_range(0, 9) == 0) begin
        shift = 1'b1;
        shift_value = run_offset_t'(1 + rand_below(64'd1 << 22));
        if (shift_due.exists(cycle + 1)) shifts_in_flight++;
        shift_due[cycle+2] = shift_value;
        shifts_made++;
      end
      shift_amount = shift_value;
      draw_operands();

      for (int i = HISTORY - 1; i > 0; i--) history[i] = history[i-1];
      history[0] = '{
          sustain: next_sustain,
          peak: next_peak,
          group_valid: next_group_valid,
          group: next_group,
          floor: next_floor,
          now: now,
          lead: lead
      };

      @(posedge clk);
      #1;
    end

    $display(
        "run_chain: %0d cycles, %0d loads (%0d beside a step, %0d keeping tau), %0d steps, %0d restarts, %0d kept points, %0d peak terms, %0d group bounds, %0d floor or group bounds, %0d shifts (%0d beside another), %0d checks, %0d errors",
        cycles, loads_made, steps_with_load, keep_loads, steps_made, restarts_seen, kept_seen,
        peaks_seen, group_bounds_seen, bounded_seen, shifts_made, shifts_in_flight, checks, errors);
    if (errors != 0 || steps_made < cycles / 4 || restarts_seen == 0 || peaks_seen == 0
        || group_bounds_seen == 0 || steps_with_load == 0 || shifts_made == 0 || keep_loads == 0
        || kept_seen == 0 || bounded_seen == 0 || shifts_in_flight == 0) begin
      $fatal(1, "run_chain: FAIL");
    end
    $display("run_chain: PASS");
    $finish;
  end

endmodule

// Stamp of the presented command and the group state after each departure.
module cbtm_dispatch_stamp
  import cbtm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input time_t              now,
    input logic  [LEAD_W-1:0] lookahead,

    input logic  handshake,
    input time_t wire_ahead,  // end of the last departure, kept no earlier than now
    input logic load_after,  // the next command loads if the presented one departs
    input logic load_idle,   // the next command loads with no departure
    input logic take,  // a new next command is taken
    input group_t take_group,
    input logic take_enable,

    // Next command, times relative to now
    input group_t  next_group,
    input logic    next_enable,
    input time_t   next_eligible,
    input spoint_t next_s_point,
    input time_t   next_group_eligible,
    input logic    next_full,  // group bucket full, S_g and E_g do not count
    input time_t   next_wire,  // 64 w
    input time_t   next_peak,  // ceil(w I_p)
    input spoint_t next_tail,  // w I_s - tau
    input time_t   next_tail_ceil,  // ceil(w I_s) - tau
    input time_t   next_wire_step,  // the same four, less one cycle of time
    input time_t   next_peak_step,
    input spoint_t next_tail_step,
    input time_t   next_tail_ceil_step,
    input spoint_t next_sustain_step,  // w I_s less one cycle
    input spoint_t next_sustain_up_step,  // w I_s + 0xFFFF less one cycle, for the ceiling

    // Queue lane of a run packet
    input logic     next_q_chain,  // the next command is the run packet behind the presented one
    input spoint_t  next_q_point,  // S of its queue, absolute
    input logic     next_q_full,
    input tau_t     next_q_tau,
    input product_t next_q_sustain,
    input product_t next_q_peak,

    output time_t stamp,
    output time_t departure,
    output time_t launch_ahead,  // end of the departing frame, from the next cycle's now

    // Load check against the lookahead
    output logic chain,  // the next command's group departs if the presented one does
    output logic state_beyond,  // E_g without that departure lies beyond now + lookahead
    output logic chain_beyond,  // E_g after that departure lies beyond now + lookahead
    output time_t state_eligible,  // E_g without that departure, or now when it does not count

    // Departure two cycles back, as written to the group state
    output logic    written_valid,
    output group_t  written_group,
    output spoint_t written_s_point,
    output time_t   written_eligible,
    output spoint_t written_s_offset,
    output time_t   written_e_offset
);

  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);
  localparam spoint_t STEP_POINT = {STEP, FRAC_W'(0)};
  localparam spoint_t ROUND_UP = SPOINT_W'((1 << FRAC_W) - 1);
  localparam int CANDIDATES = 5;
  localparam int OUTCOMES = 2;
  localparam int IDLE = 0;  // no departure this cycle
  localparam int AFTER = 1;  // the presented command departs this cycle

  function automatic logic ahead(time_t offset);
    return offset < AHEAD_WINDOW;
  endfunction

  function automatic logic not_before(time_t x, time_t y);
    return {ahead(x), x} >= {ahead(y), y};
  endfunction

  function automatic logic beyond(time_t offset, logic [LEAD_W-1:0] limit);
    return ahead(offset) && (offset > TIME_W'(limit));
  endfunction

  function automatic logic point_not_before(spoint_t x, spoint_t y);
    return {ahead(x[SPOINT_W-1:FRAC_W]), x} >= {ahead(y[SPOINT_W-1:FRAC_W]), y};
  endfunction

  // PRESENTED COMMAND
  // Every time below is an offset from the current now and moves down by
  // one cycle each clock. The *_end and tail values assume the departure
  // happens at the stamp; the plain ones assume it happens at now.
  typedef struct packed {
    group_t  group;
    logic    enable;
    logic    full;  // the departure restarts the group bucket at a - tau
    time_t   stamp;
    time_t   wire_end;
    time_t   peak_end;
    spoint_t tail_end;
    time_t   tail_ceil_end;
    time_t   wire_time;
    time_t   peak;
    spoint_t tail;
    time_t   tail_ceil;
    spoint_t s_sum;  // S_g + w I_s
    time_t   s_sum_ceil;
    time_t   stamp_abs;
    // queue lane, used when the next command is the same run queue's
    logic    q_full;
    logic    q_far;  // tau of 2^48 or more, so a - tau + P_s is never the later bucket point
    time_t   q_front_end;  // a + max(ceil(P_p), ceil(P_s) - tau)
    time_t   q_front;
    spoint_t q_tail_end;  // a - tau + P_s
    spoint_t q_tail;
    spoint_t q_s_sum;  // S + P_s
    time_t   q_s_sum_ceil;
  } presented_t;

  presented_t cur;
  logic       cur_at_stamp;  // stamp is not behind now, so a = p

  // DEPARTURE
  spoint_t    tail_point;
  time_t      tail_ceil;
  time_t      peak_end;
  time_t      wire_end;
  logic       take_tail;
  spoint_t    s_new;
  time_t      s_new_ceil;
  time_t      e_new;

  assign tail_point = cur_at_stamp ? cur.tail_end : cur.tail;
  assign tail_ceil = cur_at_stamp ? cur.tail_ceil_end : cur.tail_ceil;
  assign peak_end = cur_at_stamp ? cur.peak_end : cur.peak;
  assign wire_end = cur_at_stamp ? cur.wire_end : cur.wire_time;
  assign take_tail = cur.full || point_not_before(tail_point, cur.s_sum);
  assign s_new = take_tail ? tail_point : cur.s_sum;
  assign s_new_ceil = take_tail ? tail_ceil : cur.s_sum_ceil;
  assign e_new = not_before(peak_end, s_new_ceil) ? peak_end : s_new_ceil;

  // QUEUE LANE
  // The run queue's next E is max(a + max(ceil(P_p), ceil(P_s) - tau),
  // ceil(S + P_s)), the last term only for a bucket that is not full. A run
  // packet loaded behind its queue's departure takes these two terms into
  // the stamp maximum, as the group's terms are taken in a chain.
  time_t   q_front_dep;
  spoint_t q_tail_point;
  logic    q_take_tail;
  time_t   q_peak_ceil;
  time_t   q_sustain_ceil;
  time_t   q_tail_ceil;
  logic    q_far;
  time_t   q_front_own;
  time_t   q_front_chain;
  spoint_t q_tail;
  spoint_t q_point;

  assign q_front_dep = cur_at_stamp ? cur.q_front_end : cur.q_front;
  assign q_tail_point = cur_at_stamp ? cur.q_tail_end : cur.q_tail;
  assign q_take_tail = cur.q_full || (!cur.q_far && point_not_before(q_tail_point, cur.q_s_sum));

  assign q_peak_ceil = TIME_W'(next_q_peak[PROD_W-1:FRAC_W]) + TIME_W'(|next_q_peak[FRAC_W-1:0]);
  assign q_sustain_ceil = TIME_W'(next_q_sustain[PROD_W-1:FRAC_W])
      + TIME_W'(|next_q_sustain[FRAC_W-1:0]);
  assign q_tail_ceil = q_sustain_ceil - next_q_tau[TIME_W-1:0];
  assign q_far = |next_q_tau[TAU_W-1:TIME_W];
  assign q_front_chain = (!q_far && ahead(q_tail_ceil) && q_tail_ceil > q_peak_ceil) ? q_tail_ceil
      : q_peak_ceil;
  assign q_front_own = ((!q_far || next_q_full) && ahead(q_tail_ceil) && q_tail_ceil > q_peak_ceil)
      ? q_tail_ceil : q_peak_ceil;
  assign q_tail = SPOINT_W'(next_q_sustain) - {next_q_tau[TIME_W-1:0], FRAC_W'(0)};
  assign q_point = next_q_point - {now, FRAC_W'(0)};

  // GROUP STATE OF THE NEXT COMMAND
  logic    dep_1_valid;
  group_t  dep_1_group;
  spoint_t dep_1_s;
  time_t   dep_1_e;
  logic    dep_2_valid;
  group_t  dep_2_group;
  spoint_t dep_2_s;
  time_t   dep_2_e;
  spoint_t dep_2_s_abs;
  time_t   dep_2_e_abs;

  logic    chain_match;
  logic    hit_1;
  logic    hit_2;
  time_t   group_eligible;
  spoint_t group_s_point;
  logic    group_full;

  assign chain_match = cur.enable && next_enable && (next_group == cur.group);
  assign hit_1 = dep_1_valid && (next_group == dep_1_group);
  assign hit_2 = dep_2_valid && (next_group == dep_2_group);
  assign group_eligible = hit_1 ? dep_1_e : (hit_2 ? dep_2_e : next_group_eligible);
  assign group_s_point = hit_1 ? dep_1_s : (hit_2 ? dep_2_s : next_s_point);
  assign group_full = !hit_1 && !hit_2 && next_full;

  // GROUP MATCH OF THE LOAD DECISIONS
  // The match above drives several hundred loads of the departure outcome,
  // so abc buffers it as a long chain. The bounce and load decisions take a
  // registered copy instead, formed from the commands that move into the
  // next and presented places.
  logic load;
  logic chain_taken;

  assign load = handshake ? load_after : load_idle;
  assign chain_taken = take_enable && (load ? next_enable && (next_group == take_group)
      : cur.enable && (cur.group == take_group));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain <= 1'b0;
    end else if (take) begin
      chain <= chain_taken;
    end else if (load) begin
      chain <= next_enable;
    end
  end

  // LOAD CHECK
  // Each stored offset is compared on its own and the results are selected,
  // so the group compares and the lookahead compares run side by side. After
  // a departure of the same group the new E_g is the latest of its terms.
  logic beyond_dep_1;
  logic beyond_dep_2;
  logic beyond_own;
  logic beyond_peak;
  logic beyond_tail;
  logic beyond_sum;

  assign beyond_dep_1 = beyond(dep_1_e, lookahead);
  assign beyond_dep_2 = beyond(dep_2_e, lookahead);
  assign beyond_own = !next_full && beyond(next_group_eligible, lookahead);
  assign state_beyond = next_enable && (hit_1 ? beyond_dep_1 : (hit_2 ? beyond_dep_2 : beyond_own));
  assign state_eligible = (next_enable && !group_full) ? group_eligible + now : now;

  assign beyond_peak = cur_at_stamp ? beyond(cur.peak_end, lookahead) : beyond(cur.peak, lookahead);
  assign beyond_tail = cur_at_stamp ? beyond(
      cur.tail_ceil_end, lookahead
  ) : beyond(
      cur.tail_ceil, lookahead
  );
  assign beyond_sum = !cur.full && beyond(cur.s_sum_ceil, lookahead);
  assign chain_beyond = beyond_peak || beyond_tail || beyond_sum;

  // NEXT STAMP, BOTH OUTCOMES
  // The stamp is the latest of up to four candidates. Both outcomes are
  // evaluated from registers, and the handshake only selects between them,
  // so TREADY sees one mux level before the flops. When the next command
  // belongs to the group that departs, the group's new E is taken apart into
  // its three terms so that no result of the departure feeds a compare.
  time_t candidate      [OUTCOMES][CANDIDATES];
  logic  candidate_valid[OUTCOMES][CANDIDATES];
  logic  win            [OUTCOMES][CANDIDATES];

  always_comb begin
    candidate[IDLE][0] = wire_ahead;
    candidate_valid[IDLE][0] = 1'b1;
    candidate[IDLE][1] = group_eligible;
    candidate_valid[IDLE][1] = next_enable && !group_full;
    candidate[IDLE][2] = STEP;
    candidate_valid[IDLE][2] = 1'b1;
    candidate[IDLE][3] = next_eligible;
    candidate_valid[IDLE][3] = 1'b1;
    candidate[IDLE][4] = '0;
    candidate_valid[IDLE][4] = 1'b0;

    // The peak term covers the wire end in a chain, because I_p is at least
    // 64 ticks per byte. Outside a chain one cycle from now stays a
    // candidate, because a wire end at the far edge of the window counts as
    // behind and must lose to it.
    candidate[AFTER][0] = chain_match ? peak_end : wire_end;
    candidate_valid[AFTER][0] = 1'b1;
    candidate[AFTER][1] = chain_match ? tail_ceil : group_eligible;
    candidate_valid[AFTER][1] = chain_match || (next_enable && !group_full);
    candidate[AFTER][2] = chain_match ? cur.s_sum_ceil : STEP;
    candidate_valid[AFTER][2] = !chain_match || !cur.full;
    candidate[AFTER][3] = next_q_chain ? cur.q_s_sum_ceil : next_eligible;
    candidate_valid[AFTER][3] = !next_q_chain || !cur.q_full;
    candidate[AFTER][4] = q_front_dep;
    candidate_valid[AFTER][4] = next_q_chain;
  end

  // Ties go to the lowest index, so exactly one candidate wins.
  always_comb begin
    for (int o = 0; o < OUTCOMES; o++) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        win[o][i] = candidate_valid[o][i];
        for (int j = 0; j < CANDIDATES; j++) begin
          if (j < i && candidate_valid[o][j] && not_before(candidate[o][j], candidate[o][i])) begin
            win[o][i] = 1'b0;
          end
          if (j > i && candidate_valid[o][j] && !not_before(candidate[o][i], candidate[o][j])) begin
            win[o][i] = 1'b0;
          end
        end
      end
    end
  end

  // Bucket sums
  // The chain sum is formed for both bucket-point choices and selected with
  // an AND-OR, because synthesis would move a plain mux of two sums with a
  // common operand in front of one adder and put the compare on its input.
  spoint_t group_s_sum;
  time_t   group_s_up;
  spoint_t tail_s_sum;
  time_t   tail_s_up;
  spoint_t kept_s_sum;
  time_t   kept_s_up;
  spoint_t chain_s_sum;
  time_t   chain_s_up;

  assign group_s_sum = group_s_point + next_sustain_step;
  assign group_s_up = TIME_W'((group_s_point + next_sustain_up_step) >> FRAC_W);
  assign tail_s_sum = tail_point + next_sustain_step;
  assign tail_s_up = TIME_W'((tail_point + next_sustain_up_step) >> FRAC_W);
  assign kept_s_sum = cur.s_sum + next_sustain_step;
  assign kept_s_up = TIME_W'((cur.s_sum + next_sustain_up_step) >> FRAC_W);
  assign chain_s_sum = ({SPOINT_W{take_tail}} & tail_s_sum) | ({SPOINT_W{!take_tail}} & kept_s_sum);
  assign chain_s_up = ({TIME_W{take_tail}} & tail_s_up) | ({TIME_W{!take_tail}} & kept_s_up);

  spoint_t q_sustain_step;
  time_t   q_front_end_chain;
  spoint_t q_sustain_up_step;
  spoint_t q_own_sum;
  time_t   q_own_up;
  spoint_t q_tail_sum;
  time_t   q_tail_up;
  spoint_t q_kept_sum;
  time_t   q_kept_up;
  spoint_t q_chain_sum;
  time_t   q_chain_up;

  assign q_sustain_step = SPOINT_W'(next_q_sustain) - STEP_POINT;
  assign q_sustain_up_step = SPOINT_W'(next_q_sustain) + ROUND_UP - STEP_POINT;
  assign q_own_sum = q_point + q_sustain_step;
  assign q_own_up = TIME_W'((q_point + q_sustain_up_step) >> FRAC_W);
  assign q_tail_sum = q_tail_point + q_sustain_step;
  assign q_tail_up = TIME_W'((q_tail_point + q_sustain_up_step) >> FRAC_W);
  assign q_kept_sum = cur.q_s_sum + q_sustain_step;
  assign q_kept_up = TIME_W'((cur.q_s_sum + q_sustain_up_step) >> FRAC_W);
  assign q_chain_sum = ({SPOINT_W{q_take_tail}} & q_tail_sum)
      | ({SPOINT_W{!q_take_tail}} & q_kept_sum);
  assign q_chain_up = ({TIME_W{q_take_tail}} & q_tail_up) | ({TIME_W{!q_take_tail}} & q_kept_up);

  presented_t held;
  presented_t loaded       [OUTCOMES];
  presented_t cur_next     [OUTCOMES];
  logic       at_stamp_next[OUTCOMES];
  logic       load_outcome [OUTCOMES];

  assign load_outcome[IDLE]  = load_idle;
  assign load_outcome[AFTER] = load_after;

  always_comb begin
    held               = cur;
    held.stamp         = cur.stamp - STEP;
    held.wire_end      = cur.wire_end - STEP;
    held.peak_end      = cur.peak_end - STEP;
    held.tail_end      = cur.tail_end - STEP_POINT;
    held.tail_ceil_end = cur.tail_ceil_end - STEP;
    held.s_sum         = cur.s_sum - STEP_POINT;
    held.s_sum_ceil    = cur.s_sum_ceil - STEP;
    held.q_front_end   = cur.q_front_end - STEP;
    held.q_tail_end    = cur.q_tail_end - STEP_POINT;
    held.q_s_sum       = cur.q_s_sum - STEP_POINT;
    held.q_s_sum_ceil  = cur.q_s_sum_ceil - STEP;

    for (int o = 0; o < OUTCOMES; o++) begin
      loaded[o] = '{
          group: next_group,
          enable: next_enable,
          full: group_full,
          stamp: '0,
          wire_end: '0,
          peak_end: '0,
          tail_end: '0,
          tail_ceil_end: '0,
          wire_time: next_wire,
          peak: next_peak,
          tail: next_tail,
          tail_ceil: next_tail_ceil,
          s_sum: group_s_sum,
          s_sum_ceil: group_s_up,
          stamp_abs: '0,
          q_full: next_q_full,
          q_far: q_far,
          q_front_end: '0,
          q_front: q_front_own,
          q_tail_end: '0,
          q_tail: q_tail,
          q_s_sum: q_own_sum,
          q_s_sum_ceil: q_own_up
      };
      for (int i = 0; i < CANDIDATES; i++) begin
        if (win[o][i]) begin
          loaded[o].stamp |= candidate[o][i] - STEP;
          loaded[o].wire_end |= candidate[o][i] + next_wire_step;
          loaded[o].peak_end |= candidate[o][i] + next_peak_step;
          loaded[o].tail_end |= {candidate[o][i], FRAC_W'(0)} + next_tail_step;
          loaded[o].tail_ceil_end |= candidate[o][i] + next_tail_ceil_step;
          loaded[o].stamp_abs |= candidate[o][i] + now;
          loaded[o].q_front_end |= candidate[o][i] + q_front_own - STEP;
          loaded[o].q_tail_end |= {candidate[o][i], FRAC_W'(0)} + q_tail - STEP_POINT;
        end
      end
    end
    q_front_end_chain = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (win[AFTER][i]) begin
        q_front_end_chain |= candidate[AFTER][i] + q_front_chain - STEP;
      end
    end
    if (chain_match) begin
      loaded[AFTER].full       = 1'b0;
      loaded[AFTER].s_sum      = chain_s_sum;
      loaded[AFTER].s_sum_ceil = chain_s_up;
    end
    if (next_q_chain) begin
      loaded[AFTER].q_full       = 1'b0;
      loaded[AFTER].q_front      = q_front_chain;
      loaded[AFTER].q_front_end  = q_front_end_chain;
      loaded[AFTER].q_s_sum      = q_chain_sum;
      loaded[AFTER].q_s_sum_ceil = q_chain_up;
    end

    for (int o = 0; o < OUTCOMES; o++) begin
      cur_next[o] = load_outcome[o] ? loaded[o] : held;
      at_stamp_next[o] = load_outcome[o] || (cur_at_stamp && ahead(cur.stamp - STEP));
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_at_stamp <= 1'b0;
      dep_1_valid  <= 1'b0;
      dep_2_valid  <= 1'b0;
    end else begin
      cur_at_stamp <= handshake ? at_stamp_next[AFTER] : at_stamp_next[IDLE];
      dep_1_valid <= handshake && cur.enable;
      dep_2_valid <= dep_1_valid;
    end
  end

  always_ff @(posedge clk) begin
    cur         <= handshake ? cur_next[AFTER] : cur_next[IDLE];

    dep_1_group <= cur.group;
    dep_1_s     <= s_new - STEP_POINT;
    dep_1_e     <= e_new - STEP;
    dep_2_group <= dep_1_group;
    dep_2_s     <= dep_1_s - STEP_POINT;
    dep_2_e     <= dep_1_e - STEP;
    dep_2_s_abs <= dep_1_s + {now, FRAC_W'(0)};
    dep_2_e_abs <= dep_1_e + now;
  end

  assign stamp = cur.stamp_abs;
  assign departure = cur_at_stamp ? cur.stamp_abs : now;
  assign launch_ahead = wire_end - STEP;

  assign written_valid = dep_2_valid;
  assign written_group = dep_2_group;
  assign written_s_point = dep_2_s_abs;
  assign written_e_offset = dep_2_e;
  assign written_eligible = dep_2_e_abs;
  assign written_s_offset = dep_2_s;

endmodule

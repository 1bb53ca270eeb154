// Pending group commits: record, in-flight pick counts, and the contract switch.
module cbtm_group_commit
  import cbtm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  init_done,
    input  time_t                 now,

    // Record
    input  logic                  record_valid,
    input  group_commit_t         record,

    // Picks of each group between lookup and departure or return
    input  logic                  pick_valid,
    input  group_t                pick_group,
    input  logic                  depart_valid,
    input  group_t                depart_group,
    input  logic                  depart_pending,  // its lookup saw a commit waiting
    input  logic                  back_valid,
    input  group_t                back_group,
    input  logic                  back_pending,
    input  logic [NUM_GROUPS-1:0] in_return,
    input  logic [NUM_GROUPS-1:0] visited,  // the scrubber has read the group and not yet written it

    // Old state and contract, read one cycle after side_read
    output logic                  side_read,
    output group_t                side_group,
    input  spoint_t               old_s_point,
    input  time_t                 old_eligible,
    input  logic                  old_full,
    input  time_t                 old_tau,
    input  gen_t                  old_gen,

    // Write of the converted state and the new contract
    output logic                  write_valid,
    input  logic                  write_ready,
    output group_t                write_group,
    output spoint_t               write_s_point,
    output time_t                 write_eligible,
    output logic                  write_full,
    output logic                  write_enable,
    output gen_t                  write_gen,
    output interval_t             write_sustain,
    output interval_t             write_peak,
    output time_t                 write_tau,

    output logic [NUM_GROUPS-1:0] pending,
    output logic                  applied_valid,
    output group_t                applied_group,
    output logic                  switching,  // a switch is between its read and its write
    output group_t                switching_group
);

  localparam int FLIGHT_W = 4;  // dispatch holds at most eight picks
  typedef struct packed {
    logic              enable;
    interval_t         sustain;
    interval_t         peak;
    contract_derived_t derived;
  } record_t;

  localparam int RECORD_W = $bits(record_t);

  typedef enum logic [2:0] {
    APPLY_IDLE,
    APPLY_READ,
    APPLY_CONVERT,
    APPLY_CLAMP,
    APPLY_RAISE,
    APPLY_WRITE
  } apply_state_e;

  // IN-FLIGHT PICKS
  // Only picks looked up without a pending commit are counted. Dispatch sends
  // every pick that saw the commit waiting back at its load, so those never
  // write the group state and the switch need not wait for them.
  logic [NUM_GROUPS-1:0][FLIGHT_W-1:0] in_flight;
  logic [NUM_GROUPS-1:0]               idle;
  logic                                found;
  group_t                              found_group;
  logic                                counted_depart;
  logic                                counted_back;

  assign counted_depart = depart_valid && !depart_pending;
  assign counted_back = back_valid && !back_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        in_flight[g] <= in_flight[g]
            + FLIGHT_W'(pick_valid && pick_group == group_t'(g) && !pending[g])
            - FLIGHT_W'(counted_depart && depart_group == group_t'(g))
            - FLIGHT_W'(counted_back && back_group == group_t'(g));
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      idle[g] = (in_flight[g] == '0);
    end
  end

  // RECORD
  // A commit replaces the one pending for its group. One recorded while its
  // group is being switched keeps the group pending for another switch.
  apply_state_e  state_q;
  group_t        apply_group;
  logic          apply_stale;
  logic          apply_cut;
  logic          apply_go;
  record_t       recorded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending     <= '0;
      apply_stale <= 1'b0;
    end else begin
      if (apply_go && !apply_stale) begin
        pending[apply_group] <= 1'b0;
      end
      if (record_valid) begin
        pending[record.group] <= 1'b1;
      end
      if (side_read) begin
        apply_stale <= record_valid && record.group == found_group;
      end else if (state_q != APPLY_IDLE && record_valid && record.group == apply_group) begin
        apply_stale <= 1'b1;
      end
    end
  end

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(RECORD_W)
  ) u_pending_ram (
      .clk    (clk),
      .wr_en  (record_valid),
      .wr_addr(record.group),
      .wr_data({record.cfg.enable, record.cfg.sustain, record.cfg.peak, record.derived}),
      .rd_en  (side_read),
      .rd_addr(side_group),
      .rd_data(recorded)
  );

  // SWITCH CUT
  // A departure of the group after its selection cuts the switch, which is
  // then dropped at the write and tried again later. A pick of the group in
  // that time reads the pending flag, still set in the write cycle, so it
  // goes back at its load and needs no cut.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_cut <= 1'b0;
    end else if (side_read) begin
      apply_cut <= depart_valid && depart_group == found_group;
    end else if (state_q != APPLY_IDLE && depart_valid && depart_group == apply_group) begin
      apply_cut <= 1'b1;
    end
  end

  assign apply_go = write_valid && write_ready;

  // SELECT
  // A group is switched when it has no pick in flight, no return pass and no
  // scrub visit under way. Groups at or above the pointer go first, so a
  // group that keeps committing cannot hold back the others.
  logic [NUM_GROUPS-1:0] ready_set;
  logic [NUM_GROUPS-1:0] upper_set;
  group_t                pointer;
  logic                  upper_found;
  group_t                upper_group;
  logic                  any_group_found;
  group_t                any_group;

  assign ready_set = pending & idle & ~in_return & ~visited;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      upper_set[g] = ready_set[g] && (group_t'(g) >= pointer);
    end
  end

  cbtm_first_set #(
      .WIDTH(NUM_GROUPS)
  ) u_upper_first (
      .bits (upper_set),
      .found(upper_found),
      .index(upper_group)
  );

  cbtm_first_set #(
      .WIDTH(NUM_GROUPS)
  ) u_ready_first (
      .bits (ready_set),
      .found(any_group_found),
      .index(any_group)
  );

  assign found       = any_group_found;
  assign found_group = upper_found ? upper_group : any_group;
  assign side_read   = init_done && (state_q == APPLY_IDLE) && found;
  assign side_group  = found_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (side_read) begin
      pointer <= found_group + 1'b1;
    end
  end

  // CONVERSION
  // The debt clamp needs the converted point without wrapping, because
  // S + tau - tau' can lie beyond the ahead window after a large cut in tau. A
  // point that falls further behind than the scrubber floor is held there,
  // which is exact because such a bucket is full.
  localparam int WIDE_W = SPOINT_W + 3;  // signed distance from now, with fraction
  localparam logic signed [WIDE_W-1:0] DISTANCE_FLOOR = -$signed(
      WIDE_W'({CLAMP_BEHIND, FRAC_W'(0)})
  );

  spoint_t                   keep_s_point;
  time_t                     keep_eligible;
  logic                      keep_full;
  gen_t                      keep_gen;
  time_t                     keep_tau;
  time_t                     keep_now;
  record_t                   keep_record;
  logic signed  [WIDE_W-1:0] distance;
  logic signed  [WIDE_W-1:0] limit;
  spoint_t                   new_s_point;
  time_t                     raised_eligible;
  spoint_t                   old_offset;
  logic signed  [WIDE_W-1:0] old_distance;
  logic signed  [WIDE_W-1:0] tau_change;
  logic signed  [WIDE_W-1:0] new_distance;
  time_t                     s_ceil;

  function automatic logic not_before(time_t x, time_t y, time_t reference);
    time_t dx;
    time_t dy;
    dx = x - reference;
    dy = y - reference;
    return {dx < AHEAD_WINDOW, dx} >= {dy < AHEAD_WINDOW, dy};
  endfunction

  assign old_offset = keep_s_point - {keep_now, FRAC_W'(0)};
  assign old_distance = (old_offset[SPOINT_W-1-:(TIME_W-AHEAD_WINDOW_W)] == '0) ? $signed(
      {3'b000, old_offset}
  ) : $signed(
      {3'b111, old_offset}
  );
  assign tau_change = $signed(WIDE_W'(keep_tau)) - $signed(WIDE_W'(keep_record.derived.tau));
  assign new_distance = old_distance + (tau_change <<< FRAC_W);
  assign s_ceil = new_s_point[SPOINT_W-1:FRAC_W] + TIME_W'(new_s_point[FRAC_W-1:0] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= APPLY_IDLE;
    end else begin
      case (state_q)
        APPLY_IDLE: begin
          if (side_read) begin
            state_q <= APPLY_READ;
          end
        end
        APPLY_READ: state_q <= APPLY_CONVERT;
        APPLY_CONVERT: state_q <= APPLY_CLAMP;
        APPLY_CLAMP: state_q <= APPLY_RAISE;
        APPLY_RAISE: state_q <= APPLY_WRITE;
        APPLY_WRITE: begin
          if (write_ready || !write_valid) begin
            state_q <= APPLY_IDLE;
          end
        end
        default: state_q <= APPLY_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (side_read) begin
      apply_group <= found_group;
    end
    case (state_q)
      APPLY_READ: begin
        keep_s_point  <= old_s_point;
        keep_eligible <= old_eligible;
        keep_full     <= old_full;
        keep_gen      <= old_gen;
        keep_tau      <= old_tau;
        keep_record   <= recorded;
        keep_now      <= now;
      end
      APPLY_CONVERT: begin
        distance <= (new_distance < DISTANCE_FLOOR) ? DISTANCE_FLOOR : new_distance;
        limit    <= $signed(WIDE_W'({TIME_W'(keep_record.derived.debt_limit), FRAC_W'(0)}));
      end
      APPLY_CLAMP: begin
        new_s_point <= {keep_now, FRAC_W'(0)} + ((distance > limit) ?
            SPOINT_W'(unsigned'(limit)) : SPOINT_W'(unsigned'(distance)));
      end
      // The raised E_g is registered, so that the write port, and the
      // forwarding behind it, start from flops.
      APPLY_RAISE: begin
        raised_eligible <= not_before(keep_eligible, s_ceil, keep_now) ? keep_eligible : s_ceil;
      end
      APPLY_IDLE, APPLY_WRITE: ;
      default: ;
    endcase
  end

  assign write_valid = state_q == APPLY_WRITE && !apply_cut && idle[apply_group];
  assign write_group = apply_group;
  assign write_s_point = new_s_point;
  assign write_full = keep_full;
  assign write_eligible = raised_eligible;
  assign write_enable = keep_record.enable;
  assign write_gen = keep_gen + 1'b1;
  assign write_sustain = keep_record.sustain;
  assign write_peak = keep_record.peak;
  assign write_tau = TIME_W'(keep_record.derived.tau);

  assign applied_valid = apply_go;
  assign applied_group = apply_group;
  assign switching = state_q != APPLY_IDLE;
  assign switching_group = apply_group;

endmodule

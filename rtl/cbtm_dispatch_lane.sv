// Exact queue state after the departure of a run queue's packet.
module cbtm_dispatch_lane
  import cbtm_pkg::*;
(
    input time_t                     departure,
    input spoint_t                   s_point,    // S before the departure
    input logic                      full,
    input time_t                     eligible,   // E of the departing packet
    input tau_t                      tau,
    input product_t                  sustain,    // w I_s
    input product_t                  peak,       // w I_p
    input logic     [OVERHEAD_W-1:0] overhead,

    output queue_times_t times,
    output time_t        eligible_next,
    output logic         late
);

  localparam int WIDE_W = 56;
  localparam int SLACK_BASE = TICKS_PER_BYTE * LATE_WIRE_BYTES;
  localparam time_t WINDOW_BIAS = AHEAD_WINDOW;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [19:0] late_slack_t;

  localparam wide_t BIASED_ZERO = (wide_t'(1) << TIME_W) - wide_t'(AHEAD_WINDOW);

  // The same rules and window compares as the calculator's feedback op, so
  // the values equal those of the normal path.
  time_t       point_int;
  logic        point_frac_nz;
  time_t       kept_bias;
  wide_t       kept_sum;
  logic        kept;
  spoint_t     kept_point;
  spoint_t     moved_point;
  spoint_t     point_next;
  time_t       point_ceil;
  time_t       peak_ceil;
  time_t       peak_floor;
  time_t       ceil_bias;
  logic        pick_ceil;
  time_t       slack_gap;
  late_slack_t late_slack;
  logic        late_eligible;
  logic        late_point;
  logic        late_point_edge;
  time_t       late_eligible_bias;
  time_t       late_point_bias;

  assign point_int = s_point[SPOINT_W-1:FRAC_W];
  assign point_frac_nz = |s_point[FRAC_W-1:0];
  assign kept_bias = point_int - departure - WINDOW_BIAS;
  assign kept_sum = wide_t'(kept_bias) + wide_t'(tau) - BIASED_ZERO;
  assign kept = !full && !kept_sum[WIDE_W-1];

  assign kept_point = s_point + SPOINT_W'(sustain);
  assign moved_point = {departure - tau[TIME_W-1:0], FRAC_W'(0)} + SPOINT_W'(sustain);
  assign point_next = kept ? kept_point : moved_point;
  assign point_ceil = point_next[SPOINT_W-1:FRAC_W] + TIME_W'(|point_next[FRAC_W-1:0]);

  assign peak_ceil = TIME_W'(peak[PROD_W-1:FRAC_W]) + TIME_W'(|peak[FRAC_W-1:0]);
  assign peak_floor = departure + peak_ceil;
  assign ceil_bias = point_ceil - departure - WINDOW_BIAS;
  assign pick_ceil = ceil_bias[TIME_W-1:AHEAD_WINDOW_W] == '1
      && ceil_bias[AHEAD_WINDOW_W-1:0] > AHEAD_WINDOW_W'(peak_ceil);
  assign eligible_next = pick_ceil ? point_ceil : peak_floor;

  // Minimal due slack min(ceil(P_s - P_p), tau)
  assign slack_gap = TIME_W'(({1'b0, sustain - peak} + (PROD_W + 1)'(16'hFFFF)) >> FRAC_W);

  always_comb begin
    times.s_point  = point_next;
    times.e_stored = eligible_next;
    times.d_slack  = (TAU_W'(slack_gap) <= tau) ? slack_gap : tau[TIME_W-1:0];
    times.full     = 1'b0;
  end

  // LATE RULE
  assign late_slack = late_slack_t'(SLACK_BASE) + (late_slack_t'(overhead) << 6);
  assign late_point_edge = kept_bias == '1 && s_point[FRAC_W-1:0] != '0;
  assign late_eligible_bias = eligible - departure - WINDOW_BIAS;
  assign late_point_bias = point_int + TIME_W'(point_frac_nz) - departure - WINDOW_BIAS;
  assign late_eligible = wide_t'(late_eligible_bias) + wide_t'(late_slack) < BIASED_ZERO;
  assign late_point = full || (!late_point_edge
      && wide_t'(late_point_bias) + wide_t'(tau) + wide_t'(late_slack) < BIASED_ZERO);
  assign late = late_eligible && late_point;

endmodule

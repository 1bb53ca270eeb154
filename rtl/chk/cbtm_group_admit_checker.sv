// Early admission lane of the group limiter: alignment with the calculator and claimed copies.
module cbtm_group_admit_checker
  import cbtm_pkg::*;
#(
    parameter int STAGES = 5
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 early_valid,  // an early op at the decision
    input queue_t               early_queue,
    input logic                 result_valid,  // the held calculator result
    input queue_t               result_queue,
    input logic                 claim_valid,
    input logic                 claim_flag,  // the claim flag of the claimed queue before the claim
    input logic                 direct_valid,
    input queue_t               direct_queue,
    input logic                 direct_claimed,
    input logic [STAGES-1:1]    ahead_valid,  // early ops in the stages before the decision
    input queue_t [STAGES-1:1]  ahead_queue,
    input logic                 inject,
    input logic                 merge_waiting,

    // Reference projection from the limiter's own events
    input time_t                now,
    input logic [LEAD_W-1:0]    release_lead,
    input logic [NUM_CLASSES-1:0] class_paused,
    input logic                 state_write_valid,
    input group_t               state_write_group,
    input time_t                state_write_eligible,
    input logic                 state_write_full,
    input logic                 admit_send_valid,
    input group_t               admit_send_group,
    input class_t               admit_send_class,
    input charge_t              admit_send_charge,
    input logic                 return_send_valid,
    input group_t               return_send_group,
    input class_t               return_send_class,
    input charge_t              return_send_charge,
    input logic                 retire_valid,
    input group_t               retire_group,
    input class_t               retire_class,
    input charge_t              retire_charge,
    input logic                 init_done,
    input logic                 decide_valid,  // a claimed entry of an enabled group is decided
    input group_t               decide_group,
    input class_t               decide_class,
    input logic                 decide_over
);

  // ALIGNMENT
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid |-> result_valid && result_queue == early_queue)
  else $error("early op of queue %0d at its decision without its result", early_queue);

  // CLAIMS
  assert property (@(posedge clk) disable iff (!rst_n) claim_valid |-> !claim_flag)
  else $error("queue %0d claimed while a copy of its last claim is still on its way", result_queue);

  always_comb begin
    for (int s = 1; s < STAGES; s++) begin
      assert (!rst_n || !(direct_valid && ahead_valid[s] && ahead_queue[s] == direct_queue))
      else $error("entry of queue %0d reached the merge before its early op was decided", direct_queue);
    end
  end

  // A copy is only dropped once its claim is made.
  logic [NUM_QUEUES-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      if (claim_valid) begin
        owed[result_queue] <= 1'b1;
      end
      if (direct_valid && direct_claimed) begin
        owed[direct_queue] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid && direct_claimed |-> owed[direct_queue]
      || (claim_valid && result_queue == direct_queue))
  else $error("entry of queue %0d dropped as a copy with no claim", direct_queue);

  // FAIRNESS
  assert property (@(posedge clk) disable iff (!rst_n)
      inject && merge_waiting |=> !(inject && merge_waiting))
  else $error("merge op held back by two early ops in a row");

  // REFERENCE PROJECTION
  // E_g, the full flag and the owed charge of every group and class, kept from
  // the write port, the two send broadcasts and the retires. In the cycle of a
  // decision the sends stand as at the end of the cycle before, and the writes
  // and retires as at the end of the cycle before that, when the entry left
  // the calculator. That is the rule the early lane must follow.
  localparam int OWED_W = 64;

  logic    write_q;
  group_t  write_group_q;
  time_t   write_eligible_q;
  logic    write_full_q;
  logic    retire_q;
  group_t  retire_group_q;
  class_t  retire_class_q;
  charge_t retire_charge_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
      write_q  <= 1'b0;
    end else begin
      retire_q <= retire_valid;
      write_q  <= state_write_valid;
    end
    write_group_q    <= state_write_group;
    write_eligible_q <= state_write_eligible;
    write_full_q     <= state_write_full;
    retire_group_q   <= retire_group;
    retire_class_q   <= retire_class;
    retire_charge_q  <= retire_charge;
  end

  time_t                     ref_eligible[NUM_GROUPS];
  logic                      ref_full    [NUM_GROUPS];
  logic         [OWED_W-1:0] ref_owed    [NUM_GROUPS][NUM_CLASSES];
  logic         [NUM_CLASSES-1:0] paused_last;
  logic         [2:0]        paused_age;
  logic                      paused_steady;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          ref_owed[g][c] <= '0;
        end
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          ref_owed[g][c] <= ref_owed[g][c]
              + ((admit_send_valid && admit_send_group == group_t'(g) && admit_send_class == class_t'(c))
                 ? OWED_W'(admit_send_charge) : '0)
              + ((return_send_valid && return_send_group == group_t'(g) && return_send_class == class_t'(c))
                 ? OWED_W'(return_send_charge) : '0)
              - ((retire_q && retire_group_q == group_t'(g) && retire_class_q == class_t'(c))
                 ? OWED_W'(retire_charge_q) : '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_q) begin
      ref_eligible[write_group_q] <= write_eligible_q;
      ref_full[write_group_q]     <= write_full_q;
    end
  end

  // The projection takes the pause mask stage by stage, so a decision is
  // compared only when the mask has not changed for six cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused_age <= '0;
    end else if (paused_last != class_paused) begin
      paused_age <= '0;
    end else if (paused_age != 3'd6) begin
      paused_age <= paused_age + 1'b1;
    end
    paused_last <= class_paused;
  end

  assign paused_steady = paused_age == 3'd6 && paused_last == class_paused;

  // The decision takes the release lead of stage 3 through the projection's
  // room, so a decision within two cycles of a change is not compared.
  logic [LEAD_W-1:0] lead_1;
  logic [LEAD_W-1:0] lead_2;
  logic              lead_steady;

  always_ff @(posedge clk) begin
    lead_1 <= release_lead;
    lead_2 <= lead_1;
  end

  assign lead_steady = lead_1 == release_lead && lead_2 == release_lead;

  function automatic logic reference_over(group_t g, class_t cls);
    time_t                     offset;
    logic         [OWED_W-1:0] total;
    offset = ref_eligible[g] - now;
    total = (ref_full[g] || offset >= AHEAD_WINDOW) ? '0 : OWED_W'(offset);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_t'(c) <= cls && !class_paused[c]) begin
        total = total + ref_owed[g][c];
      end
    end
    return total > OWED_W'(release_lead);
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && decide_valid && paused_steady && lead_steady
      |-> decide_over == reference_over(decide_group, decide_class))
  else $error("early decision of group %0d class %0d took over = %0d against the state of the cycle before",
              decide_group, decide_class, decide_over);

endmodule

// Output rules of the run slot ranking.
module cbtm_run_rank_checker
  import cbtm_pkg::*;
  import cbtm_run_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic        [RUN_SLOTS-1:0] offer,
    input class_t      [RUN_SLOTS-1:0] cls,
    input run_offset_t [RUN_SLOTS-1:0] due,
    input logic        [RUN_SLOTS-1:0] second_offer,
    input run_offset_t [RUN_SLOTS-1:0] second_due,
    input logic                        pick,
    input logic                        best_valid,
    input run_slot_t                   best_slot,
    input class_t                      best_class,
    input run_offset_t                 best_due
);

  // OFFERS OF THE LAST CYCLE
  // The slot shown as best and picked enters with its next packet.
  logic        [RUN_SLOTS-1:0] offer_in;
  run_offset_t [RUN_SLOTS-1:0] due_in;

  always_comb begin
    offer_in = offer;
    due_in   = due;
    if (pick && best_valid) begin
      offer_in[best_slot] = second_offer[best_slot];
      due_in[best_slot]   = second_due[best_slot];
    end
  end

  logic        [RUN_SLOTS-1:0] offer_q;
  class_t      [RUN_SLOTS-1:0] cls_q;
  run_offset_t [RUN_SLOTS-1:0] due_q;
  logic                        seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else begin
      seen_q <= 1'b1;
    end
    offer_q <= offer_in;
    cls_q   <= cls;
    due_q   <= due_in;
  end

  // No offered slot of the last cycle beats the best one
  logic beaten;

  always_comb begin
    beaten = 1'b0;
    for (int i = 0; i < RUN_SLOTS; i++) begin
      if (offer_q[i] && cls_q[i] < best_class) begin
        beaten = 1'b1;
      end
      if (offer_q[i] && cls_q[i] == best_class && $signed(due_q[i] - best_due) < 0) begin
        beaten = 1'b1;
      end
      if (offer_q[i] && cls_q[i] == best_class && due_q[i] == best_due
          && run_slot_t'(i) < best_slot) begin
        beaten = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({offer, second_offer, pick}))
  else $error("run rank: unknown offer");
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> best_valid)
  else $error("run rank: pick without a best slot");
  assert property (@(posedge clk) disable iff (!rst_n) seen_q |-> best_valid == |offer_q)
  else $error("run rank: best valid does not follow the offers");
  assert property (@(posedge clk) disable iff (!rst_n) best_valid |-> offer_q[best_slot])
  else $error("run rank: best slot was not offered");
  assert property (@(posedge clk) disable iff (!rst_n)
      best_valid |-> best_class == cls_q[best_slot] && best_due == due_q[best_slot])
  else $error("run rank: best key is not the key of the best slot");
  assert property (@(posedge clk) disable iff (!rst_n) best_valid |-> !beaten)
  else $error("run rank: an offered slot beats the best one");

endmodule

// One-entry rule across the whole path, from entry formation to departure feedback.
module cbtm_location_checker
  import cbtm_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   form_wheel_valid,
    input logic   form_wheel_ready,
    input queue_t form_wheel_queue,
    input logic   release_valid,
    input logic   release_ready,
    input queue_t release_queue,
    input logic   form_group_valid,
    input logic   form_group_ready,
    input queue_t form_group_queue,
    input logic   claim_valid,  // an activation entry taken by the early admission lane
    input queue_t claim_queue,
    input logic   park_valid,
    input queue_t park_queue,
    input logic   unpark_valid,
    input queue_t unpark_queue,
    input logic   insert_valid,
    input logic   insert_ready,
    input queue_t insert_queue,
    input logic   pick_valid,
    input logic   pick_ready,
    input queue_t pick_queue,
    input logic   return_valid,
    input logic   return_ready,
    input queue_t return_queue,
    input logic   feedback_valid,
    input queue_t feedback_queue,
    input logic   feedback_run,  // the queue's run slot holds its next packet
    input logic   [RUN_SLOTS-1:0] run_active,
    input queue_t [RUN_SLOTS-1:0] run_queue
);

  // A queue with a run slot has its one entry there
  function automatic logic in_run(queue_t queue);
    for (int s = 0; s < RUN_SLOTS; s++) begin
      if (run_active[s] && run_queue[s] == queue) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  typedef enum logic [2:0] {
    AT_NONE,
    AT_WHEEL,
    AT_GROUP,  // in the group limiter, outside the parked lists
    AT_PARKED,
    AT_HEAP,
    AT_DISPATCH  // picked, feedback not yet sent
  } location_e;

  location_e location[NUM_QUEUES];
  logic form_wheel;
  logic release_fire;
  logic form_group;
  logic insert;
  logic pick;
  logic give_back;

  assign form_wheel = form_wheel_valid && form_wheel_ready;
  assign release_fire = release_valid && release_ready;
  assign form_group = form_group_valid && form_group_ready;
  assign insert = insert_valid && insert_ready;
  assign pick = pick_valid && pick_ready;
  assign give_back = return_valid && return_ready;

  // SHADOW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        location[q] <= AT_NONE;
      end
    end else begin
      if (feedback_valid && !feedback_run) begin
        location[feedback_queue] <= AT_NONE;
      end
      if (claim_valid) begin
        location[claim_queue] <= AT_GROUP;
      end
      if (pick) begin
        location[pick_queue] <= AT_DISPATCH;
      end
      if (insert) begin
        location[insert_queue] <= AT_HEAP;
      end
      if (unpark_valid) begin
        location[unpark_queue] <= AT_GROUP;
      end
      if (park_valid) begin
        location[park_queue] <= AT_PARKED;
      end
      if (give_back) begin
        location[return_queue] <= AT_GROUP;
      end
      if (release_fire) begin
        location[release_queue] <= AT_GROUP;
      end
      if (form_wheel) begin
        location[form_wheel_queue] <= AT_WHEEL;
      end
      if (form_group) begin
        location[form_group_queue] <= AT_GROUP;
      end
    end
  end

  // RULES
  assert property (@(posedge clk) disable iff (!rst_n)
      !(form_wheel && in_run(form_wheel_queue)) && !(form_group && in_run(form_group_queue)))
  else $error("entry formed for a queue in a run");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(insert && in_run(insert_queue)) && !(pick && in_run(pick_queue)))
  else $error("heap entry of a queue in a run");

  assert property (@(posedge clk) disable iff (!rst_n)
      form_wheel |-> location[form_wheel_queue] == AT_NONE
      || (feedback_valid && feedback_queue == form_wheel_queue))
  else $error("queue %0d formed a second entry", form_wheel_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      form_group |-> location[form_group_queue] == AT_NONE
      || (feedback_valid && feedback_queue == form_group_queue))
  else $error("queue %0d formed a second entry", form_group_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      !(form_wheel && form_group && form_wheel_queue == form_group_queue))
  else $error("queue %0d formed two entries in one cycle", form_wheel_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      release_fire |-> location[release_queue] == AT_WHEEL)
  else $error("queue %0d released from the wheel without an entry there", release_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      claim_valid |-> location[claim_queue] == AT_NONE)
  else $error("queue %0d claimed by the early lane with an entry elsewhere", claim_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      !(claim_valid && form_group && claim_queue == form_group_queue))
  else $error("queue %0d claimed and formed in one cycle", claim_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid |-> location[park_queue] == AT_GROUP
      || (claim_valid && claim_queue == park_queue))
  else $error("queue %0d parked without an entry in the group limiter", park_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      unpark_valid |-> location[unpark_queue] == AT_PARKED)
  else $error("queue %0d returned from a parked list it is not in", unpark_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      insert |-> location[insert_queue] == AT_GROUP)
  else $error("queue %0d inserted into a heap without an entry in the group limiter", insert_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      pick |-> location[pick_queue] == AT_HEAP)
  else $error("queue %0d picked without an entry in a heap", pick_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      give_back |-> location[return_queue] == AT_DISPATCH)
  else $error("queue %0d returned without a packet at dispatch", return_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      feedback_valid |-> location[feedback_queue] == AT_DISPATCH)
  else $error("feedback of queue %0d that has no packet at dispatch", feedback_queue);

endmodule

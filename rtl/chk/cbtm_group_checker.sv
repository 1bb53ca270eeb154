// Lookup timing, commit switch, parked lists, charges and timers of the group limiter.
module cbtm_group_checker
  import cbtm_pkg::*;
#(
    parameter int SUM_W = CHARGE_W + QUEUE_W,
    localparam int LIST_W = GROUP_W + CLASS_W
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      check_valid,
    input group_t                                    check_group,
    input logic                                      rsp_valid,
    input logic                                      commit_write,
    input logic                                      depart_write,
    input logic                                      applied_valid,
    input group_t                                    applied_group,
    input logic                                      applied_idle,
    input logic                                      init_done,
    input logic                                      direct_fire,
    input logic                                      released_fire,
    input logic                                      park_valid,
    input queue_t                                    park_queue,
    input logic         [LIST_W-1:0]                 park_list,
    input logic                                      unpark_valid,
    input queue_t                                    unpark_queue,
    input logic         [LIST_W-1:0]                 unpark_list,
    input logic         [NUM_GROUPS-1:0][NUM_CLASSES-1:0] nonempty,
    input logic         [NUM_CLASSES-1:0][SUM_W-1:0] added_admit,
    input logic         [NUM_CLASSES-1:0][SUM_W-1:0] added_return,
    input logic         [NUM_CLASSES-1:0][SUM_W-1:0] retired,
    input logic                                      arm_valid,
    input group_t                                    arm_group,
    input logic                                      fire_valid,
    input group_t                                    fire_group
);

  localparam int NUM_LISTS = NUM_GROUPS * NUM_CLASSES;

  typedef logic [LIST_W-1:0] list_t;

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 3
  ) |-> rsp_valid == $past(
      check_valid, 3
  ))
  else $error("group lookup does not answer three cycles after the pick");


  assert property (@(posedge clk) disable iff (!rst_n) commit_write |-> !depart_write)
  else $error("group commit written over a departure write");

  assert property (@(posedge clk) disable iff (!rst_n) applied_valid |-> applied_idle)
  else $error("group commit applied with a pick of the group in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      applied_valid && check_valid |-> check_group != applied_group)
  else $error("group commit applied in the cycle of a pick of the group");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      init_done
  ) |-> init_done)
  else $error("init done fell");

  assert property (@(posedge clk) disable iff (!rst_n) !(direct_fire && released_fire))
  else $error("both entry inputs taken in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !direct_fire && !released_fire)
  else $error("entry accepted during the init sweep");

  // PARKED LISTS
  logic [NUM_QUEUES-1:0] parked;
  logic [QUEUE_W:0]      list_count[NUM_LISTS];
  logic                  touched_valid[2];
  list_t                 touched_list[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked <= '0;
      for (int l = 0; l < NUM_LISTS; l++) begin
        list_count[l] <= '0;
      end
      touched_valid[0] <= 1'b0;
      touched_valid[1] <= 1'b0;
    end else begin
      if (unpark_valid) begin
        parked[unpark_queue] <= 1'b0;
      end
      if (park_valid) begin
        parked[park_queue] <= 1'b1;
      end
      if (park_valid && unpark_valid && park_list == unpark_list) begin
        list_count[park_list] <= list_count[park_list];
      end else begin
        if (park_valid) begin
          list_count[park_list] <= list_count[park_list] + 1'b1;
        end
        if (unpark_valid) begin
          list_count[unpark_list] <= list_count[unpark_list] - 1'b1;
        end
      end
      touched_valid[0] <= park_valid;
      touched_valid[1] <= unpark_valid;
    end
  end

  always_ff @(posedge clk) begin
    touched_list[0] <= park_list;
    touched_list[1] <= unpark_list;
  end

  assert property (@(posedge clk) disable iff (!rst_n) park_valid |-> !parked[park_queue])
  else $error("queue %0d parked twice", park_queue);

  assert property (@(posedge clk) disable iff (!rst_n) unpark_valid |-> parked[unpark_queue])
  else $error("queue %0d returned from a parked list without being parked", unpark_queue);

  assert property (@(posedge clk) disable iff (!rst_n) unpark_valid |-> list_count[unpark_list] != '0)
  else $error("head removed from the empty list %0d", unpark_list);

  for (genvar t = 0; t < 2; t++) begin : g_touched
    assert property (@(posedge clk) disable iff (!rst_n) touched_valid[t]
        |-> nonempty[touched_list[t][LIST_W-1:CLASS_W]][touched_list[t][CLASS_W-1:0]]
        == (list_count[touched_list[t]] != '0))
    else $error("non-empty bit of list %0d does not match its %0d entries", touched_list[t],
                list_count[touched_list[t]]);
  end

  // CHARGES
  logic [NUM_CLASSES-1:0][SUM_W-1:0] owed;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owed[c] = added_admit[c] + added_return[c] - retired[c];
    end
  end

  // The sums shown in the first cycle after the sweep were read in its last
  // cycle, when the group read may be the one being cleared, whose RAM word
  // is still the one from before the sweep. Nothing takes that read, so only
  // the reads made after the sweep are checked.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_charge
    assert property (@(posedge clk) disable iff (!rst_n) init_done && $past(
        init_done
    ) |-> !owed[c][SUM_W-1])
    else $error("class %0d charge below zero", c);
  end

  // TIMERS
  logic [NUM_GROUPS-1:0] timer_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_out <= '0;
    end else begin
      if (fire_valid) begin
        timer_out[fire_group] <= 1'b0;
      end
      if (arm_valid) begin
        timer_out[arm_group] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      arm_valid |-> !timer_out[arm_group] || (fire_valid && fire_group == arm_group))
  else $error("second timer armed for group %0d", arm_group);

  assert property (@(posedge clk) disable iff (!rst_n) fire_valid |-> timer_out[fire_group])
  else $error("timer of group %0d fired without being armed", fire_group);

endmodule

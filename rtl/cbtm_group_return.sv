// Return requests and the return pipeline that sends parked heads to the scheduler.
module cbtm_group_return
  import cbtm_pkg::*;
#(
    parameter int SUM_W = CHARGE_W + QUEUE_W,
    localparam int LIST_W = GROUP_W + CLASS_W,
    localparam int TOTAL_W = SUM_W + 4
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      init_done,
    input  time_t                                     now,
    input  logic         [NUM_CLASSES-1:0]            class_paused,
    input  logic         [LEAD_W-1:0]                 release_lead,

    // Request sources
    input  logic                                      timer_valid,
    input  group_t                                    timer_group,
    input  logic                                      depart_valid,
    input  group_t                                    depart_group,
    input  time_t                                     depart_eligible,
    input  logic                                      applied_valid,
    input  group_t                                    applied_group,
    input  logic                                      admit_request_valid,
    input  group_t                                    admit_request_group,

    // Group flags
    input  logic         [NUM_GROUPS-1:0]             enabled,
    input  logic         [NUM_GROUPS-1:0]             pending,
    input  logic         [NUM_GROUPS-1:0]             locked,
    input  logic         [NUM_GROUPS-1:0]             armed,
    input  logic         [NUM_GROUPS-1:0][NUM_CLASSES-1:0] nonempty,
    output logic         [NUM_GROUPS-1:0]             in_return,

    // Reads of group state and charges, answered one cycle later
    output logic                                      read_valid,
    output group_t                                    read_group,
    input  time_t                                     read_eligible,
    input  logic                                      read_full,
    input  logic         [NUM_CLASSES-1:0][SUM_W-1:0] read_added_admit,
    input  logic         [NUM_CLASSES-1:0][SUM_W-1:0] read_added_return,
    input  logic         [NUM_CLASSES-1:0][SUM_W-1:0] read_retired,

    // Charged sends decided in this cycle, for the projection
    input  logic                                      admit_send_valid,
    input  group_t                                    admit_send_group,
    input  class_t                                    admit_send_class,
    input  charge_t                                   admit_send_charge,
    input  logic                                      return_send_valid,
    input  group_t                                    return_send_group,
    input  class_t                                    return_send_class,
    input  charge_t                                   return_send_charge,

    // Parked lists
    output logic                                      list_read_valid,
    output logic         [LIST_W-1:0]                 list_read_list,
    output logic                                      list_remove,
    input  sched_entry_t                              list_item,

    // Timers
    output logic                                      arm_valid,
    output group_t                                    arm_group,
    output time_t                                     arm_offset,
    input  logic                                      arm_space,

    // Heads for the scheduler
    output logic                                      out_valid,
    output sched_entry_t                              out_data,
    input  logic                                      out_ready,
    output logic                                      out_full
);

  localparam int OUT_DEPTH = 8;
  localparam int STAGES = 5;
  localparam logic [TOTAL_W-1:0] ARM_CAP = TOTAL_W'(AHEAD_WINDOW - 1);

  typedef struct packed {
    group_t group;
    logic   drain;  // the group is disabled, so its lists go out without the test
    logic   found;
  } pass_t;

  // REQUEST SET
  logic [NUM_GROUPS-1:0] request;
  logic [NUM_GROUPS-1:0] in_pass;
  logic [NUM_CLASSES-1:0] paused_before;
  logic [NUM_CLASSES-1:0] resumed;
  logic                  take;
  group_t                take_group;
  logic                  again_valid;
  group_t                again_group;
  logic                  done_valid;
  group_t                done_group;

  // A departure that leaves E_g within the release lead asks even when a
  // timer is armed, because a bucket with burst room can make the timer late.
  logic  depart_near;
  time_t depart_offset;

  assign depart_offset = depart_eligible - now;
  assign depart_near = depart_offset >= AHEAD_WINDOW || depart_offset <= TIME_W'(release_lead);
  assign resumed = paused_before & ~class_paused;
  assign in_return = in_pass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused_before <= '0;
    end else begin
      paused_before <= class_paused;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= '0;
      in_pass <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if ((nonempty[g] & resumed) != '0) begin
          request[g] <= 1'b1;
        end
      end
      if (take) begin
        request[take_group] <= 1'b0;
        in_pass[take_group] <= 1'b1;
      end
      if (done_valid) begin
        in_pass[done_group] <= 1'b0;
      end
      if (timer_valid) begin
        request[timer_group] <= 1'b1;
      end
      if (depart_valid && nonempty[depart_group] != '0 && (!armed[depart_group] || depart_near)) begin
        request[depart_group] <= 1'b1;
      end
      if (applied_valid) begin
        request[applied_group] <= 1'b1;
      end
      if (admit_request_valid) begin
        request[admit_request_group] <= 1'b1;
      end
      if (again_valid) begin
        request[again_group] <= 1'b1;
      end
    end
  end

  // FIND FIRST SET
  // Groups at or above the pointer go first, so every request is served
  // within one round.
  logic [NUM_GROUPS-1:0] ready_set;
  logic [NUM_GROUPS-1:0] upper_set;
  group_t                pointer;
  logic                  upper_found;
  group_t                upper_group;
  logic                  any_found;
  group_t                any_group;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] in_flight;
  logic [STAGES:1] stage_valid;
  pass_t stage_pass[STAGES+1];

  assign ready_set = request & ~in_pass & ~pending & ~locked;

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
  ) u_any_first (
      .bits (ready_set),
      .found(any_found),
      .index(any_group)
  );

  always_comb begin
    in_flight = '0;
    for (int s = 1; s <= STAGES; s++) begin
      in_flight = in_flight + $bits(in_flight)'(stage_valid[s]);
    end
  end

  assign take = init_done && any_found && ((32'(out_count) + 32'(in_flight)) < unsigned'(OUT_DEPTH - 1));
  assign take_group = upper_found ? upper_group : any_group;
  assign read_valid = take;
  assign read_group = take_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (take) begin
      pointer <= take_group + 1'b1;
    end
  end

  // STAGE 1: CLASS CHOICE
  // Class 0 has the highest priority. A paused class is skipped unless the
  // group drains.
  logic [NUM_CLASSES-1:0] row_1;
  logic [NUM_CLASSES-1:0] candidates;
  logic                   drain_1;
  logic                   found_1;
  class_t                 class_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid[1] <= take;
      for (int s = 2; s <= STAGES; s++) begin
        stage_valid[s] <= stage_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    row_1   <= nonempty[take_group];
    drain_1 <= !enabled[take_group];
  end

  assign candidates = row_1 & (drain_1 ? '1 : ~class_paused);

  always_comb begin
    found_1 = 1'b0;
    class_1 = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (candidates[c]) begin
        found_1 = 1'b1;
        class_1 = class_t'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_pass[1].group <= take_group;
    stage_pass[2] <= '{group: stage_pass[1].group, drain: drain_1, found: found_1};
    for (int s = 3; s <= STAGES; s++) begin
      stage_pass[s] <= stage_pass[s-1];
    end
  end

  assign list_read_valid = stage_valid[1] && found_1;
  assign list_read_list  = {stage_pass[1].group, class_1};

  // PROJECTION
  // The chosen class and the classes above it count, as at admission.
  logic [TOTAL_W-1:0] total_5;
  logic               over_5;

  cbtm_group_project #(
      .SUM_W(SUM_W)
  ) u_project (
      .clk               (clk),
      .rst_n             (rst_n),
      .added_admit       (read_added_admit),
      .added_return      (read_added_return),
      .retired           (read_retired),
      .group             (stage_pass[1].group),
      .cls               (class_1),
      .paused            (class_paused),
      .eligible          (read_eligible),
      .full              (read_full),
      .now               (now),
      .release_lead      (release_lead),
      .admit_send_valid  (admit_send_valid),
      .admit_send_group  (admit_send_group),
      .admit_send_class  (admit_send_class),
      .admit_send_charge (admit_send_charge),
      .return_send_valid (return_send_valid),
      .return_send_group (return_send_group),
      .return_send_class (return_send_class),
      .return_send_charge(return_send_charge),
      .total             (total_5),
      .over              (over_5)
  );

  // STAGE 5: DECISION
  // A head that passes goes out with its charge. When the projection after
  // it is still within the release lead, the group asks again at once,
  // otherwise its timer is armed. A pending commit stops the pass.
  pass_t              pass_5;
  logic               valid_5;
  logic               send_5;
  logic               stop_5;
  logic [TOTAL_W-1:0] after_5;
  logic [TOTAL_W-1:0] wait_5;
  sched_entry_t       item_5;

  assign pass_5 = stage_pass[STAGES];
  assign valid_5 = stage_valid[STAGES];
  assign stop_5 = valid_5 && pass_5.found && pending[pass_5.group];
  assign send_5 = valid_5 && pass_5.found && !stop_5 && (pass_5.drain || !over_5);
  assign after_5 = total_5 + TOTAL_W'(list_item.charge);
  assign wait_5 = send_5 ? after_5 : total_5;
  assign list_remove = send_5;

  assign done_valid = valid_5;
  assign done_group = pass_5.group;

  always_comb begin
    item_5 = list_item;
    if (pass_5.drain) begin
      item_5.charge = '0;
    end
  end

  always_comb begin
    again_valid = 1'b0;
    again_group = pass_5.group;
    arm_valid   = 1'b0;
    arm_group   = pass_5.group;
    arm_offset  = (wait_5 > ARM_CAP) ? TIME_W'(ARM_CAP) : TIME_W'(wait_5);
    if (stop_5 || (send_5 && (pass_5.drain || after_5 <= TOTAL_W'(release_lead)))) begin
      again_valid = 1'b1;
    end else if (valid_5 && pass_5.found && !armed[pass_5.group]) begin
      arm_valid   = arm_space;
      again_valid = !arm_space;
    end
  end

  // OUTPUT FIFO
  // Room for every pass in the pipeline is reserved at the take.
  logic fifo_in_ready;

  cbtm_fifo #(
      .WIDTH($bits(sched_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_5),
      .in_ready (fifo_in_ready),
      .in_data  (item_5),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign out_full = !fifo_in_ready;

endmodule

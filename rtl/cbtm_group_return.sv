// Return requests and the return pipeline that walks parked lists and sends their heads to the scheduler.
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
    input  logic                                      retire_valid,  // a bounce gives up its charge
    input  group_t                                    retire_group,
    input  logic                                      park_valid,  // admission parks a new entry
    input  group_t                                    park_group,
    input  class_t                                    park_class,

    // Group flags
    input  logic         [NUM_GROUPS-1:0]             enabled,
    input  logic         [NUM_GROUPS-1:0]             pending,
    input  logic         [NUM_GROUPS-1:0]             locked,
    input  logic                                      waiting_valid,  // the merge waited for this group's drain
    input  group_t                                    waiting_group,
    input  class_t                                    waiting_class,
    output logic                                      waiting_behind,  // heads of that list are on their way out
    input  logic         [NUM_GROUPS-1:0]             armed,
    output logic         [NUM_GROUPS-1:0]             live,  // armed and not stale
    input  logic         [NUM_GROUPS-1:0][NUM_CLASSES-1:0] nonempty,
    output logic         [NUM_GROUPS-1:0]             in_return,
    output logic         [NUM_GROUPS-1:0]             busy,  // admission parks the group's entries

    // Admission's entry in its decision stage
    input  group_t                                    decide_group,
    input  class_t                                    decide_class,
    output logic                                      admit_behind,  // heads of its list are on their way out
    output logic                                      admit_counted,  // a stage 5 element counts its class

    // Reads of group state and charges, answered one cycle later
    output logic                                      read_valid,
    output group_t                                    read_group,
    input  time_t                                     read_eligible,
    input  logic                                      read_full,
    input  logic         [NUM_CLASSES-1:0][SUM_W-1:0] read_added_admit,
    input  logic         [NUM_CLASSES-1:0][SUM_W-1:0] read_added_return,
    input  logic         [NUM_CLASSES-1:0][SUM_W-1:0] read_retired,

    // Sustained interval of the group of the element entering stage 4,
    // answered in stage 4
    output group_t                                    sustain_group,
    input  interval_t                                 sustain,

    // Charged sends decided in this cycle, for the projection
    input  logic                                      admit_send_valid,
    input  group_t                                    admit_send_group,
    input  class_t                                    admit_send_class,
    input  charge_t                                   admit_send_charge,
    input  logic                                      return_send_valid,
    input  group_t                                    return_send_group,
    input  class_t                                    return_send_class,
    input  charge_t                                   return_send_charge,

    // Charged sends of admission leaving its output FIFO, in send order
    input  logic                                      admit_out_pop,

    // Parked lists
    output logic                                      list_read_valid,
    output logic         [LIST_W-1:0]                 list_read_list,
    output logic                                      list_step,
    output logic                                      list_adopt,  // the step takes the tail of a refresh
    input  logic                                      list_more,
    input  logic                                      list_next,  // the stage 4 head has a successor now
    input  charge_t                                   list_charge,
    input  len_t                                      list_wire_len,
    output logic                                      list_remove,
    input  sched_entry_t                              list_item,

    // Timers
    output logic                                      arm_valid,
    output group_t                                    arm_group,
    output time_t                                     arm_base,
    output time_t                                     arm_offset,
    input  logic                                      arm_space,

    // Charged sends of this side, one cycle after their decision
    output logic                                      sent_valid,
    output group_t                                    sent_group,
    output class_t                                    sent_class,
    output charge_t                                   sent_charge,

    // Heads for the scheduler
    output logic                                      out_valid,
    output sched_entry_t                              out_data,
    input  logic                                      out_ready,
    output logic                                      out_full
);

  localparam int OUT_DEPTH = 8;
  localparam int STAGES = 5;
  localparam int RECENT = 8;  // cycles from a departure until every admission decision has read it
  localparam logic [TOTAL_W-1:0] ARM_CAP = TOTAL_W'(AHEAD_WINDOW - 1);

  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic signed [TOTAL_W:0] room_t;

  typedef struct packed {
    group_t group;
    class_t cls;
    logic   drain;   // the group is disabled, so its lists go out without the test
    logic   found;
    logic   step;    // follows the element one stage ahead in the same list
    logic   higher;  // a class above cls was a candidate at stage 1
  } pass_t;

  // REQUEST SET
  logic [NUM_GROUPS-1:0] request;
  logic [NUM_GROUPS-1:0] in_pass;
  logic [NUM_CLASSES-1:0] paused_before;
  logic [NUM_CLASSES-1:0] resumed;
  logic [NUM_CLASSES-1:0] newly_paused;
  logic                  take;
  logic                  pass_take;
  logic                  refresh_take;
  group_t                take_group;
  group_t                pass_group;
  logic [NUM_GROUPS-1:0] take_hit;  // take_group one-hot
  logic                  again_valid;
  group_t                again_group;
  logic                  done_valid;
  group_t                done_group;
  logic                  kill_valid;
  logic                  kill_found;
  group_t                kill_group;
  logic                  recharged_valid;
  group_t                recharged_group;

  // A timer armed while E_g is beyond the lead fires at E_g - R, which no
  // later departure can bring forward, because E_g only grows. A timer armed
  // from the charges can be overtaken, so a departure of a group with such a
  // timer asks for a pass, as does one that leaves E_g within the lead.
  // A departure that leaves E_g beyond the lead, for a group with parked
  // entries and no timer, arms the timer at the new E_g itself and saves
  // the pass.
  logic  [NUM_GROUPS-1:0] tight;  // the armed timer was set from the charges
  logic                   depart_asks;
  logic                   depart_near;
  logic                   depart_arm;
  logic                   pass_arm;
  time_t                  depart_offset;

  assign depart_offset = depart_eligible - now;
  assign depart_asks = depart_valid
      && (!armed[depart_group] || tight[depart_group] || depart_near);
  assign depart_arm = depart_valid && enabled[depart_group] && !depart_near
      && !armed[depart_group] && nonempty[depart_group] != '0 && !pass_arm && arm_space;

  // An entry that read the group state before a departure can park after it
  // with a stale projection and leave no request behind when a timer is
  // armed. A departure that would have asked is therefore kept for RECENT
  // cycles and asks as soon as the group has a parked entry.
  logic   [RECENT-1:0] depart_recent_valid;
  group_t              depart_recent_group[RECENT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depart_recent_valid <= '0;
    end else begin
      depart_recent_valid <= {depart_recent_valid[RECENT-2:0], depart_asks && !depart_arm};
    end
  end

  always_ff @(posedge clk) begin
    depart_recent_group[0] <= depart_group;
    for (int r = 1; r < RECENT; r++) begin
      depart_recent_group[r] <= depart_recent_group[r-1];
    end
  end
  assign depart_near = depart_offset >= AHEAD_WINDOW || depart_offset <= TIME_W'(release_lead);
  assign resumed = paused_before & ~class_paused;
  assign newly_paused = class_paused & ~paused_before;
  assign in_return = in_pass;

  // A raise of R can bring a group within the lead with no timer and no
  // event, because a group whose charges exceed the old R arms none.
  logic [LEAD_W-1:0] lead_before;
  logic              lead_raised;

  assign lead_raised = release_lead > lead_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused_before <= '0;
      lead_before   <= '0;
    end else begin
      paused_before <= class_paused;
      lead_before   <= release_lead;
    end
  end

  // LATE TIMERS
  // A timer set from the charges is late once a charge it counted is
  // retired (a departure, a bounce, or a head recharged at its send), the
  // pause mask changes the classes it counted, or an entry parks in a class
  // above the one it was set for. The wheel cannot move a timer, so such a
  // group is marked stale until its timer fires. Admission then sees it
  // without a timer and asks for a pass, and a pass that wants a timer asks
  // again instead of arming. A park is taken a cycle late, off admission's
  // decision path, and asks for the pass itself, because admission leaves
  // none behind an armed timer.
  //
  // A retire or pause change from the take of a pass to its arm reaches
  // the timer that the pass sets from its earlier read. It is kept in
  // touched and marks that timer stale in the cycle after the arm, when the
  // timer shows as armed. A park in that time asks for a pass, which finds
  // the timer set for a lower class.
  logic [NUM_GROUPS-1:0] stale;
  logic [NUM_GROUPS-1:0] stale_next;
  logic [NUM_GROUPS-1:0] armed_tight;
  logic [NUM_GROUPS-1:0] touched;  // a retire or pause change since the take of the group's pass
  logic [NUM_GROUPS-1:0] touched_next;
  logic [NUM_GROUPS-1:0] retired_set;  // groups with a retire in this cycle
  logic [NUM_GROUPS-1:0] taken_set;
  logic                  pass_timer_above;  // the pass wants a timer for a class above the armed one
  class_t                timer_class[NUM_GROUPS];  // class that a timer from the charges was set for
  logic                  arm_seen;
  group_t                arm_seen_group;
  class_t                arm_seen_class;
  class_t                park_timer_class;
  logic                  park_seen;
  group_t                park_seen_group;
  class_t                park_seen_class;
  logic                  park_above;

  assign armed_tight = armed & tight;
  assign live = armed & ~stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_seen <= 1'b0;
    end else begin
      park_seen <= park_valid;
    end
  end

  always_ff @(posedge clk) begin
    park_seen_group <= park_group;
    park_seen_class <= park_class;
  end

  assign park_timer_class = (arm_seen && arm_seen_group == park_seen_group) ? arm_seen_class
      : timer_class[park_seen_group];
  assign park_above = park_seen && armed_tight[park_seen_group] && !stale[park_seen_group]
      && park_seen_class < park_timer_class;

  always_comb begin
    retired_set = '0;
    if (class_paused != paused_before) begin
      retired_set = '1;
    end
    if (depart_valid) begin
      retired_set[depart_group] = 1'b1;
    end
    if (retire_valid) begin
      retired_set[retire_group] = 1'b1;
    end
    if (recharged_valid) begin
      retired_set[recharged_group] = 1'b1;
    end
  end

  assign taken_set = take ? take_hit : '0;
  assign touched_next = (touched & ~taken_set) | (retired_set & (in_pass | taken_set));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= '0;
      in_pass <= '0;
    end else begin
      // A pause leaves the charges of its class out of the lower classes, so
      // their parked heads may pass without any departure.
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if ((nonempty[g] & resumed) != '0) begin
          request[g] <= 1'b1;
        end
        if ((newly_paused != '0 || lead_raised) && (nonempty[g] & ~class_paused) != '0) begin
          request[g] <= 1'b1;
        end
      end
      if (pass_take) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (take_hit[g]) begin
            request[g] <= 1'b0;
            in_pass[g] <= 1'b1;
          end
        end
      end
      if (done_valid) begin
        in_pass[done_group] <= 1'b0;
      end
      if (kill_valid) begin
        in_pass[kill_group] <= 1'b0;
        if (kill_found) begin
          request[kill_group] <= 1'b1;
        end
      end
      if (timer_valid) begin
        request[timer_group] <= 1'b1;
      end
      if (depart_asks && nonempty[depart_group] != '0 && !depart_arm) begin
        request[depart_group] <= 1'b1;
      end
      for (int r = 0; r < RECENT; r++) begin
        if (depart_recent_valid[r] && nonempty[depart_recent_group[r]] != '0) begin
          request[depart_recent_group[r]] <= 1'b1;
        end
      end
      if (applied_valid) begin
        request[applied_group] <= 1'b1;
      end
      if (admit_request_valid) begin
        request[admit_request_group] <= 1'b1;
      end
      // A bounce asks even when its group has no parked entry, because the
      // bounced entry is pushed back after its retire. The group stays
      // locked until the push, so the pass sees it.
      if (retire_valid) begin
        request[retire_group] <= 1'b1;
      end
      if (again_valid) begin
        request[again_group] <= 1'b1;
      end
      if (recharged_valid) begin
        request[recharged_group] <= 1'b1;
      end
      if (park_above) begin
        request[park_seen_group] <= 1'b1;
      end
    end
  end

  // HEADS IN FLIGHT
  // A head enters the charge sums in stage 6, and a read made in the next
  // cycle sees it, so a group is not taken again while one of its heads is
  // in stage 6. Heads in the output FIFO keep their order ahead of the next
  // pass's heads and need no wait. Admission parks a new entry while heads
  // of its own list are in stage 6 or the output FIFO, so it never overtakes
  // them. Their charges reach its decision through the sums and the
  // projection's forwarding.
  logic                        send_5;
  logic                        send_6;
  group_t                      group_6;
  logic   [NUM_GROUPS-1:0]     charging_set;
  pass_t                       pass_5;
  logic                        pop;
  group_t                      flight_group[OUT_DEPTH];
  class_t                      flight_class[OUT_DEPTH];
  logic   [OUT_DEPTH-1:0]      flight_valid;
  logic   [$clog2(OUT_DEPTH)-1:0] flight_write;
  logic   [$clog2(OUT_DEPTH)-1:0] flight_read;
  logic   [OUT_DEPTH-1:0]      flight_hit;

  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
      flight_write <= '0;
      flight_read  <= '0;
    end else begin
      if (send_5) begin
        flight_valid[flight_write] <= 1'b1;
        flight_write <= flight_write + 1'b1;
      end
      if (pop) begin
        flight_valid[flight_read] <= 1'b0;
        flight_read <= flight_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_5) begin
      flight_group[flight_write] <= pass_5.group;
      flight_class[flight_write] <= pass_5.cls;
    end
  end

  always_ff @(posedge clk) begin
    group_6 <= pass_5.group;
  end

  always_comb begin
    charging_set = '0;
    charging_set[group_6] = send_6;
  end

  // Admission's entry against the heads in flight
  always_comb begin
    for (int f = 0; f < OUT_DEPTH; f++) begin
      flight_hit[f] = flight_valid[f] && flight_group[f] == decide_group
          && flight_class[f] == decide_class;
    end
  end

  assign admit_behind = flight_hit != '0;

  always_comb begin
    waiting_behind = 1'b0;
    for (int f = 0; f < OUT_DEPTH; f++) begin
      if (flight_valid[f] && flight_group[f] == waiting_group
          && flight_class[f] == waiting_class) begin
        waiting_behind = 1'b1;
      end
    end
  end

  // ADMISSION SENDS IN FLIGHT
  // A group is not taken while admission holds a charged send of it in its
  // output FIFO, so that no later entry of the same list, parked and
  // returned, reaches the scheduler first. The ring follows that FIFO, whose
  // charged entries leave in the order of their sends.
  localparam int ADMIT_DEPTH = 8;  // the admission output FIFO

  group_t                           admit_group[ADMIT_DEPTH];
  logic   [ADMIT_DEPTH-1:0]         admit_valid;
  logic   [$clog2(ADMIT_DEPTH)-1:0] admit_write;
  logic   [$clog2(ADMIT_DEPTH)-1:0] admit_read;
  logic   [NUM_GROUPS-1:0]        ring_set;  // sends held in the ring
  logic   [NUM_GROUPS-1:0]        send_set;  // group of the send of this cycle, valid or not
  logic   [NUM_GROUPS-1:0]        admit_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_valid <= '0;
      admit_write <= '0;
      admit_read  <= '0;
    end else begin
      if (admit_send_valid) begin
        admit_valid[admit_write] <= 1'b1;
        admit_write <= admit_write + 1'b1;
      end
      if (admit_out_pop) begin
        admit_valid[admit_read] <= 1'b0;
        admit_read <= admit_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (admit_send_valid) begin
      admit_group[admit_write] <= admit_send_group;
    end
  end

  always_comb begin
    ring_set = '0;
    for (int f = 0; f < ADMIT_DEPTH; f++) begin
      if (admit_valid[f]) begin
        ring_set[admit_group[f]] = 1'b1;
      end
    end
  end

  always_comb begin
    send_set = '0;
    send_set[admit_send_group] = 1'b1;
  end

  assign admit_set = ring_set | (admit_send_valid ? send_set : '0);

  // ADMISSION HOLD
  // A group is not taken while admission sends of it wait in the admission
  // output FIFO, and a steady stream of sends of one class would keep its
  // other parked classes out forever. A group that asks while it has such a
  // send is therefore held busy for admission from the next cycle until its
  // pass is taken, so the FIFO drains and the take follows.
  logic [NUM_GROUPS-1:0] admit_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_hold <= '0;
    end else begin
      admit_hold <= (admit_hold | (request & admit_set)) & ~(pass_take ? take_hit : '0);
    end
  end

  assign busy = admit_hold;

  // FIND FIRST SET
  // Groups at or above the pointer go first, so every request is served
  // within one round. A held group goes ahead of the round as soon as it is
  // ready when the pointer passed it while its admission sends drained, or
  // when its last admission send was charged at most R. Its take leaves the
  // pointer where it is.
  // The admission send of a cycle is decided late in that cycle, so the
  // choice is made twice, once with the send's group left in the ready set
  // and once with it masked, and the send only selects between the two
  // results and the rows read for them.
  localparam int CHOICES = 2;  // without and with the admission send

  logic   [         NUM_GROUPS-1:0] ready_base;
  group_t                           pointer;
  logic   [         NUM_GROUPS-1:0] above;  // at or above the pointer
  logic   [         NUM_GROUPS-1:0] passed_over;  // held groups the pointer passed
  logic   [         NUM_GROUPS-1:0] light;  // last admission send charged at most R
  logic   [         NUM_GROUPS-1:0] ahead;
  logic                             held_found;
  logic                             any_found;
  logic                             choice_held [   CHOICES];
  logic                             choice_found[   CHOICES];
  group_t                           choice_group[   CHOICES];
  logic   [         NUM_GROUPS-1:0] choice_hit  [   CHOICES];
  logic   [        NUM_CLASSES-1:0] choice_row  [   CHOICES];
  logic                             choice_drain[   CHOICES];
  class_t                           choice_start[   CHOICES];
  logic   [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic   [$clog2(OUT_DEPTH+1)-1:0] in_flight;
  logic   [               STAGES:1] stage_valid;
  pass_t                            stage_pass  [  STAGES+1];
  logic   [                    3:1] stage_refresh;  // reads the group state again for a walk
  class_t                           start_class [NUM_GROUPS];

  assign ready_base = request & ~in_pass & ~charging_set & ~ring_set & ~pending & ~locked;

  for (genvar c = 0; c < CHOICES; c++) begin : g_choice
    logic   [NUM_GROUPS-1:0] ready_set;
    logic   [NUM_GROUPS-1:0] upper_set;
    logic   [NUM_GROUPS-1:0] held_set;
    logic                    held_seen;
    group_t                  held_group;
    logic                    upper_seen;
    group_t                  upper_group;
    logic                    any_seen;
    group_t                  any_group;
    group_t                  chosen;

    assign ready_set = (c == 0) ? ready_base : (ready_base & ~send_set);
    assign held_set  = ready_set & ahead;

    always_comb begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        upper_set[g] = ready_set[g] && above[g];
      end
    end

    cbtm_first_set #(
        .WIDTH(NUM_GROUPS)
    ) u_upper_first (
        .bits (upper_set),
        .found(upper_seen),
        .index(upper_group)
    );

    cbtm_first_set #(
        .WIDTH(NUM_GROUPS)
    ) u_held_first (
        .bits (held_set),
        .found(held_seen),
        .index(held_group)
    );

    cbtm_first_set #(
        .WIDTH(NUM_GROUPS)
    ) u_any_first (
        .bits (ready_set),
        .found(any_seen),
        .index(any_group)
    );

    always_comb begin
      if (held_seen) begin
        chosen = held_group;
      end else if (upper_seen) begin
        chosen = upper_group;
      end else begin
        chosen = any_group;
      end
    end

    // Row lookup of the choice
    always_comb begin
      choice_hit[c] = '0;
      choice_hit[c][chosen] = 1'b1;
    end

    assign choice_held[c]  = held_seen;
    assign choice_found[c] = any_seen;
    assign choice_group[c] = chosen;
    assign choice_row[c]   = nonempty[chosen];
    assign choice_drain[c] = !enabled[chosen];
    assign choice_start[c] = start_class[chosen];
  end

  always_comb begin
    in_flight = $bits(in_flight)'(send_6);
    for (int s = 1; s <= 3; s++) begin
      in_flight = in_flight + $bits(in_flight)'(stage_valid[s] && !stage_refresh[s]);
    end
    for (int s = 4; s <= STAGES; s++) begin
      in_flight = in_flight + $bits(in_flight)'(stage_valid[s]);
    end
  end

  // Late select by the admission send
  assign held_found = admit_send_valid ? choice_held[1] : choice_held[0];
  assign any_found = admit_send_valid ? choice_found[1] : choice_found[0];
  assign pass_group = admit_send_valid ? choice_group[1] : choice_group[0];
  assign take_hit = admit_send_valid ? choice_hit[1] : choice_hit[0];

  assign pass_take = init_done && any_found
      && ((32'(out_count) + 32'(in_flight)) < unsigned'(OUT_DEPTH - 1));

  // WALK REFRESH
  // A cycle that takes no pass while a walk step is in stage 4 reads the
  // walk's group state again. The refresh reaches stage 3 as the walk
  // spawns a later step, which then takes its projection and tail, so
  // departures retired during the walk extend it. A refresh that meets no
  // step of its walk in stage 3 is dropped there.
  //
  // A drain reads the next list of its group instead, from every element in
  // stage 4, and the refresh takes over in the cycle after the last head of
  // the walk's list, so the drain moves from class to class without a pass
  // gap.
  assign refresh_take = init_done && !pass_take && stage_valid[4] && stage_pass[4].found
      && (stage_pass[4].step || stage_pass[4].drain);

  assign take = pass_take || refresh_take;
  assign take_group = refresh_take ? stage_pass[4].group : pass_group;

  assign read_valid = take;
  assign read_group = take_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (pass_take && !held_found) begin
      pointer <= pass_group + 1'b1;
    end
  end

  // HELD GROUPS TAKEN AHEAD
  // A held group that the pointer did not pass and whose last admission
  // send was charged more than R waits for its turn. Taken at once, its
  // pass would come right after that send and mostly find no room, and
  // under load such passes crowd out passes that send. The groups a pointer
  // move passed and the charge of a send are applied one cycle late, from
  // flops, to keep them off the take path. A held group cannot be taken
  // before its send has left the admission FIFO, which is later still.
  group_t                  pointer_before;
  logic                    pointer_moved;
  logic   [NUM_GROUPS-1:0] above_before;
  logic   [NUM_GROUPS-1:0] swept;
  logic   [NUM_GROUPS-1:0] passing;
  logic                    sent_before;
  group_t                  sent_group_before;
  logic                    sent_light;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      above[g] = group_t'(g) >= pointer;
    end
  end

  assign swept   = (pointer > pointer_before) ? (above_before & ~above) : (above_before | ~above);
  assign passing = pointer_moved ? (admit_hold & swept) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_before <= '0;
      pointer_moved  <= 1'b0;
      above_before   <= '1;
      passed_over    <= '0;
    end else begin
      pointer_before <= pointer;
      pointer_moved  <= pass_take && !held_found;
      above_before   <= above;
      passed_over    <= (passed_over | passing) & ~(pass_take ? take_hit : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_before <= 1'b0;
      light       <= '0;
    end else begin
      sent_before <= admit_send_valid;
      if (sent_before) begin
        light[sent_group_before] <= sent_light;
      end
    end
  end

  always_ff @(posedge clk) begin
    sent_group_before <= admit_send_group;
    sent_light        <= admit_send_charge <= CHARGE_W'(release_lead);
  end

  // A disabled group that admission waits for goes ahead as well, because
  // the merge holds every source until the waiting entry's list is empty.
  logic [NUM_GROUPS-1:0] waiting_hit;

  always_comb begin
    waiting_hit = '0;
    waiting_hit[waiting_group] = waiting_valid;
  end

  assign ahead = passed_over | (admit_hold & light) | waiting_hit;

  // STAGE 1: CLASS CHOICE
  // A pass serves the first candidate class at or below its group's start
  // class, or the highest candidate when there is none. A paused class is
  // skipped unless the group drains, and a drain starts from class 0.
  logic [NUM_CLASSES-1:0] row_1;
  logic [NUM_CLASSES-1:0] candidates;
  logic [NUM_CLASSES-1:0] from_start;  // classes at or below the start class
  logic                   drain_1;
  logic                   found_1;
  class_t                 class_1;
  logic                   found_from;
  class_t                 class_from;
  logic                   higher_1;
  class_t                 start_1;
  logic                   found_after;  // a candidate after the class of a drain refresh
  class_t                 class_after;
  logic                   spawn;
  logic                   take_over;  // a drain refresh in stage 3 follows the last head of its walk
  logic                   absorb;  // the step spawned now takes the refresh in stage 3

  // The start class of a group moves to the class after the one served when
  // a walk ends with room left, so a class that keeps parking behind its own
  // older entries cannot keep the classes below it out of the pipeline. It
  // goes back to class 0 when a walk ends without room, because every lower
  // class is then over as well.
  logic   rotate_valid;
  class_t rotate_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        start_class[g] <= '0;
      end
    end else if (rotate_valid) begin
      start_class[pass_5.group] <= rotate_class;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid[1] <= take;
      stage_refresh  <= {stage_refresh[2:1], refresh_take};
      stage_valid[2] <= stage_valid[1];
      stage_valid[3] <= stage_valid[2];
      stage_valid[4] <= (stage_valid[3] && !stage_refresh[3]) || spawn || take_over;
      stage_valid[5] <= stage_valid[4];
    end
  end

  // A refresh starts from the walk's own class, so that the classes above
  // it show up as higher.
  always_ff @(posedge clk) begin
    if (refresh_take) begin
      row_1   <= nonempty[stage_pass[4].group];
      drain_1 <= stage_pass[4].drain;
      start_1 <= stage_pass[4].cls;
    end else begin
      row_1   <= admit_send_valid ? choice_row[1] : choice_row[0];
      drain_1 <= admit_send_valid ? choice_drain[1] : choice_drain[0];
      start_1 <= admit_send_valid ? choice_start[1] : choice_start[0];
    end
  end

  assign candidates = row_1 & (drain_1 ? '1 : ~class_paused);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      from_start[c] = drain_1 || class_t'(c) >= start_1;
    end
  end

  always_comb begin
    found_1 = 1'b0;
    class_1 = '0;
    found_from = 1'b0;
    class_from = '0;
    found_after = 1'b0;
    class_after = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (candidates[c]) begin
        found_1 = 1'b1;
        class_1 = class_t'(c);
      end
      if (candidates[c] && from_start[c]) begin
        found_from = 1'b1;
        class_from = class_t'(c);
      end
      if (candidates[c] && class_t'(c) > stage_pass[1].cls) begin
        found_after = 1'b1;
        class_after = class_t'(c);
      end
    end
    if (found_from) begin
      class_1 = class_from;
    end

    // A refresh is of use only while its class is the highest waiting one,
    // so that a walk never holds back a higher class of its group.
    if (stage_refresh[1] && drain_1) begin
      class_1 = class_after;
      found_1 = found_after;
    end else if (stage_refresh[1]) begin
      class_1 = stage_pass[1].cls;
      found_1 = candidates[stage_pass[1].cls] && (candidates & ~from_start) == '0;
    end
  end

  assign higher_1 = found_from && (candidates & ~from_start) != '0;

  assign list_read_valid = stage_valid[1] && found_1;
  assign list_read_list  = {stage_pass[1].group, class_1};

  // STAGE 2: E_G AHEAD OF NOW
  // The offset of E_g is taken as the projection takes it, and a pass that
  // fails arms its timer from it while it lies beyond the lead. The now of
  // the read goes along with it, so that a timer counts its offset from the
  // same now and not from the later one of the arm.
  time_t  offset_1;
  time_t  base_2;
  time_t  base_3;
  time_t  base_4;
  time_t  base_5;
  time_t  read_now_2;
  time_t  read_now_3;
  time_t  read_now_4;
  time_t  read_now_5;
  logic   far_3;
  logic   far_4;
  logic   far_5;

  assign offset_1 = read_eligible - now;

  always_ff @(posedge clk) begin
    base_2     <= (read_full || offset_1 >= AHEAD_WINDOW) ? '0 : offset_1;
    read_now_2 <= now;
    base_3     <= base_2;
    read_now_3 <= read_now_2;
    far_3      <= base_2 > TIME_W'(release_lead);
    if (!spawn || absorb) begin
      base_4     <= base_3;
      read_now_4 <= read_now_3;
      far_4      <= far_3;
    end
    base_5     <= base_4;
    read_now_5 <= read_now_4;
    far_5      <= far_4;
  end

  // WALK STEP
  // The element in stage 4 may start a step on the successor of its head
  // when its list has one, its group keeps room for it and the output FIFO
  // has space. The step takes the stage 3 slot, and a pass found there gives
  // its group back to the request set.
  pass_t pass_4;
  logic  spawn_room;
  logic  walk_more;
  logic  live_3;  // stage 3 holds a pass, not a refresh
  logic  own_refresh_3;  // stage 3 holds a refresh of the walk in stage 4

  assign pass_4 = stage_pass[4];
  assign live_3 = stage_valid[3] && !stage_refresh[3];
  assign spawn_room = (32'(out_count) + 32'(in_flight) + 32'(!live_3)) < unsigned'(OUT_DEPTH);
  assign list_step = spawn;
  assign list_adopt = absorb;
  assign kill_valid = spawn && live_3;
  assign kill_found = stage_pass[3].found;
  assign kill_group = stage_pass[3].group;
  assign own_refresh_3 = stage_valid[3] && stage_refresh[3] && stage_pass[3].group == pass_4.group
      && stage_pass[3].cls == pass_4.cls;
  assign absorb = spawn && own_refresh_3 && stage_pass[3].found;

  always_ff @(posedge clk) begin
    stage_pass[1] <= '{
        group: take_group,
        cls: refresh_take ? stage_pass[4].cls : '0,
        drain: 1'b0,
        found: 1'b0,
        step: 1'b0,
        higher: 1'b0
    };
    stage_pass[2] <= '{
        group: stage_pass[1].group,
        cls: class_1,
        drain: drain_1,
        found: found_1,
        step: 1'b0,
        higher: higher_1
    };
    stage_pass[3] <= stage_pass[2];
    if (spawn) begin
      stage_pass[4] <= '{
          group: pass_4.group,
          cls: pass_4.cls,
          drain: pass_4.drain,
          found: 1'b1,
          step: 1'b1,
          higher: pass_4.higher || (own_refresh_3 && stage_pass[3].higher)
      };
    end else if (take_over) begin
      stage_pass[4] <= '{
          group: pass_4.group,
          cls: stage_pass[3].cls,
          drain: 1'b1,
          found: 1'b1,
          step: 1'b1,
          higher: 1'b0
      };
    end else begin
      stage_pass[4] <= stage_pass[3];
    end
    stage_pass[5] <= stage_pass[4];
  end

  // PROJECTION
  // A pass takes the projection of its chosen class and those above it, as
  // at admission. A step adds the charge of the head ahead of it.
  logic    [LEAD_W-1:0] lead_4;  // the release lead that room_4 was formed with
  room_t   room_4;
  total_t  late_charge_4;
  total_t  fresh_admit_4;
  total_t  fresh_return_4;
  room_t   room_late_4;  // room less the sends of stage 3
  total_t  pass_total_5;
  room_t   pass_room_5;
  logic    pass_over_5;
  total_t  step_total_5;
  room_t   step_room_5;
  logic    step_over_5;
  total_t  total_5;
  room_t   room_5;
  logic    over_5;
  room_t   room_next;
  logic    over_next;
  room_t   pass_slack_5;  // E_g offset and lead less the total
  room_t   step_slack_5;
  room_t   slack_5;
  charge_t charge_5;
  logic    after_over_5;
  logic    room_left_4;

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
      .room              (room_4),
      .late_charge       (late_charge_4),
      .fresh_admit       (fresh_admit_4),
      .fresh_return      (fresh_return_4)
  );

  // The projection gives the room under the lead, and the total is taken
  // back from it with the lead of the same cycle, so a lead write between
  // the two cannot skew the walk's total.
  always_ff @(posedge clk) begin
    lead_4 <= release_lead;
  end

  // SENDS OF STAGES 3 AND 4
  // Admission decides its send late in the cycle, while the send's group,
  // class and charge come from flops. The pass results are therefore formed
  // both with and without its charge, and the decision only selects one, so
  // no carry chain waits for it.
  logic   admit_counts_4;
  logic   admit_hit_4;
  total_t admit_charge_4;
  total_t taken_4;  // counted sends of stage 3 and the return send of stage 4
  total_t taken_admit_4;
  room_t  lead_room_4;
  room_t  room_base_4;
  room_t  room_sent_4;
  room_t  room_admit_4;

  assign admit_counts_4 = admit_send_group == pass_4.group && admit_send_class <= pass_4.cls
      && !class_paused[admit_send_class];
  assign admit_hit_4 = admit_send_valid && admit_counts_4;
  assign admit_charge_4 = admit_counts_4 ? TOTAL_W'(admit_send_charge) : '0;

  assign room_late_4 = room_4 - room_t'(late_charge_4);
  assign taken_4 = late_charge_4 + fresh_return_4;
  assign taken_admit_4 = taken_4 + admit_charge_4;
  assign lead_room_4 = room_t'(lead_4) - room_4;
  assign room_base_4 = room_4 + room_t'(base_4);
  assign room_sent_4 = room_4 - room_t'(taken_4);
  assign room_admit_4 = room_4 - room_t'(taken_admit_4);

  assign charge_5 = pass_5.drain ? '0 : list_item.charge;
  assign after_over_5 = room_t'(charge_5) > room_5;

  // A pass at stage 5 takes the projection with the admission sends decided
  // up to its stage 4, a step the chain of the head ahead of it. Admission
  // parks every entry whose class a stage 5 element counts, so no counted
  // send is decided beside an element's decision, and a step is in stage 4
  // only while the element ahead of it is in stage 5. The return side takes
  // a group again only after the last head of its earlier pass has left
  // stage 6, whose charge the read of the next cycle sees.
  assign total_5 = pass_5.step ? step_total_5 : pass_total_5;
  assign room_5  = pass_5.step ? step_room_5 : pass_room_5;
  assign over_5  = pass_5.step ? step_over_5 : pass_over_5;
  assign slack_5 = pass_5.step ? step_slack_5 : pass_slack_5;

  always_comb begin
    if (pass_4.step) begin
      room_next = room_5 - room_t'(charge_5);
      over_next = after_over_5;
    end else begin
      room_next = room_late_4;
      over_next = room_late_4 < 0;
    end
  end

  // A step that took a refresh starts from the refreshed projection, less
  // the walk's sends that it does not hold yet: those broadcast in the last
  // two cycles and the head in stage 5. A counted admission send of its
  // stage 4 is held as over.
  logic   adopt_4;
  total_t step_return_4;
  total_t adopt_taken_4;
  room_t  adopt_room_4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adopt_4 <= 1'b0;
    end else begin
      adopt_4 <= absorb;
    end
  end

  assign step_return_4 = (return_send_valid && return_send_group == pass_4.group
      && return_send_class <= pass_4.cls && !class_paused[return_send_class])
      ? TOTAL_W'(return_send_charge) : '0;
  assign adopt_taken_4 = late_charge_4 + step_return_4 + TOTAL_W'(charge_5);
  assign adopt_room_4 = room_4 - room_t'(adopt_taken_4);

  // The room arrives late from the projection, so the taken charges are
  // folded into the lead and the E_g offset beside it, and the total and the
  // slack each take one adder after the room.
  total_t adopt_lead_4;
  room_t  adopt_base_4;

  assign adopt_lead_4 = TOTAL_W'(lead_4) + adopt_taken_4;
  assign adopt_base_4 = room_t'(base_4) - room_t'(adopt_taken_4);

  always_ff @(posedge clk) begin
    if (admit_hit_4) begin
      pass_total_5 <= total_t'(lead_room_4 + room_t'(taken_admit_4));
      pass_room_5  <= room_admit_4;
      pass_over_5  <= room_admit_4 < 0;
      pass_slack_5 <= room_base_4 - room_t'(taken_admit_4);
    end else begin
      pass_total_5 <= total_t'(lead_room_4 + room_t'(taken_4));
      pass_room_5  <= room_sent_4;
      pass_over_5  <= room_sent_4 < 0;
      pass_slack_5 <= room_base_4 - room_t'(taken_4);
    end
    if (adopt_4) begin
      step_total_5 <= total_t'(room_t'(adopt_lead_4) - room_4);
      step_room_5  <= adopt_room_4;
      step_over_5  <= adopt_room_4 < 0 || admit_hit_4;
      step_slack_5 <= room_4 + adopt_base_4;
    end else begin
      step_total_5 <= total_5 + TOTAL_W'(charge_5);
      step_room_5  <= room_5 - room_t'(charge_5);
      step_over_5  <= after_over_5;
      step_slack_5 <= slack_5 - room_t'(charge_5);
    end
  end

  // STAGE 5: DECISION
  // A head goes out while its group has room, and a step only behind a head
  // that went out, so each list leaves in order. The last element of a walk
  // asks again when room is left, or arms the timer.
  logic   valid_5;
  logic   recharged_6;
  logic   cancelled_5;
  logic   live_5;
  logic   stop_5;
  logic   held_5;
  logic   last_5;
  logic   timer_wanted;
  logic   reachable_5;
  total_t after_5;
  total_t wait_5;

  assign pass_5 = stage_pass[STAGES];
  assign valid_5 = stage_valid[STAGES];
  assign cancelled_5 = pass_5.step && (!send_6 || recharged_6);
  assign live_5 = valid_5 && pass_5.found && !cancelled_5;
  assign stop_5 = live_5 && pending[pass_5.group];
  assign held_5 = live_5 && !pass_5.drain && class_paused[pass_5.cls];
  assign send_5 = live_5 && !stop_5 && !held_5 && (pass_5.drain || !over_5);
  assign last_5 = valid_5 && !(stage_valid[4] && pass_4.step);
  assign after_5 = total_5 + TOTAL_W'(charge_5);
  assign list_remove = send_5;

  // The step is started only when the stage 4 head leaves room for it, so a
  // step that fails its own test never takes the slot of a pass. The charge
  // comes straight from the payload RAM and meets a room computed from
  // flops, one compare after the read. A pass starts no step in a cycle
  // with a counted admission send, whose charge arrives too late for the
  // compare.
  assign room_left_4 = !(room_t'(list_charge) > room_next);
  assign walk_more = pass_4.drain ? list_next : list_more;
  assign spawn = stage_valid[4] && pass_4.found && walk_more && !pending[pass_4.group]
      && (pass_4.drain || (!class_paused[pass_4.cls] && !over_next && room_left_4
      && (pass_4.step || (fresh_admit_4 == '0 && fresh_return_4 == '0))))
      && (!pass_4.step || send_5) && spawn_room;

  // The refresh takes over only for a class below every class that has
  // entered stage 4 in this walk, so no element ahead of it removes a head
  // of the list it read. It counts as a step, which keeps the pass going
  // and is cancelled when the head ahead of it does not go out.
  assign take_over = stage_valid[3] && stage_refresh[3] && stage_pass[3].drain
      && stage_pass[3].found && stage_valid[4] && pass_4.found && pass_4.drain
      && stage_pass[3].group == pass_4.group && stage_pass[3].cls > pass_4.cls && !walk_more
      && !pending[pass_4.group] && (!pass_4.step || send_5) && spawn_room;

  assign admit_counted = stage_valid[STAGES] && pass_5.found && pass_5.group == decide_group
      && decide_class <= pass_5.cls && !class_paused[decide_class];

  assign done_valid = last_5;
  assign done_group = pass_5.group;

  // TIMER
  // While E_g lies beyond the lead the timer is set to E_g alone. Otherwise
  // it is set to the projection, but only when time alone can bring the
  // projection within the lead, that is when the charges are at most R.
  // Charges above that can only be retired by a departure or a bounce, and
  // each of those asks for a pass, as does a raise of R.
  assign reachable_5 = far_5 || (send_5 ? !(room_t'(charge_5) > slack_5) : slack_5 >= 0);

  always_comb begin
    if (far_5) begin
      wait_5 = TOTAL_W'(base_5);
    end else if (send_5) begin
      wait_5 = after_5;
    end else begin
      wait_5 = total_5;
    end
  end

  assign timer_wanted = (send_5 && last_5) || (live_5 && !send_5);

  // A walk that ends without room below a non-empty class asks again
  // instead of arming, because the class above leaves out its charges and
  // may still send.
  always_comb begin
    again_valid = 1'b0;
    again_group = pass_5.group;
    pass_arm    = 1'b0;
    if (send_5 && last_5 && (pass_5.drain || !after_over_5)) begin
      again_valid = 1'b1;
    end else if (stop_5 || held_5) begin
      again_valid = 1'b1;
    end else if (timer_wanted && pass_5.higher) begin
      again_valid = 1'b1;
    end else if (timer_wanted && reachable_5 && !armed[pass_5.group]) begin
      pass_arm    = arm_space;
      again_valid = !arm_space;
    end else if (timer_wanted && reachable_5 && (stale[pass_5.group] || pass_timer_above)) begin
      again_valid = 1'b1;
    end
  end

  assign pass_timer_above = tight[pass_5.group] && timer_class[pass_5.group] > pass_5.cls;

  // STALE TIMERS
  always_comb begin
    stale_next = stale | (retired_set & armed_tight);
    if (park_above) begin
      stale_next[park_seen_group] = 1'b1;
    end
    if (arm_seen && touched[arm_seen_group] && tight[arm_seen_group]) begin
      stale_next[arm_seen_group] = 1'b1;
    end
    if (timer_wanted && reachable_5 && armed[pass_5.group] && pass_timer_above) begin
      stale_next[pass_5.group] = 1'b1;
    end
    if (timer_valid) begin
      stale_next[timer_group] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale   <= '0;
      touched <= '0;
    end else begin
      stale   <= stale_next;
      touched <= touched_next;
    end
  end

  // CLASS ROTATION
  // A drain walk sends its next pass back to class 0, so a disabled group's
  // lists drain in class order. Its lists take no new entries but bounces,
  // so no class is held back for long.
  assign rotate_valid = (send_5 && last_5) || (live_5 && !send_5 && !stop_5 && !held_5);
  assign rotate_class = (send_5 && !pass_5.drain && !after_over_5) ? pass_5.cls + 1'b1 : '0;

  // The pass goes first, and a departure that finds the port taken asks
  // for a pass instead.
  always_comb begin
    arm_valid  = pass_arm || depart_arm;
    arm_group  = pass_5.group;
    arm_base   = read_now_5;
    arm_offset = (wait_5 > ARM_CAP) ? TIME_W'(ARM_CAP) : TIME_W'(wait_5);
    if (!pass_arm) begin
      arm_group  = depart_group;
      arm_base   = now;
      arm_offset = depart_offset;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tight <= '0;
    end else if (arm_valid) begin
      tight[arm_group] <= pass_arm && !far_5;
    end
  end

  // The class of a pass's timer is stored a cycle after the arm, which keeps
  // the load on the arm path to one flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_seen <= 1'b0;
    end else begin
      arm_seen <= pass_arm;
    end
  end

  always_ff @(posedge clk) begin
    arm_seen_group <= pass_5.group;
    arm_seen_class <= pass_5.cls;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        timer_class[g] <= '0;
      end
    end else if (arm_seen) begin
      timer_class[arm_seen_group] <= arm_seen_class;
    end
  end

  // STAGE 6: CHARGE AND SEND
  // A head is charged under the group contract in force at its send, which
  // a commit since its admission may have changed. The charge is taken from
  // the head's wire length and the interval read in stage 3, and when it
  // differs from the one stored at admission, the step behind it, decided on
  // the stored charge, is cancelled and the group asks again.
  localparam int ITEM_W = $bits(sched_entry_t);

  product_t     charge_product;
  charge_t      charge_6;
  charge_t      stored_6;
  logic         drain_6;
  logic         charged_6;  // send_6 of a head that is not drained
  sched_entry_t item_6;
  sched_entry_t fifo_item;

  assign sustain_group = spawn ? pass_4.group : stage_pass[3].group;

  cbtm_group_mult #(
      .ROUND_UP(1'b1)
  ) u_charge_mult (
      .clk     (clk),
      .wire_len(list_wire_len),
      .interval(sustain),
      .product (charge_product)
  );

  // The charged send has a flop of its own beside send_6, which drives the
  // whole return pipeline. Behind send_6's buffer tree the broadcast reached
  // admission's decision and the projections too late.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_6    <= 1'b0;
      charged_6 <= 1'b0;
    end else begin
      send_6    <= send_5;
      charged_6 <= send_5 && !pass_5.drain;
    end
  end

  always_ff @(posedge clk) begin
    item_6   <= list_item;
    stored_6 <= list_item.charge;
    drain_6  <= pass_5.drain;
  end

  assign charge_6 = drain_6 ? '0 : CHARGE_W'(charge_product >> FRAC_W);
  assign recharged_6 = charged_6 && charge_6 != stored_6;
  assign recharged_valid = recharged_6;
  assign recharged_group = item_6.entry.group;

  always_comb begin
    fifo_item = item_6;
    fifo_item.charge = charge_6;
  end

  assign sent_valid  = charged_6;
  assign sent_group  = item_6.entry.group;
  assign sent_class  = item_6.entry.cls;
  assign sent_charge = charge_6;

  // OUTPUT FIFO
  // Room for every element in the pipeline is reserved at the take and at
  // each step.
  logic fifo_in_ready;

  cbtm_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_6),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_item),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign out_full = !fifo_in_ready;

endmodule

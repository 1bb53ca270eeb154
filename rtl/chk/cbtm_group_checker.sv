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
    input logic                                      rsp_pending,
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
    input group_t                                    fire_group,

    // Charge shadow, list order, projection and return passes
    input time_t                                     now,
    input logic         [LEAD_W-1:0]                 release_lead,
    input logic         [NUM_CLASSES-1:0]            class_paused,
    input logic                                      state_write_valid,
    input group_t                                    state_write_group,
    input time_t                                     state_write_eligible,
    input logic                                      state_write_full,
    input logic                                      admit_send_valid,
    input group_t                                    admit_send_group,
    input class_t                                    admit_send_class,
    input charge_t                                   admit_send_charge,
    input logic                                      admit_send_merge,  // decided from the merge
    input logic                                      return_send_valid,
    input group_t                                    return_send_group,
    input class_t                                    return_send_class,
    input charge_t                                   return_send_charge,
    input logic                                      retire_valid,
    input group_t                                    retire_group,
    input class_t                                    retire_class,
    input charge_t                                   retire_charge,
    input group_t                                    read_group,  // admission reader
    input logic                                      return_take,  // a pass, not a refresh
    input group_t                                    return_take_group,
    input logic                                      return_refresh,
    input logic                                      return_adopt,  // a step takes a refresh in stage 4
    input group_t                                    return_adopt_group,
    input logic                                      return_decide,
    input group_t                                    return_decide_group,
    input class_t                                    return_decide_class,
    input logic                                      park_push,
    input logic                                      enter_valid,  // new entry taken from the merge
    input queue_t                                    enter_queue,
    input group_t                                    enter_group,
    input class_t                                    enter_class,
    input logic                                      claim_valid,  // new entry claimed by the early lane
    input queue_t                                    claim_queue,
    input group_t                                    claim_group,
    input class_t                                    claim_class,
    input logic                                      back_valid,  // returned pick taken
    input queue_t                                    back_queue,
    input group_t                                    back_group,
    input class_t                                    back_class,
    input logic                                      back_bounce,
    input logic                                      emit_valid,  // scheduler insert handshake
    input queue_t                                    emit_queue,
    input group_t                                    emit_group,
    input class_t                                    emit_class,
    input charge_t                                   emit_charge,
    input logic         [NUM_GROUPS-1:0]             enabled,
    input logic         [NUM_GROUPS-1:0]             pending,
    input logic                                      timer_insert,
    input group_t                                    timer_insert_group,
    input time_t                                     timer_insert_eligible,
    input logic         [NUM_GROUPS-1:0]             locked,  // a bounce is on its way to its list
    input logic                                      port_valid,
    input logic                                      port_ready,
    input logic                                      head_valid,  // a returned head is offered
    input logic                                      head_ready,
    input logic                                      out_push,  // a sent head enters the return FIFO
    input logic                                      out_room
);

  localparam int NUM_LISTS = NUM_GROUPS * NUM_CLASSES;

  typedef logic [LIST_W-1:0] list_t;

  // A reset in any of the three cycles clears the pick from the pipeline
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 1) && $past(rst_n, 2) && $past(rst_n, 3) |-> rsp_valid == $past(check_valid, 3))
  else $error("group lookup does not answer three cycles after the pick");


  assert property (@(posedge clk) disable iff (!rst_n) commit_write |-> !depart_write)
  else $error("group commit written over a departure write");

  // The take reserves the FIFO places, and the push has no ready of its own
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_room)
  else $error("sent head pushed into a full return FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) applied_valid |-> applied_idle)
  else $error("group commit applied with a pick of the group in flight");

  // A pick in the switch cycle reads the old contract, so it must go back.
  assert property (@(posedge clk) disable iff (!rst_n)
      applied_valid && check_valid && check_group == applied_group |-> ##3 rsp_pending)
  else $error("pick in the cycle of its group's commit switch answered without pending");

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

  // CHARGE SHADOW
  // Sums of the charges decided by the two send broadcasts and retired by
  // departures and bounces, per group and class. The charges of decided
  // sends that have not reached the scheduler port are kept apart (flight),
  // and each queue is followed from its arrival to its insert.
  localparam int OWED_W = 64;
  localparam int STAGES = 5;
  localparam int PASS_BASE = 9;  // counted cycles to a return pass
  localparam int PASS_PER_PASS = 2;  // added for every pass of another group

  typedef logic [OWED_W-1:0] owed_t;
  typedef logic signed [OWED_W:0] total_t;

  owed_t                 ref_added  [NUM_GROUPS][NUM_CLASSES];
  owed_t                 ref_retired[NUM_GROUPS][NUM_CLASSES];
  owed_t                 ref_flight [NUM_GROUPS][NUM_CLASSES];
  logic [QUEUE_W:0]      ref_arrived [NUM_GROUPS][NUM_CLASSES];
  logic [NUM_QUEUES-1:0] arrived;
  logic [NUM_QUEUES-1:0] reheap;
  logic [NUM_QUEUES-1:0] pushing;
  group_t                queue_group[NUM_QUEUES];
  class_t                queue_class[NUM_QUEUES];
  logic                  emit_fresh;
  logic                  same_send;  // both sides charge one group and class

  assign emit_fresh = emit_valid && arrived[emit_queue];
  assign same_send = admit_send_valid && return_send_valid && admit_send_group == return_send_group
      && admit_send_class == return_send_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          ref_added[g][c]   <= '0;
          ref_retired[g][c] <= '0;
        end
      end
    end else begin
      if (admit_send_valid) begin
        ref_added[admit_send_group][admit_send_class] <= ref_added[admit_send_group][admit_send_class]
            + OWED_W'(admit_send_charge) + (same_send ? OWED_W'(return_send_charge) : '0);
      end
      if (return_send_valid && !same_send) begin
        ref_added[return_send_group][return_send_class]
            <= ref_added[return_send_group][return_send_class] + OWED_W'(return_send_charge);
      end
      if (retire_valid) begin
        ref_retired[retire_group][retire_class] <= ref_retired[retire_group][retire_class]
            + OWED_W'(retire_charge);
      end
    end
  end

  // Flight and arrived counts change by up to four events of one cycle. The
  // first event of each group and class writes the sum of all of them.
  typedef struct packed {
    logic   valid;
    group_t group;
    class_t cls;
    owed_t  delta;  // two's complement
  } event_t;

  event_t flight_event[4];
  event_t arrived_event[4];

  always_comb begin
    flight_event[0] = '{admit_send_valid, admit_send_group, admit_send_class,
                        OWED_W'(admit_send_charge)};
    flight_event[1] = '{return_send_valid, return_send_group, return_send_class,
                        OWED_W'(return_send_charge)};
    flight_event[2] = '{emit_fresh, emit_group, emit_class, -OWED_W'(emit_charge)};
    flight_event[3] = '0;
    arrived_event[0] = '{enter_valid, enter_group, enter_class, OWED_W'(1)};
    arrived_event[1] = '{back_valid && back_bounce, back_group, back_class, OWED_W'(1)};
    arrived_event[2] = '{emit_fresh, emit_group, emit_class, -OWED_W'(1)};
    arrived_event[3] = '{claim_valid, claim_group, claim_class, OWED_W'(1)};
  end

  function automatic logic first_of(event_t events[4], logic [1:0] i);
    for (int j = 0; j < 4; j++) begin
      if (2'(unsigned'(j)) < i && events[j].valid && events[j].group == events[i].group && events[j].cls == events[i].cls) begin
        return 1'b0;
      end
    end
    return events[i].valid;
  endfunction

  function automatic owed_t delta_of(event_t events[4], logic [1:0] i);
    owed_t sum;
    sum = '0;
    for (int j = 0; j < 4; j++) begin
      if (events[j].valid && events[j].group == events[i].group && events[j].cls == events[i].cls) begin
        sum = sum + events[j].delta;
      end
    end
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived  <= '0;
      reheap  <= '0;
      pushing <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          ref_flight[g][c] <= '0;
          ref_arrived[g][c] <= '0;
        end
      end
    end else begin
      if (enter_valid) begin
        arrived[enter_queue] <= 1'b1;
        queue_group[enter_queue] <= enter_group;
        queue_class[enter_queue] <= enter_class;
      end
      if (claim_valid) begin
        arrived[claim_queue] <= 1'b1;
        queue_group[claim_queue] <= claim_group;
        queue_class[claim_queue] <= claim_class;
      end
      if (back_valid) begin
        // A bounce goes back to the list of the group and class it carries,
        // also for a pick that never entered the limiter in a unit bench.
        if (back_bounce) begin
          arrived[back_queue]     <= 1'b1;
          pushing[back_queue]     <= 1'b1;
          queue_group[back_queue] <= back_group;
          queue_class[back_queue] <= back_class;
        end else begin
          reheap[back_queue] <= 1'b1;
        end
      end
      if (park_valid && park_push) begin
        pushing[park_queue] <= 1'b0;
      end
      if (emit_valid) begin
        arrived[emit_queue] <= 1'b0;
        reheap[emit_queue] <= 1'b0;
      end
      for (int i = 0; i < 4; i++) begin
        if (first_of(flight_event, 2'(unsigned'(i)))) begin
          ref_flight[flight_event[i].group][flight_event[i].cls]
              <= ref_flight[flight_event[i].group][flight_event[i].cls]
              + delta_of(flight_event, 2'(unsigned'(i)));
        end
        if (first_of(arrived_event, 2'(unsigned'(i)))) begin
          ref_arrived[arrived_event[i].group][arrived_event[i].cls]
              <= ref_arrived[arrived_event[i].group][arrived_event[i].cls]
              + (QUEUE_W + 1)'(delta_of(arrived_event, 2'(unsigned'(i))));
        end
      end
    end
  end

  // The admission reader shows in cycle r + 1 the sums of the group read in
  // cycle r, with every add and retire up to cycle r - 1.
  logic [NUM_CLASSES-1:0][SUM_W-1:0] expect_owed;
  logic [2:0]                        init_age;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_owed[c] <= SUM_W'(ref_added[read_group][c] - ref_retired[read_group][c]);
    end
    if (!rst_n || !init_done) begin
      init_age <= '0;
    end else if (init_age != 3'd4) begin
      init_age <= init_age + 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) init_age == 3'd4 |-> owed[c] == expect_owed[c])
    else $error("class %0d charge sum %0d at the admission reader, expected %0d", c, owed[c],
                expect_owed[c]);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> ref_retired[retire_group][retire_class] + OWED_W'(retire_charge)
      <= ref_added[retire_group][retire_class] + (same_send && admit_send_group == retire_group
      && admit_send_class == retire_class ? OWED_W'(admit_send_charge + return_send_charge) : '0))
  else $error("group %0d class %0d retires %0d more than it was charged", retire_group,
              retire_class, retire_charge);

  assert property (@(posedge clk) disable iff (!rst_n)
      emit_fresh |-> ref_flight[emit_group][emit_class] >= OWED_W'(emit_charge)
      || (admit_send_valid && admit_send_group == emit_group && admit_send_class == emit_class)
      || (return_send_valid && return_send_group == emit_group && return_send_class == emit_class))
  else $error("queue %0d sent with charge %0d, more than its group and class were charged",
              emit_queue, emit_charge);

  // The last entry of a group and class to reach the scheduler carries all
  // that was charged for it.
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_fresh && ref_arrived[emit_group][emit_class] == 1
      |-> ref_flight[emit_group][emit_class] == OWED_W'(emit_charge))
  else $error("queue %0d sent with charge %0d against %0d charged for group %0d class %0d",
              emit_queue, emit_charge, ref_flight[emit_group][emit_class], emit_group, emit_class);

  assert property (@(posedge clk) disable iff (!rst_n) emit_valid |-> arrived[emit_queue] || reheap[emit_queue])
  else $error("queue %0d sent to its heap without having arrived", emit_queue);

  assert property (@(posedge clk) disable iff (!rst_n) emit_valid |-> !parked[emit_queue])
  else $error("queue %0d sent to its heap while parked", emit_queue);

  // LIST ORDER
  // A list is a run of stamps from head to tail. An append takes the tail
  // stamp, a bounce push the stamp below the head, and a removal must take
  // the head stamp.
  logic [31:0] head_stamp [NUM_LISTS];
  logic [31:0] tail_stamp [NUM_LISTS];
  logic [31:0] queue_stamp[NUM_QUEUES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LISTS; l++) begin
        head_stamp[l] <= '0;
        tail_stamp[l] <= '0;
      end
    end else begin
      if (unpark_valid) begin
        head_stamp[unpark_list] <= head_stamp[unpark_list] + 1'b1;
      end
      if (park_valid && park_push) begin
        head_stamp[park_list] <= head_stamp[park_list] - 1'b1;
        queue_stamp[park_queue] <= head_stamp[park_list] - 1'b1;
      end else if (park_valid) begin
        tail_stamp[park_list] <= tail_stamp[park_list] + 1'b1;
        queue_stamp[park_queue] <= tail_stamp[park_list];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      unpark_valid |-> queue_stamp[unpark_queue] == head_stamp[unpark_list])
  else $error("queue %0d left list %0d out of order", unpark_queue, unpark_list);

  // An early op is claimed and parked in the same cycle.
  list_t own_list;

  assign own_list = (claim_valid && claim_queue == park_queue) ? list_t'({claim_group, claim_class})
      : list_t'({queue_group[park_queue], queue_class[park_queue]});

  assert property (@(posedge clk) disable iff (!rst_n) park_valid |-> park_list == own_list)
  else $error("queue %0d parked on list %0d, not on the list of its group and class", park_queue,
              park_list);

  assert property (@(posedge clk) disable iff (!rst_n) park_valid |-> park_push == pushing[park_queue])
  else $error("queue %0d pushed to its list head without a bounce, or a bounce appended",
              park_queue);

  assert property (@(posedge clk) disable iff (!rst_n)
      unpark_valid && park_valid && park_push |-> park_list != unpark_list)
  else $error("push and removal on list %0d in one cycle", park_list);

  // PROJECTION AT EVERY CHARGED SEND
  // A decision takes E_g, the full flag and the retired charges of the end of
  // the cycle before its read, now of the cycle after the read and every
  // send decided before it. Admission reads five cycles before its decision
  // (early ops are checked by the admission checker), a return pass at its
  // take, and a walk step keeps the read of its pass or of the refresh that
  // it took in stage 4, four cycles after that refresh's take.
  time_t ref_eligible[NUM_GROUPS];
  logic  ref_full    [NUM_GROUPS];

  always_ff @(posedge clk) begin
    if (state_write_valid) begin
      ref_eligible[state_write_group] <= state_write_eligible;
      ref_full[state_write_group]     <= state_write_full;
    end
  end

  typedef struct packed {
    group_t group;
    time_t  eligible;
    logic   full;
    owed_t  [NUM_CLASSES-1:0] retired;
  } reading_t;

  function automatic reading_t reading_of(group_t g);
    reading_t r;
    r.group = g;
    r.eligible = ref_eligible[g];
    r.full = ref_full[g];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      r.retired[c] = ref_retired[g][c];
    end
    return r;
  endfunction

  function automatic owed_t base_of(time_t eligible, logic full, time_t at);
    time_t offset;
    offset = eligible - at;
    return (full || offset >= AHEAD_WINDOW) ? '0 : OWED_W'(offset);
  endfunction

  reading_t admit_reading[1:STAGES];
  owed_t    admit_base   [2:STAGES];
  reading_t return_reading[NUM_GROUPS];
  owed_t    return_base   [NUM_GROUPS];
  logic     take_1;
  group_t   take_group_1;
  reading_t refresh_reading[1:4];
  owed_t    refresh_base   [2:4];

  always_ff @(posedge clk) begin
    admit_reading[1] <= reading_of(read_group);
    for (int s = 2; s <= STAGES; s++) begin
      admit_reading[s] <= admit_reading[s-1];
    end
    admit_base[2] <= base_of(admit_reading[1].eligible, admit_reading[1].full, now);
    for (int s = 3; s <= STAGES; s++) begin
      admit_base[s] <= admit_base[s-1];
    end
    if (return_take) begin
      return_reading[return_take_group] <= reading_of(return_take_group);
    end
    if (take_1) begin
      return_base[take_group_1] <= base_of(return_reading[take_group_1].eligible,
                                          return_reading[take_group_1].full, now);
    end
    take_1       <= return_take && rst_n;
    take_group_1 <= return_take_group;
    refresh_reading[1] <= reading_of(return_take_group);
    refresh_base[2] <= base_of(refresh_reading[1].eligible, refresh_reading[1].full, now);
    for (int s = 2; s <= 4; s++) begin
      refresh_reading[s] <= refresh_reading[s-1];
    end
    for (int s = 3; s <= 4; s++) begin
      refresh_base[s] <= refresh_base[s-1];
    end
    if (return_adopt) begin
      return_reading[return_adopt_group] <= refresh_reading[4];
      return_base[return_adopt_group]    <= refresh_base[4];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      return_adopt |-> $past(return_refresh, 4) && refresh_reading[4].group == return_adopt_group)
  else $error("walk step of group %0d took a refresh that was not taken for it", return_adopt_group);

  // The projection takes the pause mask and the lead stage by stage, so a
  // decision is checked when neither has changed for six cycles.
  logic [NUM_CLASSES-1:0] paused_last;
  logic [LEAD_W-1:0]      lead_last;
  logic [2:0]             steady_age;
  logic                   steady;

  always_ff @(posedge clk) begin
    if (!rst_n || paused_last != class_paused || lead_last != release_lead) begin
      steady_age <= '0;
    end else if (steady_age != 3'd6) begin
      steady_age <= steady_age + 1'b1;
    end
    paused_last <= class_paused;
    lead_last   <= release_lead;
  end

  assign steady = steady_age == 3'd6 && paused_last == class_paused && lead_last == release_lead;

  function automatic total_t projection(group_t g, owed_t base, owed_t [NUM_CLASSES-1:0] taken,
                                        class_t cls, logic with_admit);
    total_t total;
    total = total_t'(base);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_t'(c) <= cls && !class_paused[c]) begin
        total = total + total_t'(ref_added[g][c]) - total_t'(taken[c]);
        if (return_send_valid && return_send_group == g && return_send_class == class_t'(c)) begin
          total = total + total_t'(return_send_charge);
        end
        if (with_admit && admit_send_valid && admit_send_group == g
            && admit_send_class == class_t'(c)) begin
          total = total + total_t'(admit_send_charge);
        end
      end
    end
    return total;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
      admit_send_valid && admit_send_merge && steady |-> admit_reading[STAGES].group == admit_send_group
      && projection(admit_send_group, admit_base[STAGES], admit_reading[STAGES].retired,
                    admit_send_class, 1'b0) <= total_t'(release_lead))
  else $error("admission sent an entry of group %0d class %0d with E_p - now = %0d beyond R = %0d",
              admit_send_group, admit_send_class,
              projection(admit_send_group, admit_base[STAGES], admit_reading[STAGES].retired,
                         admit_send_class, 1'b0), release_lead);

  assert property (@(posedge clk) disable iff (!rst_n)
      return_decide && steady |-> projection(return_decide_group, return_base[return_decide_group],
      return_reading[return_decide_group].retired, return_decide_class, 1'b1)
      <= total_t'(release_lead))
  else $error("return sent a head of group %0d class %0d with E_p - now = %0d beyond R = %0d",
              return_decide_group, return_decide_class,
              projection(return_decide_group, return_base[return_decide_group],
                         return_reading[return_decide_group].retired, return_decide_class, 1'b1),
              release_lead);

  // RETURN PASSES
  // While an enabled group without a pending commit has a parked entry in an
  // unpaused class whose projection lies within R, a pass of the group
  // starts within PASS_BASE counted cycles plus PASS_PER_PASS for every pass
  // of another group taken in that time. A cycle is not counted when the
  // port refuses its offer or takes another entry while a returned head
  // waits, when the group's timer has its slot end within now + R and is
  // still in the wheel, or when a bounce of the group is on its way to its
  // list.
  //
  // A cycle in which a walk of the group sends one of its heads is not
  // counted either. A walk sends one head per cycle, so a walk of more than
  // about five heads, with more parked entries of the group within R behind
  // it, runs past the bound while the group is served at the full rate of
  // the return side.
  localparam int WAIT_W = 16;
  localparam time_t SLOT_MASK = time_t'((64'd1 << WHEEL_SLOT_SHIFT) - 1);

  function automatic time_t slot_end(time_t eligible);
    return (eligible | SLOT_MASK) + 1'b1;
  endfunction

  time_t                 timer_eligible[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] timer_inserted;
  logic [NUM_GROUPS-1:0] openable;
  logic [NUM_GROUPS-1:0] timer_due;
  logic                  port_idle;
  logic [WAIT_W-1:0]     pass_wait[NUM_GROUPS];
  logic [WAIT_W-1:0]     pass_others[NUM_GROUPS];

  assign port_idle = (port_valid && !port_ready) || (head_valid && !head_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_inserted <= '0;
    end else begin
      if (fire_valid) begin
        timer_inserted[fire_group] <= 1'b0;
      end
      if (timer_insert) begin
        timer_inserted[timer_insert_group] <= 1'b1;
      end
    end
    if (timer_insert) begin
      timer_eligible[timer_insert_group] <= timer_insert_eligible;
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      openable[g] = 1'b0;
      timer_due[g] = timer_inserted[g]
          && (now + time_t'(release_lead) - slot_end(timer_eligible[g])) < AHEAD_WINDOW;
      if (nonempty[g] != '0 && enabled[g] && !pending[g]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (nonempty[g][c] && !class_paused[c]
              && projection(group_t'(g), base_of(ref_eligible[g], ref_full[g], now),
                            reading_of(group_t'(g)).retired, class_t'(c), 1'b1)
              <= total_t'(release_lead)) begin
            openable[g] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!rst_n || !openable[g] || (return_take && return_take_group == group_t'(g))) begin
        pass_wait[g]   <= '0;
        pass_others[g] <= '0;
      end else begin
        if (!port_idle && !timer_due[g] && !locked[g] && pass_wait[g] != '1
            && !(return_decide && return_decide_group == group_t'(g))) begin
          pass_wait[g] <= pass_wait[g] + 1'b1;
        end
        if (return_take && pass_others[g] != '1) begin
          pass_others[g] <= pass_others[g] + 1'b1;
        end
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_pass
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(pass_wait[g]) <= unsigned'(PASS_BASE) + unsigned'(PASS_PER_PASS) * 32'(pass_others[g]))
    else
      $error(
          "group %0d within R with parked entries and no return pass for %0d counted cycles, %0d passes of others",
          g, pass_wait[g], pass_others[g]
      );
  end

endmodule

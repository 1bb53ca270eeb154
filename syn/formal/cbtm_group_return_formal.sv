// Formal harness for the return side of the group limiter, with admission, departures and the port as free inputs.
module cbtm_group_return_formal
  import cbtm_pkg::*;
#(
    parameter bit [3:0] CHECK = 4'b0111,  // lists, projection, return pass, charges
    parameter bit EVENTS = 1'b1,  // bounces and commits occur
    parameter int PASS_BASE = 9,  // counted cycles from a group coming within R to a return pass
    parameter int PASS_PER_PASS = 2,  // added for every pass of another group in that time
    parameter int TIMER_BOUND = 2,  // cycles from a timer's slot end within R to its release, 0 for any
    parameter int PORT_GAP = 2  // cycles the port may refuse an offered head in a row, 0 for any
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   admit_in,
    input queue_t                 admit_queue,
    input group_t                 admit_group,
    input class_t                 admit_class,
    input logic             [1:0] admit_wire,
    input logic                   admit_park,     // park even when a send is allowed
    input logic                   admit_asks,     // a park behind a live timer asks all the same
    input logic                   admit_pop_in,
    input logic                   depart_in,
    input queue_t                 depart_queue,
    input logic             [1:0] depart_far,     // new E_g from now
    input logic                   bounce_in,
    input queue_t                 bounce_queue,
    input logic                   commit_in,
    input group_t                 commit_group,
    input logic                   commit_enable,
    input logic                   apply_in,
    input group_t                 apply_group,
    input logic             [1:0] apply_far,      // new E_g from now
    input logic                   apply_full,
    input logic                   port_ready,
    input logic [NUM_CLASSES-1:0] paused
);

  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);
  localparam time_t START_TIME = -TIME_W'(10 * TICKS_PER_CYCLE);
  localparam time_t LEAD = TIME_W'(4 * TICKS_PER_CYCLE);
  localparam interval_t SUSTAIN = INTERVAL_W'(40'h14_4000);  // 20.25 ticks per byte
  localparam int SUM_W = CHARGE_W + QUEUE_W;
  localparam int OWED_W = 46;
  localparam int STAMP_W = 4;
  localparam int LIST_W = GROUP_W + CLASS_W;
  localparam int NUM_LISTS = NUM_GROUPS * NUM_CLASSES;
  localparam int WAIT_W = 6;
  localparam int TIMER_W = $clog2(TIMER_BOUND + 2);
  localparam int GAP_W = $clog2(PORT_GAP + 2);
  localparam int POINT_W = TIME_W - WHEEL_SLOT_SHIFT;
  localparam group_t LAST_GROUP = group_t'(NUM_GROUPS - 1);

  typedef logic [OWED_W-1:0] owed_t;
  typedef logic signed [OWED_W:0] total_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [LIST_W-1:0] list_t;

  typedef enum logic [2:0] {
    Q_IDLE,
    Q_ADMIT,    // between the list read and the decision of admission
    Q_QUEUED,   // sent by admission, in its output FIFO
    Q_PARKED,
    Q_RETURN,   // removed from its list, in stage 6 or the return FIFO
    Q_HEAP,     // in a heap with its charge, waiting for its departure or a bounce
    Q_BOUNCE    // bounced, between its retire and its push
  } queue_state_e;

  function automatic len_t wire_of(logic [1:0] sel);
    case (sel)
      2'd0: return len_t'(64);
      2'd1: return len_t'(333);
      2'd2: return len_t'(1024);
      default: return len_t'(1518);
    endcase
  endfunction

  // The charges at 20.25 ticks per byte, rounded up
  function automatic charge_t charge_of(logic [1:0] sel);
    case (sel)
      2'd0: return charge_t'(1296);
      2'd1: return charge_t'(6744);
      2'd2: return charge_t'(20736);
      default: return charge_t'(30740);
    endcase
  endfunction

  function automatic time_t slot_end(time_t eligible);
    return {POINT_W'(eligible[TIME_W-1:WHEEL_SLOT_SHIFT] + 1'b1), WHEEL_SLOT_SHIFT'(0)};
  endfunction

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // TIME AND SETTINGS
  time_t now = START_TIME;

  always_ff @(posedge clk) begin
    now <= now + STEP;
  end

  cbtm_time_if tm ();
  global_cfg_t global_cfg;

  assign tm.now = now;
  assign tm.class_paused = paused;
  assign tm.stop = 1'b0;

  always_comb begin
    global_cfg = '0;
    global_cfg.release_lead = LEAD_W'(LEAD);
  end

  // INIT SWEEP
  // As in the limiter, one group per cycle after reset.
  logic   init_done;
  group_t init_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done  <= 1'b0;
      init_group <= '0;
    end else if (!init_done) begin
      init_group <= init_group + 1'b1;
      if (init_group == LAST_GROUP) begin
        init_done <= 1'b1;
      end
    end
  end

  // UNITS
  // Return pipeline, parked lists, the three charge banks and the timers.
  // Every group starts enabled, and commits switch it between disabled and
  // enabled under one contract.
  logic [NUM_GROUPS-1:0][NUM_CLASSES-1:0] nonempty;
  logic [NUM_GROUPS-1:0]                  armed;
  logic [NUM_GROUPS-1:0]                  live;
  logic                                   admit_parked;  // a new entry parks
  group_t                                 admit_parked_group;
  class_t                                 admit_parked_class;
  logic [NUM_GROUPS-1:0]                  in_return;
  logic [NUM_GROUPS-1:0]                  busy;
  logic                                   admit_behind;
  logic                                   admit_counted;
  group_t                                 op_group;  // admission's entry in its decision cycle
  class_t                                 op_class;
  logic                                   read_valid;
  group_t                                 read_group;
  time_t                                  read_eligible;
  logic                                   read_full;
  logic [NUM_CLASSES-1:0][SUM_W-1:0]      read_added_admit;
  logic [NUM_CLASSES-1:0][SUM_W-1:0]      read_added_return;
  logic [NUM_CLASSES-1:0][SUM_W-1:0]      read_retired;
  logic [NUM_CLASSES-1:0][SUM_W-1:0]      unused_admit;
  logic [NUM_CLASSES-1:0][SUM_W-1:0]      unused_return;
  logic [NUM_CLASSES-1:0][SUM_W-1:0]      unused_retired;
  group_t                                 sustain_group;
  logic                                   list_read_valid;
  list_t                                  list_read_list;
  logic                                   list_step;
  logic                                   list_adopt;
  logic                                   list_more;
  logic                                   list_next;
  charge_t                                list_charge;
  len_t                                   list_wire_len;
  logic                                   list_remove;
  sched_entry_t                           list_item;
  logic                                   arm_valid;
  group_t                                 arm_group;
  time_t                                  arm_base;
  time_t                                  arm_offset;
  logic                                   arm_space;
  logic                                   fire_valid;
  group_t                                 fire_group;
  logic                                   sent_valid;
  group_t                                 sent_group;
  class_t                                 sent_class;
  charge_t                                sent_charge;
  logic                                   out_valid;
  sched_entry_t                           out_data;
  logic                                   out_ready;
  logic                                   out_full;

  // Admission events, driven below
  logic                                   op_read;
  list_t                                  op_read_list;
  logic                                   op_valid;
  queue_t                                 op_queue;
  sched_entry_t                           op_item;
  logic                                   send_valid;
  group_t                                 send_group;
  class_t                                 send_class;
  charge_t                                send_charge;
  logic                                   request_valid;
  group_t                                 request_group;
  logic                                   admit_pop;
  logic                                   op_push;

  // Bounces and commits, driven below
  logic                                   bounce;
  group_t                                 bounce_group;
  class_t                                 bounce_class;
  charge_t                                bounce_charge;
  logic                                   retire;
  group_t                                 retire_group;
  class_t                                 retire_class;
  charge_t                                retire_charge;
  logic [NUM_GROUPS-1:0]                  enabled;
  logic [NUM_GROUPS-1:0]                  pending;
  logic [NUM_GROUPS-1:0]                  locked;
  logic                                   apply;

  // Departures, driven below
  logic                                   depart;
  group_t                                 depart_group;
  class_t                                 depart_class;
  charge_t                                depart_charge;
  time_t                                  depart_eligible;

  cbtm_group_return #(
      .SUM_W(SUM_W)
  ) u_return (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .now                (now),
      .class_paused       (paused),
      .release_lead       (global_cfg.release_lead),
      .timer_valid        (fire_valid),
      .timer_group        (fire_group),
      .depart_valid       (depart),
      .depart_group       (depart_group),
      .depart_eligible    (depart_eligible),
      .applied_valid      (apply),
      .applied_group      (apply_group),
      .admit_request_valid(request_valid),
      .admit_request_group(request_group),
      .retire_valid       (bounce),
      .retire_group       (bounce_group),
      .park_valid         (admit_parked),
      .park_group         (admit_parked_group),
      .park_class         (admit_parked_class),
      .enabled            (enabled),
      .pending            (pending),
      .locked             (locked),
      .waiting_valid      (1'b0),  // the admission model here never waits at its merge
      .waiting_group      ('0),
      .waiting_class      ('0),
      .waiting_behind     (),
      .armed              (armed),
      .live               (live),
      .nonempty           (nonempty),
      .in_return          (in_return),
      .busy               (busy),
      .decide_group       (op_group),
      .decide_class       (op_class),
      .admit_behind       (admit_behind),
      .admit_counted      (admit_counted),
      .read_valid         (read_valid),
      .read_group         (read_group),
      .read_eligible      (read_eligible),
      .read_full          (read_full),
      .read_added_admit   (read_added_admit),
      .read_added_return  (read_added_return),
      .read_retired       (read_retired),
      .sustain_group      (sustain_group),
      .sustain            (SUSTAIN),
      .admit_send_valid   (send_valid),
      .admit_send_group   (send_group),
      .admit_send_class   (send_class),
      .admit_send_charge  (send_charge),
      .return_send_valid  (sent_valid),
      .return_send_group  (sent_group),
      .return_send_class  (sent_class),
      .return_send_charge (sent_charge),
      .admit_out_pop      (admit_pop),
      .list_read_valid    (list_read_valid),
      .list_read_list     (list_read_list),
      .list_step          (list_step),
      .list_adopt         (list_adopt),
      .list_more          (list_more),
      .list_next          (list_next),
      .list_charge        (list_charge),
      .list_wire_len      (list_wire_len),
      .list_remove        (list_remove),
      .list_item          (list_item),
      .arm_valid          (arm_valid),
      .arm_group          (arm_group),
      .arm_base           (arm_base),
      .arm_offset         (arm_offset),
      .arm_space          (arm_space),
      .sent_valid         (sent_valid),
      .sent_group         (sent_group),
      .sent_class         (sent_class),
      .sent_charge        (sent_charge),
      .out_valid          (out_valid),
      .out_data           (out_data),
      .out_ready          (out_ready),
      .out_full           (out_full)
  );

  cbtm_group_park u_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .admit_read_valid (op_read),
      .admit_read_list  (op_read_list),
      .admit_op_valid   (op_valid),
      .admit_op_push    (op_push),
      .admit_op_queue   (op_queue),
      .admit_op_item    (op_item),
      .return_read_valid(list_read_valid),
      .return_read_list (list_read_list),
      .return_step      (list_step),
      .return_adopt     (list_adopt),
      .return_more      (list_more),
      .return_next      (list_next),
      .return_charge    (list_charge),
      .return_wire_len  (list_wire_len),
      .return_remove    (list_remove),
      .return_item      (list_item),
      .nonempty         (nonempty)
  );

  cbtm_group_charge #(
      .SUM_W(SUM_W)
  ) u_added (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (!init_done),
      .init_group  (init_group),
      .add_valid   (send_valid),
      .add_group   (send_group),
      .add_class   (send_class),
      .add_charge  (send_charge),
      .first_valid (1'b0),
      .first_group ('0),
      .first_sum   (unused_admit),
      .second_valid(read_valid),
      .second_group(read_group),
      .second_sum  (read_added_admit)
  );

  cbtm_group_charge #(
      .SUM_W(SUM_W)
  ) u_readded (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (!init_done),
      .init_group  (init_group),
      .add_valid   (sent_valid),
      .add_group   (sent_group),
      .add_class   (sent_class),
      .add_charge  (sent_charge),
      .first_valid (1'b0),
      .first_group ('0),
      .first_sum   (unused_return),
      .second_valid(read_valid),
      .second_group(read_group),
      .second_sum  (read_added_return)
  );

  cbtm_group_charge #(
      .SUM_W(SUM_W)
  ) u_retired (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (!init_done),
      .init_group  (init_group),
      .add_valid   (retire),
      .add_group   (retire_group),
      .add_class   (retire_class),
      .add_charge  (retire_charge),
      .first_valid (1'b0),
      .first_group ('0),
      .first_sum   (unused_retired),
      .second_valid(read_valid),
      .second_group(read_group),
      .second_sum  (read_retired)
  );

  cbtm_group_timer u_timer (
      .clk       (clk),
      .rst_n     (rst_n),
      .arm_valid (arm_valid),
      .arm_group (arm_group),
      .arm_base  (arm_base),
      .arm_offset(arm_offset),
      .arm_space (arm_space),
      .armed     (armed),
      .fire_valid(fire_valid),
      .fire_group(fire_group),
      .global_cfg(global_cfg),
      .sys_ready (init_done),
      .tm        (tm)
  );

  // GROUP STATE
  // E_g and the full flag as the state RAM holds them. The init sweep
  // writes a full group, and a departure or a commit switch writes its E_g.
  // A read shows the state at the end of the cycle before it.
  time_t                 eg_state  [NUM_GROUPS];
  logic  [NUM_GROUPS-1:0] full_state;
  time_t                 apply_eligible;

  always_ff @(posedge clk) begin
    if (!init_done) begin
      eg_state[init_group]   <= now + FLOOR_LEAD;
      full_state[init_group] <= 1'b1;
    end else if (depart) begin
      eg_state[depart_group]   <= depart_eligible;
      full_state[depart_group] <= 1'b0;
    end else if (apply) begin
      eg_state[apply_group]   <= apply_eligible;
      full_state[apply_group] <= apply_full;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_eligible <= eg_state[read_group];
      read_full     <= full_state[read_group];
    end
  end

  // QUEUE SHADOW
  queue_state_e         state    [NUM_QUEUES];
  group_t               q_group  [NUM_QUEUES];
  class_t               q_class  [NUM_QUEUES];
  logic         [1:0]   q_wire   [NUM_QUEUES];
  logic                 q_park   [NUM_QUEUES];
  logic                 q_asks   [NUM_QUEUES];
  charge_t              q_charge [NUM_QUEUES];  // carried in its heap or parked list
  charge_t              q_return [NUM_QUEUES];  // due when it leaves the return FIFO

  // COMMITS
  // A commit is recorded in any cycle after the init sweep and replaces an
  // earlier one of its group. It is switched while the group is not in the
  // return pipeline and in a cycle without a departure of the group, and
  // the switch writes E_g, never behind an E_g that is still ahead.
  logic [NUM_GROUPS-1:0] target;

  assign apply = EVENTS && rst_n && init_done && apply_in && pending[apply_group] && !in_return[apply_group]
      && !(depart && depart_group == apply_group);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled <= '1;
      pending <= '0;
    end else begin
      if (apply) begin
        enabled[apply_group] <= target[apply_group];
        pending[apply_group] <= 1'b0;
      end
      if (EVENTS && init_done && commit_in && !(apply && apply_group == commit_group)) begin
        pending[commit_group] <= 1'b1;
        target[commit_group]  <= commit_enable;
      end
    end
  end

  always_comb begin
    case (apply_far)
      2'd0: apply_eligible = now - 2 * STEP;
      2'd1: apply_eligible = now + STEP;
      2'd2: apply_eligible = now + LEAD + STEP;
      default: apply_eligible = now + 3 * LEAD;
    endcase
  end

  always_comb begin
    if (apply && !full_state[apply_group]
        && (eg_state[apply_group] - now) < AHEAD_WINDOW) begin
      assume ((apply_eligible - eg_state[apply_group]) < AHEAD_WINDOW);
    end
  end

  // ADMISSION
  // An admission reads its list in one cycle and decides two cycles later,
  // as stages 3 and 5 do. A new entry of an enabled group is sent only after
  // the init sweep, while the group is not held for a pass, has no pending
  // commit and was not switched since the read, the list is empty with no
  // returned head of it on its way out, and no return element in stage 5
  // counts its class. It may park for any reason, from the first cycle after reset on.
  // An entry of a disabled group goes to its heap with no charge unless a
  // commit is pending or was switched since the read. A park asks for a
  // pass unless the group has a live timer, where it may or may not ask,
  // since that depends on its projection, or a commit is pending.
  //
  // A bounce takes the same pipeline as a push to the head of its list. It
  // is taken when its group is not in the return pipeline and in a cycle
  // without a departure, and it retires its charge at once and locks its
  // group until the push.
  logic           start;
  logic   [2:1]   op_stage;
  queue_t         op_stage_queue[2:1];
  logic   [2:1]   op_bounce;
  logic   [2:1]   op_switched;
  logic           decide_send;
  logic           decide_free;
  queue_t         op_start_queue;
  group_t         op_start_group;

  assign bounce = EVENTS && rst_n && init_done && bounce_in && state[bounce_queue] == Q_HEAP
      && !in_return[q_group[bounce_queue]] && !depart_in;
  assign bounce_group = q_group[bounce_queue];
  assign bounce_class = q_class[bounce_queue];
  assign bounce_charge = q_charge[bounce_queue];

  assign start = rst_n && admit_in && !bounce && state[admit_queue] == Q_IDLE;
  assign op_start_queue = bounce ? bounce_queue : admit_queue;
  assign op_start_group = bounce ? bounce_group : admit_group;
  assign op_read = start || bounce;
  assign op_read_list = bounce ? {bounce_group, bounce_class} : {admit_group, admit_class};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_stage <= '0;
    end else begin
      op_stage <= {op_stage[1], op_read};
    end
    op_stage_queue[1] <= op_start_queue;
    op_stage_queue[2] <= op_stage_queue[1];
    op_bounce[1]      <= bounce;
    op_bounce[2]      <= op_bounce[1];
    op_switched[1]    <= apply && apply_group == op_start_group;
    op_switched[2]    <= op_switched[1] || (apply && apply_group == q_group[op_stage_queue[1]]);
  end

  always_comb begin
    locked = '0;
    if (bounce) begin
      locked[bounce_group] = 1'b1;
    end
    for (int s = 1; s <= 2; s++) begin
      if (op_stage[s] && op_bounce[s]) begin
        locked[q_group[op_stage_queue[s]]] = 1'b1;
      end
    end
  end

  assign op_queue = op_stage_queue[2];
  assign op_group = q_group[op_queue];
  assign op_class = q_class[op_queue];
  assign op_push = op_bounce[2];
  assign decide_send = op_stage[2] && !op_push && init_done && enabled[op_group]
      && !pending[op_group] && !op_switched[2] && !q_park[op_queue] && !busy[op_group]
      && !nonempty[op_group][op_class] && !admit_behind && !admit_counted;
  assign decide_free = op_stage[2] && !op_push && init_done && !enabled[op_group]
      && !pending[op_group] && !op_switched[2];
  assign op_valid = op_stage[2] && !decide_send && !decide_free;

  always_comb begin
    op_item = '0;
    op_item.entry.queue = op_queue;
    op_item.entry.group = op_group;
    op_item.entry.cls = op_class;
    op_item.entry.wire_len = wire_of(q_wire[op_queue]);
    op_item.charge = op_push ? q_charge[op_queue] : charge_of(q_wire[op_queue]);
  end

  assign send_valid = decide_send;
  assign send_group = op_group;
  assign send_class = op_class;
  assign send_charge = charge_of(q_wire[op_queue]);
  assign request_valid = op_valid && !pending[op_group]
      && (!live[op_group] || (q_asks[op_queue] && !op_push));
  assign request_group = op_group;
  assign admit_parked = op_valid && !op_push;
  assign admit_parked_group = op_group;
  assign admit_parked_class = op_class;

  // The charged sends of admission leave its output FIFO in order. A free
  // pop takes the oldest, and the FIFO is never left waiting two cycles in
  // a row.
  queue_t queued   [2];
  logic   [1:0] queued_count;
  logic   pop_idle;

  assign admit_pop = admit_pop_in && queued_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_count <= '0;
      pop_idle     <= 1'b0;
    end else begin
      queued_count <= queued_count + 2'(send_valid) - 2'(admit_pop);
      pop_idle     <= queued_count != '0 && !admit_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (admit_pop) begin
      queued[0] <= queued[1];
    end
    if (send_valid) begin
      queued[(queued_count == 2'd2 || (queued_count == 2'd1 && !admit_pop)) ? 1 : 0] <= op_queue;
    end
  end

  always_comb begin
    if (pop_idle && queued_count != '0) begin
      assume (admit_pop_in);
    end
  end

  // SCHEDULER PORT
  // The port takes an offered head after at most PORT_GAP refusals in a row.
  logic [GAP_W-1:0] port_wait;

  assign out_ready = port_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !out_valid || out_ready) begin
      port_wait <= '0;
    end else begin
      port_wait <= port_wait + 1'b1;
    end
  end

  always_comb begin
    if (PORT_GAP != 0 && out_valid && port_wait >= GAP_W'(PORT_GAP)) begin
      assume (port_ready);
    end
  end

  // DEPARTURES
  // An entry in a heap departs at any time with a group state update that
  // retires the charge it carries. The new E_g never lies behind an E_g
  // that is still ahead of now, because E_g only grows. The retire port
  // takes a departure or a bounce.
  assign depart = depart_in && state[depart_queue] == Q_HEAP;
  assign depart_group = q_group[depart_queue];
  assign depart_class = q_class[depart_queue];
  assign depart_charge = q_charge[depart_queue];

  assign retire = depart || bounce;
  assign retire_group = depart ? depart_group : bounce_group;
  assign retire_class = depart ? depart_class : bounce_class;
  assign retire_charge = depart ? depart_charge : bounce_charge;

  always_comb begin
    case (depart_far)
      2'd0: depart_eligible = now - 2 * STEP;
      2'd1: depart_eligible = now + STEP;
      2'd2: depart_eligible = now + LEAD + STEP;
      default: depart_eligible = now + 3 * LEAD;
    endcase
  end

  always_comb begin
    if (depart && !full_state[depart_group]
        && (eg_state[depart_group] - now) < AHEAD_WINDOW) begin
      assume ((depart_eligible - eg_state[depart_group]) < AHEAD_WINDOW);
    end
  end

  // TIMER WHEEL
  // The wheel is cut out of the timers by the task script. Its insert ready
  // is never low two cycles in a row, and it releases an armed timer only
  // once its fine slot ends within now + R, and at the latest TIMER_BOUND
  // cycles after that.
  logic   timer_ins;
  group_t timer_ins_group;
  time_t  timer_ins_eligible;
  logic   timer_ready_last;
  logic   [NUM_GROUPS-1:0] timer_set;
  time_t  timer_eligible[NUM_GROUPS];
  logic   [TIMER_W-1:0] timer_wait[NUM_GROUPS];
  logic   [NUM_GROUPS-1:0] timer_due;

  assign timer_ins = u_timer.timer_in.valid && u_timer.timer_in.ready;
  assign timer_ins_group = group_t'(u_timer.timer_in.data.queue);
  assign timer_ins_eligible = u_timer.timer_in.data.eligible;

  always_ff @(posedge clk) begin
    timer_ready_last <= u_timer.timer_in.ready;
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_timer_due
    assign timer_due[g] = timer_set[g]
        && (now + LEAD - slot_end(timer_eligible[g])) < AHEAD_WINDOW;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_set <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        timer_wait[g] <= '0;
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (timer_due[g] && timer_wait[g] != '1) begin
          timer_wait[g] <= timer_wait[g] + 1'b1;
        end
      end
      if (fire_valid) begin
        timer_set[fire_group]  <= 1'b0;
        timer_wait[fire_group] <= '0;
      end
      if (timer_ins) begin
        timer_set[timer_ins_group]  <= 1'b1;
        timer_wait[timer_ins_group] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (timer_ins) begin
      timer_eligible[timer_ins_group] <= timer_ins_eligible;
    end
  end

  always_comb begin
    if (started && !timer_ready_last) begin
      assume (u_timer.timer_in.ready);
    end
    if (!rst_n) begin
      assume (!fire_valid);
    end
    if (fire_valid) begin
      assume (timer_due[fire_group]);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (TIMER_BOUND != 0 && timer_wait[g] >= TIMER_W'(TIMER_BOUND)) begin
        assume (fire_valid && timer_wait[fire_group] >= TIMER_W'(TIMER_BOUND));
      end
      if (TIMER_BOUND != 0 && timer_wait[g] > TIMER_W'(TIMER_BOUND)) begin
        assume (fire_valid && fire_group == group_t'(g));
      end
    end
  end

  // LIST EVENTS
  logic   park;
  queue_t park_queue;
  list_t  park_list;
  logic   unpark;
  queue_t unpark_queue;
  list_t  unpark_list;
  logic   emit;
  queue_t emit_queue;

  assign park = u_park.admit_go;
  assign park_queue = u_park.admit_op_queue;
  assign park_list = u_park.admit_list_5;
  assign unpark = u_park.return_go;
  assign unpark_queue = u_park.return_head_5;
  assign unpark_list = u_park.return_list_5;
  assign emit = out_valid && out_ready;
  assign emit_queue = out_data.entry.queue;

  // QUEUE STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        state[q] <= Q_IDLE;
      end
    end else begin
      if (start) begin
        state[admit_queue] <= Q_ADMIT;
      end
      if (bounce) begin
        state[bounce_queue] <= Q_BOUNCE;
      end
      if (send_valid) begin
        state[op_queue] <= Q_QUEUED;
      end
      if (decide_free) begin
        state[op_queue] <= Q_HEAP;
      end
      if (op_valid) begin
        state[op_queue] <= Q_PARKED;
      end
      if (admit_pop) begin
        state[queued[0]] <= Q_HEAP;
      end
      if (unpark) begin
        state[unpark_queue] <= Q_RETURN;
      end
      if (emit) begin
        state[emit_queue] <= Q_HEAP;
      end
      if (depart) begin
        state[depart_queue] <= Q_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      q_group[admit_queue] <= admit_group;
      q_class[admit_queue] <= admit_class;
      q_wire[admit_queue]  <= admit_wire;
      q_park[admit_queue]  <= admit_park;
      q_asks[admit_queue]  <= admit_asks;
    end
    if (send_valid) begin
      q_charge[op_queue] <= send_charge;
    end
    if (decide_free) begin
      q_charge[op_queue] <= '0;
    end
    if (emit) begin
      q_charge[emit_queue] <= out_data.charge;
    end
    if (unpark) begin
      q_return[unpark_queue] <= enabled[q_group[unpark_queue]] ? charge_of(q_wire[unpark_queue])
          : '0;
    end
  end

  // CHARGE SHADOW
  // added: the charges of the send decisions, from the two broadcasts.
  // retired: departures and bounces, with the charge the entry carried.
  owed_t added  [NUM_GROUPS][NUM_CLASSES];
  owed_t retired[NUM_GROUPS][NUM_CLASSES];

  function automatic owed_t hit(logic valid, group_t g, class_t c, group_t eg, class_t ec,
                                charge_t charge);
    return (valid && g == eg && c == ec) ? owed_t'(charge) : '0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          added[g][c]   <= '0;
          retired[g][c] <= '0;
        end
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          added[g][c] <= added[g][c]
              + hit(send_valid, send_group, send_class, group_t'(g), class_t'(c), send_charge)
              + hit(sent_valid, sent_group, sent_class, group_t'(g), class_t'(c), sent_charge);
          retired[g][c] <= retired[g][c]
              + hit(retire, retire_group, retire_class, group_t'(g), class_t'(c), retire_charge);
        end
      end
    end
  end

  function automatic owed_t base_of(group_t g, time_t at);
    time_t offset;
    offset = eg_state[g] - at;
    return (full_state[g] || offset >= AHEAD_WINDOW) ? '0 : owed_t'(offset);
  endfunction

  // LISTS
  // Each list is a run of stamps from its head to its tail. An append takes
  // the tail stamp, a push the stamp below the head, and a removal must take
  // the head of the list of its own group and class.
  logic [NUM_QUEUES-1:0] parked;
  stamp_t                q_stamp   [NUM_QUEUES];
  stamp_t                head_stamp[NUM_LISTS];
  stamp_t                tail_stamp[NUM_LISTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked <= '0;
      for (int l = 0; l < NUM_LISTS; l++) begin
        head_stamp[l] <= '0;
        tail_stamp[l] <= '0;
      end
    end else begin
      if (unpark) begin
        parked[unpark_queue] <= 1'b0;
        head_stamp[unpark_list] <= head_stamp[unpark_list] + 1'b1;
      end
      if (park && op_push) begin
        parked[park_queue] <= 1'b1;
        head_stamp[park_list] <= head_stamp[park_list] - 1'b1;
        q_stamp[park_queue] <= head_stamp[park_list] - 1'b1;
      end else if (park) begin
        parked[park_queue] <= 1'b1;
        tail_stamp[park_list] <= tail_stamp[park_list] + 1'b1;
        q_stamp[park_queue] <= tail_stamp[park_list];
      end
    end
  end

  always_comb begin
    if (CHECK[0] && rst_n && park) begin
      ap_park_once : assert (!parked[park_queue]);
      ap_park_list : assert (park_list == {q_group[park_queue], q_class[park_queue]});
      ap_park_push : assert (u_park.admit_op_push == (state[park_queue] == Q_BOUNCE));
      ap_push_alone : assert (!(op_push && unpark && park_list == unpark_list));
    end
    if (CHECK[0] && rst_n && unpark) begin
      ap_unpark_parked : assert (parked[unpark_queue] && state[unpark_queue] == Q_PARKED);
      ap_unpark_list : assert (unpark_list == {q_group[unpark_queue], q_class[unpark_queue]});
      ap_unpark_head : assert (q_stamp[unpark_queue] == head_stamp[unpark_list]);
    end
    if (CHECK[0] && rst_n && emit) begin
      ap_emit_returned : assert (state[emit_queue] == Q_RETURN
          && out_data.entry.group == q_group[emit_queue]
          && out_data.entry.cls == q_class[emit_queue]
          && out_data.charge == q_return[emit_queue]);
    end
  end

  // PROJECTION AT EVERY RETURN SEND
  // A pass takes E_g, the full flag and the retired charges as they stood at
  // the end of the cycle before its take, with now of the cycle after it,
  // and every send decided before its decision. A walk step keeps the
  // reading of its pass, or of the refresh it took in stage 4.
  typedef struct packed {
    group_t group;
    owed_t  base;
    owed_t  [NUM_CLASSES-1:0] retired;
  } snapshot_t;

  function automatic snapshot_t snapshot_of(group_t g, time_t at);
    snapshot_t s;
    s.group = g;
    s.base = base_of(g, at);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      s.retired[c] = retired[g][c];
    end
    return s;
  endfunction

  snapshot_t return_snap[NUM_GROUPS];
  logic [2:0] paused_age;
  logic [NUM_CLASSES-1:0] paused_last;
  logic paused_steady;

  snapshot_t refresh_snap[1:4];  // refresh readings, by cycles since the take

  always_ff @(posedge clk) begin
    refresh_snap[1] <= snapshot_of(u_return.take_group, now + STEP);
    for (int s = 2; s <= 4; s++) begin
      refresh_snap[s] <= refresh_snap[s-1];
    end
    if (u_return.pass_take) begin
      return_snap[u_return.take_group] <= snapshot_of(u_return.take_group, now + STEP);
    end
    if (u_return.adopt_4) begin
      return_snap[u_return.pass_4.group] <= refresh_snap[4];
    end
  end

  always_comb begin
    if ((CHECK[1] || CHECK[3]) && rst_n && u_return.adopt_4) begin
      ap_adopt_group : assert (refresh_snap[4].group == u_return.pass_4.group);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused_age <= '0;
    end else if (paused_last != paused) begin
      paused_age <= '0;
    end else if (paused_age != 3'd6) begin
      paused_age <= paused_age + 1'b1;
    end
    paused_last <= paused;
  end

  assign paused_steady = paused_age == 3'd6 && paused_last == paused;

  function automatic total_t projection(snapshot_t s, class_t cls);
    total_t total;
    total = total_t'(s.base);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_t'(c) <= cls && !paused[c]) begin
        total = total + total_t'(added[s.group][c]) - total_t'(s.retired[c])
            + total_t'(hit(sent_valid, sent_group, sent_class, s.group, class_t'(c), sent_charge))
            + total_t'(hit(send_valid, send_group, send_class, s.group, class_t'(c),
                           send_charge));
      end
    end
    return total;
  endfunction

  logic   return_decide;
  group_t return_decide_group;
  class_t return_decide_class;

  assign return_decide = u_return.send_5 && !u_return.pass_5.drain;
  assign return_decide_group = u_return.pass_5.group;
  assign return_decide_class = u_return.pass_5.cls;

  always_comb begin
    if (CHECK[1] && rst_n && paused_steady && return_decide) begin
      ap_return_within : assert (
          projection(return_snap[return_decide_group], return_decide_class) <= total_t'(LEAD));
    end
  end

  // CHARGES AT THE RETURN READER
  // The reader shows in cycle r + 1 the sums of the group read in cycle r,
  // with every send and retire taken up to cycle r - 1. Every send decision
  // of a pass or a walk step takes the projection total that the harness
  // forms from its own sums, as the projection property reads them, so each
  // send counted from the read through stage 4, the admission send of stage
  // 4 and the refresh of a walk are checked exactly, not only against R.
  logic   read_valid_1;
  owed_t  read_owed_1[NUM_CLASSES];
  logic   [SUM_W-1:0] reader_owed[NUM_CLASSES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_1 <= 1'b0;
    end else begin
      read_valid_1 <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      read_owed_1[c] <= added[read_group][c] - retired[read_group][c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reader_owed[c] = read_added_admit[c] + read_added_return[c] - read_retired[c];
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_reader
    always_comb begin
      if (CHECK[3] && rst_n && read_valid_1) begin
        ap_reader_sum : assert (OWED_W'(reader_owed[c]) == read_owed_1[c]);
      end
    end
  end

  always_comb begin
    if (CHECK[3] && rst_n && paused_steady && return_decide) begin
      ap_return_total : assert (total_t'(u_return.total_5)
          == projection(return_snap[return_decide_group], return_decide_class));
    end
  end

  // RETURN PASS
  // While a group has a parked entry in an unpaused class whose projection
  // lies within R, a pass of the group starts within PASS_BASE counted
  // cycles plus PASS_PER_PASS for every pass of another group taken in that
  // time. A cycle is not counted when the port leaves an offered entry of
  // either FIFO waiting, when the group's timer has come due and is still
  // in the wheel, or when a bounce of the group is on its way to its list.
  logic [WAIT_W-1:0]     pass_wait  [NUM_GROUPS];
  logic [WAIT_W-1:0]     pass_others[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] openable;
  logic                  port_idle;

  assign port_idle = (out_valid && !out_ready) || (queued_count != '0 && !admit_pop);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      openable[g] = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (enabled[g] && !pending[g] && head_stamp[g*NUM_CLASSES+c] != tail_stamp[g*NUM_CLASSES+c] && !paused[c]
            && projection(snapshot_of(group_t'(g), now), class_t'(c)) <= total_t'(LEAD)) begin
          openable[g] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        pass_wait[g]   <= '0;
        pass_others[g] <= '0;
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!openable[g] || (u_return.pass_take && u_return.take_group == group_t'(g))) begin
          pass_wait[g]   <= '0;
          pass_others[g] <= '0;
        end else begin
          if (!port_idle && !timer_due[g] && !locked[g] && pass_wait[g] != '1) begin
            pass_wait[g] <= pass_wait[g] + 1'b1;
          end
          if (u_return.pass_take && pass_others[g] != '1) begin
            pass_others[g] <= pass_others[g] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_pass
    always_comb begin
      if (CHECK[2] && rst_n) begin
        ap_pass_started : assert (32'(pass_wait[g])
            <= PASS_BASE + PASS_PER_PASS * 32'(pass_others[g]));
      end
    end
  end

endmodule

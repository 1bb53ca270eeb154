// Formal harness for the group limiter at the CBTM_FORMAL size with two classes.
module cbtm_group_formal
  import cbtm_pkg::*;
#(
    parameter bit [3:0] CHECK = 4'b1111,  // charges, list order, projection, return pass
    parameter bit ENABLED = 1'b0,  // groups start enabled at 20.25 ticks per byte
    parameter int PASS_BASE = 9,  // counted cycles from a group coming within R to a return pass
    parameter int PASS_PER_PASS = 2,  // added for every pass of another group in that time
    parameter int TIMER_BOUND = 2  // cycles from a timer's slot end within R to its release
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   direct_in,
    input queue_t                 direct_queue,
    input group_t                 direct_group,
    input class_t                 direct_class,
    input logic             [1:0] direct_wire,
    input logic             [1:0] direct_due,
    input logic                   released_in,
    input queue_t                 released_queue,
    input group_t                 released_group,
    input class_t                 released_class,
    input logic             [1:0] released_wire,
    input logic             [1:0] released_due,
    input logic                   pick_in,
    input queue_t                 pick_queue,
    input logic                   depart_in,
    input queue_t                 depart_queue,
    input logic             [1:0] depart_far,     // new E_g from now
    input logic                   back_in,
    input queue_t                 back_queue,
    input logic                   back_bounce,
    input logic                   sched_ready,
    input logic                   commit_in,
    input group_t                 commit_group,
    input logic                   commit_enable,
    input logic             [1:0] commit_rate,
    input logic                   commit_burst,
    input logic                   status_in,
    input group_t                 status_group,
    input logic [NUM_CLASSES-1:0] paused
);

  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);
  localparam time_t START_TIME = -TIME_W'(10 * TICKS_PER_CYCLE);
  localparam time_t LEAD = TIME_W'(4 * TICKS_PER_CYCLE);
  localparam int SUM_W = CHARGE_W + QUEUE_W;
  localparam int OWED_W = 46;
  localparam int STAMP_W = 4;
  localparam int LIST_W = GROUP_W + CLASS_W;
  localparam int NUM_LISTS = NUM_GROUPS * NUM_CLASSES;
  localparam int WAIT_W = 6;
  localparam int TIMER_W = $clog2(TIMER_BOUND + 2);
  localparam int POINT_W = TIME_W - WHEEL_SLOT_SHIFT;

  typedef logic [OWED_W-1:0] owed_t;
  typedef logic signed [OWED_W:0] total_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [LIST_W-1:0] list_t;

  typedef enum logic [2:0] {
    Q_IDLE,
    Q_INSIDE,    // new or bounced, in the limiter
    Q_REHEAP,    // a paused pick on its way back to its heap
    Q_HEAP,
    Q_DISPATCH
  } queue_state_e;

  function automatic len_t wire_of(logic [1:0] sel);
    case (sel)
      2'd0: return len_t'(64);
      2'd1: return len_t'(333);
      2'd2: return len_t'(1024);
      default: return len_t'(1518);
    endcase
  endfunction

  function automatic time_t slot_end(time_t eligible);
    return {POINT_W'(eligible[TIME_W-1:WHEEL_SLOT_SHIFT] + 1'b1), WHEEL_SLOT_SHIFT'(0)};
  endfunction

  // DUT
  cbtm_entry_if direct ();
  cbtm_entry_if released ();
  cbtm_return_if returned ();
  cbtm_calc_if activation ();
  cbtm_sched_entry_if to_sched ();
  cbtm_group_if grp ();
  cbtm_cfg_if cfg ();
  cbtm_time_if tm ();

  cbtm_group #(
      .INIT_ENABLE (ENABLED),
      .INIT_SUSTAIN(ENABLED ? INTERVAL_W'(40'h14_4000) : '0)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .direct    (direct),
      .released  (released),
      .returned  (returned),
      .activation(activation),
      .to_sched  (to_sched),
      .grp       (grp),
      .cfg       (cfg),
      .tm        (tm)
  );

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

  assign tm.now = now;
  assign tm.class_paused = paused;
  assign tm.stop = 1'b0;

  always_comb begin
    cfg.global_cfg = '0;
    cfg.global_cfg.release_lead = LEAD_W'(LEAD);
  end
  assign cfg.sys_ready = cfg.group_init_done;

  // The early lane is not driven, so every entry takes the merge.
  assign activation.op_valid = 1'b0;
  assign activation.op = '0;
  assign activation.res_valid = 1'b0;
  assign activation.res = '0;

  // GROUP COMMITS
  interval_t          rate_sustain;
  logic [LIMIT_W-1:0] rate_limit;
  time_t              rate_tau;

  always_comb begin
    case (commit_rate)
      2'd0: begin
        rate_sustain = INTERVAL_W'(40'h08_0000);  // 8.0 ticks per byte
        rate_limit   = LIMIT_W'(4_728_832);
        rate_tau     = TIME_W'(12_000);
      end
      2'd1: begin
        rate_sustain = INTERVAL_W'(40'h14_4000);  // 20.25
        rate_limit   = LIMIT_W'(11_969_856);
        rate_tau     = TIME_W'(30_375);
      end
      2'd2: begin
        rate_sustain = INTERVAL_W'(40'h40_0000);  // 64.0
        rate_limit   = LIMIT_W'(37_830_656);
        rate_tau     = TIME_W'(96_000);
      end
      default: begin
        rate_sustain = INTERVAL_W'(40'h12C_8000);  // 300.5
        rate_limit   = LIMIT_W'(177_626_752);
        rate_tau     = TIME_W'(450_750);
      end
    endcase
  end

  always_comb begin
    cfg.group_commit = '0;
    cfg.group_commit.group = commit_group;
    cfg.group_commit.cfg.enable = commit_enable;
    cfg.group_commit.cfg.sustain = rate_sustain;
    cfg.group_commit.cfg.peak = rate_sustain;
    cfg.group_commit.cfg.burst = commit_burst ? BURST_W'(1500) : '0;
    cfg.group_commit.derived.tau = commit_burst ? TAU_W'(rate_tau) : '0;
    cfg.group_commit.derived.debt_limit = rate_limit;
  end

  assign cfg.group_commit_valid = commit_in && cfg.group_commit_ready;
  assign cfg.group_status_req = status_in;
  assign cfg.group_status_group = status_group;

  // QUEUE SHADOW
  // Every queue has at most one entry, which the harness follows from its
  // offer through the limiter, the heap and dispatch.
  queue_state_e                   state    [NUM_QUEUES];
  group_t                         q_group  [NUM_QUEUES];
  class_t                         q_class  [NUM_QUEUES];
  logic         [1:0]             q_wire   [NUM_QUEUES];
  logic         [1:0]             q_due    [NUM_QUEUES];
  sched_entry_t                   q_item   [NUM_QUEUES];  // as sent to its heap
  logic         [1:0]             q_age    [NUM_QUEUES];  // cycles since the pick
  logic                           q_pending[NUM_QUEUES];  // a commit of the group was pending at the pick
  logic         [NUM_QUEUES-1:0]  q_bounced;  // charge not yet retired
  logic         [NUM_QUEUES-1:0]  q_pushing;  // bounced and not yet pushed

  function automatic entry_t entry_of(queue_t q, group_t g, class_t c, logic [1:0] wire_sel,
                                      logic [1:0] due);
    entry_t e;
    e = '0;
    e.queue = q;
    e.group = g;
    e.cls = c;
    e.wire_len = wire_of(wire_sel);
    e.due = time_t'(due) * STEP;
    return e;
  endfunction

  // OFFERS
  // An offer is held until taken. A queue is offered only while it has no
  // entry anywhere.
  logic   direct_valid;
  entry_t direct_data;
  logic   released_valid;
  entry_t released_data;
  logic   direct_take;
  logic   released_take;
  logic   direct_load;
  logic   released_load;
  logic   [NUM_QUEUES-1:0] on_port;

  assign direct_take = direct.valid && direct.ready;
  assign released_take = released.valid && released.ready;

  always_comb begin
    on_port = '0;
    if (direct_valid) begin
      on_port[direct_data.queue] = 1'b1;
    end
    if (released_valid) begin
      on_port[released_data.queue] = 1'b1;
    end
  end

  assign direct_load = (!direct_valid || direct_take) && direct_in
      && state[direct_queue] == Q_IDLE && !on_port[direct_queue];
  assign released_load = (!released_valid || released_take) && released_in
      && state[released_queue] == Q_IDLE && !on_port[released_queue]
      && !(direct_load && direct_queue == released_queue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_valid   <= 1'b0;
      released_valid <= 1'b0;
    end else begin
      if (direct_load) begin
        direct_valid <= 1'b1;
      end else if (direct_take) begin
        direct_valid <= 1'b0;
      end
      if (released_load) begin
        released_valid <= 1'b1;
      end else if (released_take) begin
        released_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (direct_load) begin
      direct_data <= entry_of(direct_queue, direct_group, direct_class, direct_wire, direct_due);
    end
    if (released_load) begin
      released_data <= entry_of(released_queue, released_group, released_class, released_wire,
                                released_due);
    end
  end

  assign direct.valid = direct_valid;
  assign direct.data = direct_data;
  assign released.valid = released_valid;
  assign released.data = released_data;

  // SCHEDULER PORT
  // The heap insert port is never low two cycles in a row.
  logic sched_ready_last;

  always_ff @(posedge clk) begin
    sched_ready_last <= sched_ready;
  end

  always_comb begin
    if (started && !sched_ready_last) begin
      assume (sched_ready);
    end
  end

  assign to_sched.ready = sched_ready;

  logic         emit;
  queue_t       emit_queue;
  sched_entry_t emit_item;
  logic         emit_fresh;

  assign emit = to_sched.valid && to_sched.ready;
  assign emit_item = to_sched.data;
  assign emit_queue = emit_item.entry.queue;
  assign emit_fresh = state[emit_queue] == Q_INSIDE;

  // DISPATCH
  // A pick takes an entry from its heap with a group lookup. From the third
  // cycle after its pick, dispatch departs it with a group state update or
  // gives it back, to its heap or as a bounce to its parked list.
  logic   pick;
  logic   depart;
  logic   back_valid;
  return_t back_data;
  logic   back_take;
  logic   back_load;
  queue_t back_held;

  assign pick = pick_in && state[pick_queue] == Q_HEAP;
  assign grp.check_valid = pick;
  assign grp.check_group = q_group[pick_queue];
  assign grp.check_wire = wire_of(q_wire[pick_queue]);

  assign back_take = returned.valid && returned.ready;
  assign back_held = back_data.item.entry.queue;
  assign depart = depart_in && state[depart_queue] == Q_DISPATCH && q_age[depart_queue] == 2'd2
      && !(back_valid && back_held == depart_queue);
  assign back_load = (!back_valid || back_take) && back_in && state[back_queue] == Q_DISPATCH
      && q_age[back_queue] == 2'd2 && !(back_valid && back_held == back_queue)
      && !(depart && depart_queue == back_queue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_valid <= 1'b0;
    end else if (back_load) begin
      back_valid <= 1'b1;
    end else if (back_take) begin
      back_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (back_load) begin
      back_data <= '{
          item: q_item[back_queue],
          bounce: back_bounce,
          pending: q_pending[back_queue],
          group_eligible: now
      };
    end
  end

  assign returned.valid = back_valid;
  assign returned.data = back_data;

  // The new E_g of a departure never lies behind an old one that is still
  // ahead of now, because E_g only grows. A full group has no stored E_g.
  time_t eg_shadow [NUM_GROUPS];
  logic  full_shadow[NUM_GROUPS];
  time_t depart_eligible;

  always_comb begin
    case (depart_far)
      2'd0: depart_eligible = now - 2 * STEP;
      2'd1: depart_eligible = now + STEP;
      2'd2: depart_eligible = now + LEAD + STEP;
      default: depart_eligible = now + 3 * LEAD;
    endcase
  end
  assign grp.upd_valid = depart;
  assign grp.upd_group = q_group[depart_queue];
  assign grp.upd_class = q_class[depart_queue];
  assign grp.upd_charge = q_item[depart_queue].charge;
  assign grp.upd_pending = q_pending[depart_queue];
  assign grp.upd_eligible = depart_eligible;
  assign grp.upd_s_point = {depart_eligible, FRAC_W'(0)};

  always_comb begin
    if (depart && !full_shadow[q_group[depart_queue]]
        && (eg_shadow[q_group[depart_queue]] - now) < AHEAD_WINDOW) begin
      assume ((depart_eligible - eg_shadow[q_group[depart_queue]]) < AHEAD_WINDOW);
    end
  end

  // TIMER WHEEL
  // The wheel is cut out of the limiter by the task script. Its insert ready
  // is never low two cycles in a row, and it releases an armed timer only
  // once its fine slot ends within now + R, and at the latest TIMER_BOUND
  // cycles after that.
  logic   timer_ins;
  group_t timer_ins_group;
  time_t  timer_ins_eligible;
  logic   timer_ready_last;
  logic   timer_fire;
  group_t timer_fire_group;
  logic   [NUM_GROUPS-1:0] timer_set;
  time_t  timer_eligible[NUM_GROUPS];
  logic   [TIMER_W-1:0] timer_wait[NUM_GROUPS];
  logic   [NUM_GROUPS-1:0] timer_due;

  assign timer_ins = u_dut.u_timer.timer_in.valid && u_dut.u_timer.timer_in.ready;
  assign timer_ins_group = group_t'(u_dut.u_timer.timer_in.data.queue);
  assign timer_ins_eligible = u_dut.u_timer.timer_in.data.eligible;
  assign timer_fire = u_dut.u_timer.timer_out.valid;
  assign timer_fire_group = group_t'(u_dut.u_timer.timer_out.data.queue);

  always_ff @(posedge clk) begin
    timer_ready_last <= u_dut.u_timer.timer_in.ready;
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
      if (timer_fire) begin
        timer_set[timer_fire_group] <= 1'b0;
        timer_wait[timer_fire_group] <= '0;
      end
      if (timer_ins) begin
        timer_set[timer_ins_group] <= 1'b1;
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
      assume (u_dut.u_timer.timer_in.ready);
    end
    if (!rst_n) begin
      assume (!timer_fire);
    end
    if (timer_fire) begin
      assume (timer_due[timer_fire_group]);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (timer_wait[g] >= TIMER_W'(TIMER_BOUND)) begin
        assume (timer_fire && timer_wait[timer_fire_group] >= TIMER_W'(TIMER_BOUND));
      end
      if (timer_wait[g] > TIMER_W'(TIMER_BOUND)) begin
        assume (timer_fire && timer_fire_group == group_t'(g));
      end
    end
  end

  // Selectors of the offers, kept for the shadow
  logic [1:0] direct_wire_sel;
  logic [1:0] direct_due_sel;
  logic [1:0] released_wire_sel;
  logic [1:0] released_due_sel;

  always_ff @(posedge clk) begin
    if (direct_load) begin
      direct_wire_sel <= direct_wire;
      direct_due_sel  <= direct_due;
    end
    if (released_load) begin
      released_wire_sel <= released_wire;
      released_due_sel  <= released_due;
    end
  end

  // BOUNCE RETIRE
  // The limiter retires a bounced charge when its retire register gets a
  // cycle without a departure update. The amount comes from the shadow.
  logic   bounce_retire;
  queue_t bounce_queue;

  assign bounce_retire = u_dut.u_admit.retire_valid && !grp.upd_valid;

  always_comb begin
    bounce_queue = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q_bounced[q]) begin
        bounce_queue = queue_t'(q);
      end
    end
  end

  // LIST EVENTS
  logic                  park;
  logic                  park_push;
  queue_t                park_queue;
  list_t                 park_list;
  logic                  unpark;
  queue_t                unpark_queue;
  list_t                 unpark_list;

  assign park = u_dut.u_park.admit_go;
  assign park_push = u_dut.u_park.admit_op_push;
  assign park_queue = u_dut.u_park.admit_op_queue;
  assign park_list = u_dut.u_park.admit_list_5;
  assign unpark = u_dut.u_park.return_go;
  assign unpark_queue = u_dut.u_park.return_head_5;
  assign unpark_list = u_dut.u_park.return_list_5;

  // QUEUE STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        state[q] <= Q_IDLE;
      end
      q_bounced <= '0;
      q_pushing <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (q_age[q] != 2'd2) begin
          q_age[q] <= q_age[q] + 1'b1;
        end
      end
      if (direct_take) begin
        state[direct_data.queue] <= Q_INSIDE;
      end
      if (released_take) begin
        state[released_data.queue] <= Q_INSIDE;
      end
      if (emit) begin
        state[emit_queue] <= Q_HEAP;
      end
      if (pick) begin
        state[pick_queue] <= Q_DISPATCH;
        q_age[pick_queue] <= '0;
        q_pending[pick_queue] <= u_dut.pending[grp.check_group];
      end
      if (depart) begin
        state[depart_queue] <= Q_IDLE;
      end
      if (back_take) begin
        state[back_held] <= back_data.bounce ? Q_INSIDE : Q_REHEAP;
        q_bounced[back_held] <= back_data.bounce;
        q_pushing[back_held] <= back_data.bounce;
      end
      if (park && park_push) begin
        q_pushing[park_queue] <= 1'b0;
      end
      if (bounce_retire) begin
        q_bounced[bounce_queue] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (direct_take) begin
      q_group[direct_data.queue] <= direct_data.group;
      q_class[direct_data.queue] <= direct_data.cls;
      q_wire[direct_data.queue]  <= direct_wire_sel;
      q_due[direct_data.queue]   <= direct_due_sel;
    end
    if (released_take) begin
      q_group[released_data.queue] <= released_data.group;
      q_class[released_data.queue] <= released_data.cls;
      q_wire[released_data.queue]  <= released_wire_sel;
      q_due[released_data.queue]   <= released_due_sel;
    end
    if (emit) begin
      q_item[emit_queue] <= emit_item;
    end
  end

  // CHARGE SHADOW
  // added: charges of the send decisions, from the two broadcasts.
  // retired: departures and bounces, with the charge the entry carried.
  // flight: decided and not yet at the scheduler port.
  logic    admit_send;
  group_t  admit_send_group;
  class_t  admit_send_class;
  charge_t admit_send_charge;
  logic    return_send;
  group_t  return_send_group;
  class_t  return_send_class;
  charge_t return_send_charge;

  assign admit_send = u_dut.admit_send_valid;
  assign admit_send_group = u_dut.admit_send_group;
  assign admit_send_class = u_dut.admit_send_class;
  assign admit_send_charge = u_dut.admit_send_charge;
  assign return_send = u_dut.return_send_valid;
  assign return_send_group = u_dut.return_send_group;
  assign return_send_class = u_dut.return_send_class;
  assign return_send_charge = u_dut.return_send_charge;

  owed_t added  [NUM_GROUPS][NUM_CLASSES];
  owed_t retired[NUM_GROUPS][NUM_CLASSES];
  owed_t flight [NUM_GROUPS][NUM_CLASSES];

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
          flight[g][c]  <= '0;
        end
      end
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          added[g][c] <= added[g][c]
              + hit(admit_send, admit_send_group, admit_send_class, group_t'(g), class_t'(c),
                    admit_send_charge)
              + hit(return_send, return_send_group, return_send_class, group_t'(g), class_t'(c),
                    return_send_charge);
          retired[g][c] <= retired[g][c]
              + hit(depart, grp.upd_group, grp.upd_class, group_t'(g), class_t'(c),
                    grp.upd_charge)
              + hit(bounce_retire, q_group[bounce_queue], q_class[bounce_queue], group_t'(g),
                    class_t'(c), q_item[bounce_queue].charge);
          flight[g][c] <= flight[g][c]
              + hit(admit_send, admit_send_group, admit_send_class, group_t'(g), class_t'(c),
                    admit_send_charge)
              + hit(return_send, return_send_group, return_send_class, group_t'(g), class_t'(c),
                    return_send_charge)
              - hit(emit && emit_fresh, emit_item.entry.group, emit_item.entry.cls, group_t'(g),
                    class_t'(c), emit_item.charge);
        end
      end
    end
  end

  // GROUP STATE SHADOW
  // E_g and the full flag as written to the state RAMs.
  always_ff @(posedge clk) begin
    if (u_dut.state_we) begin
      eg_shadow[u_dut.state_wr_group]   <= u_dut.state_wr_data.eligible;
      full_shadow[u_dut.state_wr_group] <= u_dut.state_wr_data.full;
    end
  end

  function automatic owed_t base_of(group_t g, time_t at);
    time_t offset;
    offset = eg_shadow[g] - at;
    return (full_shadow[g] || offset >= AHEAD_WINDOW) ? '0 : owed_t'(offset);
  endfunction

  // PROPERTY 1: CHARGES
  // The admission reader shows in cycle r + 1 the sums of group g read in
  // cycle r, with every add and retire taken up to cycle r - 1. The sums are
  // compared from the cycle after the init sweep.
  logic         settled;
  group_t read_group_1;
  owed_t  expect_owed_1[NUM_CLASSES];
  logic   [SUM_W-1:0] bank_owed[NUM_CLASSES];
  logic   [NUM_QUEUES-1:0] inside_of[NUM_GROUPS][NUM_CLASSES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= u_dut.init_done;
    end
  end

  always_ff @(posedge clk) begin
    read_group_1 <= u_dut.admit_rd_group;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_owed_1[c] <= added[u_dut.admit_rd_group][c] - retired[u_dut.admit_rd_group][c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      bank_owed[c] = u_dut.admit_added[c] + u_dut.admit_readded[c] - u_dut.admit_retired[c];
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          inside_of[g][c][q] = state[q] == Q_INSIDE
              && q_group[q] == group_t'(g) && q_class[q] == class_t'(c);
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_bank
    always_comb begin
      if (CHECK[0] && rst_n && settled) begin
        ap_bank_sum : assert (bank_owed[c] == SUM_W'(expect_owed_1[c]));
        ap_bank_nonnegative : assert (!bank_owed[c][SUM_W-1]);
      end
    end
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_owed
    localparam group_t G = group_t'(l / NUM_CLASSES);
    localparam class_t C = class_t'(l % NUM_CLASSES);

    always_comb begin
      if (CHECK[0] && rst_n) begin
        ap_owed_nonnegative : assert (retired[G][C] <= added[G][C]);
        ap_flight_nonnegative : assert (!flight[G][C][OWED_W-1]);
        ap_flight_settled : assert (inside_of[G][C] != '0 || flight[G][C] == '0);
      end
    end
  end

  // Every entry at the scheduler port is the one the harness offered, and a
  // paused pick comes back with its charge. Only the fields that the limiter
  // reads are compared, which keeps the rest of the payload out of the proof.
  always_comb begin
    if (CHECK[0] && rst_n && emit) begin
      ap_emit_inside : assert (state[emit_queue] == Q_INSIDE || state[emit_queue] == Q_REHEAP);
      ap_emit_entry : assert (emit_item.entry.group == q_group[emit_queue]
          && emit_item.entry.cls == q_class[emit_queue]
          && emit_item.entry.wire_len == wire_of(q_wire[emit_queue]));
      if (state[emit_queue] == Q_REHEAP) begin
        ap_emit_reheap : assert (emit_item.charge == q_item[emit_queue].charge);
      end
    end
    if (CHECK[0] && rst_n && bounce_retire) begin
      ap_bounce_retire : assert (q_bounced != '0
          && u_dut.bounce_retire_group == q_group[bounce_queue]
          && u_dut.bounce_retire_class == q_class[bounce_queue]
          && u_dut.bounce_retire_charge == q_item[bounce_queue].charge);
    end
  end

  // PROPERTY 2: LIST ORDER
  // Each list is a run of stamps from its head to its tail. An append takes
  // the tail stamp and a bounce push the one below the head, and a removal
  // must take the head.
  logic [NUM_QUEUES-1:0] parked;
  stamp_t                q_stamp  [NUM_QUEUES];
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
      if (park) begin
        parked[park_queue] <= 1'b1;
        if (park_push) begin
          head_stamp[park_list] <= head_stamp[park_list] - 1'b1;
          q_stamp[park_queue] <= head_stamp[park_list] - 1'b1;
        end else begin
          tail_stamp[park_list] <= tail_stamp[park_list] + 1'b1;
          q_stamp[park_queue] <= tail_stamp[park_list];
        end
      end
    end
  end

  always_comb begin
    if (CHECK[1] && rst_n && park) begin
      ap_park_once : assert (!parked[park_queue]);
      ap_park_inside : assert (state[park_queue] == Q_INSIDE);
      ap_park_list : assert (park_list == {q_group[park_queue], q_class[park_queue]});
      ap_park_push : assert (park_push == q_pushing[park_queue]);
    end
    if (CHECK[1] && rst_n && unpark) begin
      ap_unpark_parked : assert (parked[unpark_queue]);
      ap_unpark_list : assert (unpark_list == {q_group[unpark_queue], q_class[unpark_queue]});
      ap_unpark_head : assert (q_stamp[unpark_queue] == head_stamp[unpark_list]);
      ap_unpark_no_push : assert (!(park && park_push && park_list == unpark_list));
    end
    if (CHECK[1] && rst_n && emit) begin
      ap_emit_unparked : assert (!parked[emit_queue]);
    end
  end

  // PROPERTY 3: PROJECTION AT EVERY CHARGED SEND
  // A decision takes E_g, the full flag and the retired charges as they
  // stood at the end of the cycle before its read, with now of the cycle
  // after the read, and every send decided before it. Admission reads five
  // cycles before its decision, and a return pass at its take, which a walk
  // step keeps.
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

  snapshot_t admit_snap[1:5];
  snapshot_t return_snap[NUM_GROUPS];
  snapshot_t refresh_snap[1:4];  // refresh readings, by cycles since the take
  logic [2:0] paused_age;
  logic [NUM_CLASSES-1:0] paused_last;
  logic paused_steady;

  always_ff @(posedge clk) begin
    admit_snap[1] <= snapshot_of(u_dut.admit_rd_group, now + STEP);
    for (int s = 2; s <= 5; s++) begin
      admit_snap[s] <= admit_snap[s-1];
    end
    refresh_snap[1] <= snapshot_of(u_dut.u_return.take_group, now + STEP);
    for (int s = 2; s <= 4; s++) begin
      refresh_snap[s] <= refresh_snap[s-1];
    end
    if (u_dut.u_return.pass_take) begin
      return_snap[u_dut.u_return.take_group] <= snapshot_of(u_dut.u_return.take_group, now + STEP);
    end
    if (u_dut.u_return.adopt_4) begin
      return_snap[u_dut.u_return.pass_4.group] <= refresh_snap[4];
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

  function automatic total_t projection(snapshot_t s, class_t cls, logic with_admit);
    total_t total;
    total = total_t'(s.base);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_t'(c) <= cls && !paused[c]) begin
        total = total + total_t'(added[s.group][c]) - total_t'(s.retired[c])
            + total_t'(hit(return_send, return_send_group, return_send_class, s.group,
                           class_t'(c), return_send_charge));
        if (with_admit) begin
          total = total + total_t'(hit(admit_send, admit_send_group, admit_send_class, s.group,
                                       class_t'(c), admit_send_charge));
        end
      end
    end
    return total;
  endfunction

  logic   return_decide;
  group_t return_decide_group;
  class_t return_decide_class;

  assign return_decide = u_dut.u_return.send_5 && !u_dut.u_return.pass_5.drain;
  assign return_decide_group = u_dut.u_return.pass_5.group;
  assign return_decide_class = u_dut.u_return.pass_5.cls;

  always_comb begin
    if (CHECK[2] && rst_n && paused_steady && admit_send) begin
      ap_admit_within : assert (admit_snap[5].group == admit_send_group
          && projection(admit_snap[5], admit_send_class, 1'b0) <= total_t'(LEAD));
    end
    if (CHECK[2] && rst_n && paused_steady && return_decide) begin
      ap_return_within : assert (
          projection(return_snap[return_decide_group], return_decide_class, 1'b1)
          <= total_t'(LEAD));
    end
  end

  // PROPERTY 4: RETURN PASS
  // While an enabled group without a pending commit has a parked entry in an
  // unpaused class whose projection lies within R, a return pass of the
  // group starts within PASS_BASE counted cycles plus PASS_PER_PASS for
  // every pass of another group taken in that time. A cycle is not counted
  // when the port refuses its offer or a returned head waits while the port
  // takes another entry, when the group's timer has come due and is still
  // in the wheel, or when a bounce of the group is on its way to its list.
  logic [WAIT_W-1:0]     pass_wait  [NUM_GROUPS];
  logic [WAIT_W-1:0]     pass_others[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] openable;
  logic                  port_idle;

  assign port_idle = (to_sched.valid && !to_sched.ready)
      || (u_dut.head_valid && !u_dut.head_ready);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      openable[g] = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (head_stamp[g*NUM_CLASSES+c] != tail_stamp[g*NUM_CLASSES+c] && !paused[c]
            && projection(snapshot_of(group_t'(g), now), class_t'(c), 1'b1) <= total_t'(LEAD)) begin
          openable[g] = 1'b1;
        end
      end
      openable[g] = openable[g] && u_dut.enabled[g] && !u_dut.pending[g];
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
        if (!openable[g] || (u_dut.u_return.pass_take && u_dut.u_return.take_group == group_t'(g))) begin
          pass_wait[g]   <= '0;
          pass_others[g] <= '0;
        end else begin
          if (!port_idle && !timer_due[g] && !u_dut.locked[g] && pass_wait[g] != '1) begin
            pass_wait[g] <= pass_wait[g] + 1'b1;
          end
          if (u_dut.u_return.pass_take && pass_others[g] != '1) begin
            pass_others[g] <= pass_others[g] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_pass
    always_comb begin
      if (CHECK[3] && rst_n) begin
        ap_pass_started : assert (32'(pass_wait[g])
            <= PASS_BASE + PASS_PER_PASS * 32'(pass_others[g]));
      end
    end
  end

endmodule

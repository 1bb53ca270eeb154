// Unit testbench of the queue state table.
module cbtm_qstate_tb;
  import cbtm_pkg::*;

  localparam int CALC_LAT = CALC_LATENCY;
  localparam int ENTRY_FIFO_DEPTH = 2 * (CALC_LAT + 6);
  localparam int SEED = 7;
  localparam int WATCHDOG = 2_000_000;
  localparam int OVERHEAD = 24;
  localparam time_t NOW_AT_RESET = 48'hFFFF_FFF0_0000;  // wraps after about 210 cycles
  localparam time_t FAR = 48'h10_0000_0000;  // eligible time well past the release lead
  localparam time_t BEHIND = 48'h10_0000;  // eligible time already passed
  localparam int MAX_ERRORS = 10;

  // CLOCK, RESET AND TIME
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = !clk;

  cbtm_act_if act ();
  cbtm_feedback_if fb ();
  cbtm_calc_if calc ();
  cbtm_calc_if calc_activate ();
  cbtm_entry_if to_wheel ();
  cbtm_entry_if to_group ();
  cbtm_cfg_if cfg ();
  cbtm_time_if tm ();
  cbtm_count_if cnt ();
  cbtm_run_if run ();
  cbtm_seed_if seed ();

  assign seed.pending_queue = '0;

  // A directed case may move time forward by time_jump in one cycle.
  // now_abs is the same time base without the wrap.
  longint unsigned time_jump = 0;
  longint unsigned now_abs;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      tm.now  <= NOW_AT_RESET;
      now_abs <= 64'(NOW_AT_RESET);
    end else begin
      tm.now  <= tm.now + TIME_W'(TICKS_PER_CYCLE) + TIME_W'(time_jump);
      now_abs <= now_abs + 64'(TICKS_PER_CYCLE) + time_jump;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.sys_ready <= 1'b0;
    end else begin
      cfg.sys_ready <= cfg.qstate_init_done;
    end
  end

  assign tm.class_paused = '0;
  assign tm.stop = 1'b0;
  assign run.group = '0;
  assign run.cls = '0;
  assign run.charge = '0;
  assign cfg.global_cfg = '{
          overhead: OVERHEAD_W'(OVERHEAD),
          release_lead: RELEASE_LEAD_RESET,
          lookahead: LOOKAHEAD_RESET,
          pause_map: '0,
          shared_limit: COUNT_W'(NUM_DESCRIPTORS)
      };
  assign cfg.desc_commit_valid = 1'b0;
  assign cfg.desc_commit = '0;
  assign cfg.group_commit_valid = 1'b0;
  assign cfg.group_commit = '0;
  assign cfg.desc_init_done = 1'b1;
  assign cfg.group_init_done = 1'b1;
  assign cfg.desc_in_use = '0;
  assign cfg.reject_event = 1'b0;

  // DESIGN UNDER TEST
  cbtm_qstate u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .act          (act),
      .fb           (fb),
      .calc         (calc),
      .calc_activate(calc_activate),
      .to_wheel     (to_wheel),
      .to_group     (to_group),
      .cnt          (cnt),
      .cfg          (cfg),
      .tm           (tm),
      .run          (run),
      .seed         (seed)
  );

`ifdef QSTATE_REAL_CALC
  // The real calculator: its arithmetic is not predicted here, so times,
  // eligible times, routing and lateness are left unchecked.
  localparam bit STAND_IN = 1'b0;

  cbtm_calc u_calc (
      .clk  (clk),
      .rst_n(rst_n),
      .calc (calc)
  );

  cbtm_calc u_calc_activate (
      .clk  (clk),
      .rst_n(rst_n),
      .calc (calc_activate)
  );

  `include "cbtm_calc_ref_imports.svh"
`else
  localparam bit STAND_IN = 1'b1;

  cbtm_qstate_calc_model #(
      .LATENCY(CALC_LAT)
  ) u_calc (
      .clk  (clk),
      .rst_n(rst_n),
      .calc (calc)
  );

  cbtm_qstate_calc_model #(
      .LATENCY(CALC_LAT)
  ) u_calc_activate (
      .clk  (clk),
      .rst_n(rst_n),
      .calc (calc_activate)
  );
`endif

  // MODEL STATE
  typedef struct {
    int    id;
    len_t  len;
    time_t arrival;
    bit    far;
  } packet_t;

  typedef enum {
    ST_NONE,
    ST_FORMING,
    ST_HELD,
    ST_PICKED
  } stage_e;

  typedef struct {
    queue_t queue;
    contract_t contract;
    class_t cls;
    group_t group;
  } commit_req_t;

  typedef struct {
    int        due;
    feedback_t data;
  } fb_plan_t;

  typedef struct {
    stage_e      stage;
    bit          arrived_valid;  // activation accepted, not yet used
    packet_t     arrived_packet;
    int          arrived_cycle;
    bit          expect_valid;
    gen_t        expect_gen;
    len_t        expect_wire;
    time_t       expect_eligible;
    bit          expect_far;
    entry_t      held;
    bit          fb_sent;
    feedback_t   fb_data;
    int          fb_cycle;
    longint      writes;
    longint      scrubs;
    int          scrub_cycle;
    bit          full;
    bit          full_before_scrub;
    contract_t   contract;
    class_t      cls;
    group_t      group;
    gen_t        gen;
    bit          pend_valid;
    commit_req_t pend;
    bit          commit_waiting;  // accepted, immediate or pending not yet seen
    commit_req_t commit_req;
    int          commit_cycle;
  } queue_model_t;

  // Exact feedbacks sent, until their resume op
  typedef struct {
    feedback_t data;
    int        cycle;
  } exact_sent_t;

  exact_sent_t                   exact_sent                [NUM_QUEUES] [$];
  packet_t                       lists                     [NUM_QUEUES] [$];
  queue_model_t                  qm                        [NUM_QUEUES];
  act_t                          act_pending               [         $];
  packet_t                       act_packets               [         $];
  fb_plan_t                      fb_plan                   [         $];
  commit_req_t                   commit_pending            [         $];
  queue_t                        status_pending            [         $];
  queue_t                        held_queues               [         $];
  queue_t                        late_queues               [         $];
  queue_t                        commit_waits              [         $];

  int                            next_id = 0;
  int                            credits = FEEDBACK_DEPTH;
  bit                            auto_pick = 1'b0;
  int                            pick_percent = 30;
  int                            picks_per_cycle = 1;
  int                            pick_limit = NUM_QUEUES;
  int                            lane_activations = 0;
  int                            lane_feedbacks = 0;
  int                            lane_scrubs = 0;
  int                            act_accepted = 0;
  int                            fb_delay_max = 20;
  int                            wheel_ready_percent = 100;
  int                            group_ready_percent = 100;
  int                            late_expected = 0;
  int                            late_seen = 0;
  int                            forms = 0;
  int                            entries = 0;
  int                            departures = 0;
  int                            enqueues = 0;
  queue_t                        scrub_next = '0;
  int                            scrub_seen = 0;
  int                            scrub_last_cycle = -1;
  int                            scrub_max_gap = 0;
  bit           [NUM_QUEUES-1:0] scrub_visited = '0;
  int                            act_wait = 0;
  int                            act_wait_max = 0;
  int                            act_use_max = 0;
  int                            late_activations = 0;
  int                            superseded_scrubs = 0;

  // Flow measurement: an activation or feedback of a queue outside the
  // exempt set must never wait while its lane issues nothing. Ops are seen
  // ACT_OP_DELAY cycles after the activation handshake and FB_OP_DELAY
  // cycles after the feedback is driven when nothing is in the way.
  localparam int ACT_OP_DELAY = 2;
  localparam int FB_OP_DELAY = 2;

  bit                            measure_flow = 1'b0;
  bit           [NUM_QUEUES-1:0] flow_exempt = '0;
  bit                            act_op_at                 [int];
  bit                            wp_op_at                  [int];
  int                            flow_acts = 0;
  int                            flow_fbs = 0;
  int                            flow_held_acts = 0;
  int                            flow_held_fbs = 0;
  int                            flow_act_delay_max = 0;
  int                            flow_fb_delay_max = 0;
  queue_t                        collided_queue = '0;
  bit                            collided_active = 1'b0;
  int                            collided_waits = 0;

  // Queue followed by the unbounded reference (real calculator only)
  queue_t                        ref_queue = '1;
  bit                            ref_active = 1'b0;
  longint unsigned               ref_eligible;
  longint unsigned               ref_due;
  longint unsigned               ref_departure;
  longint unsigned               ref_peak_gap;
  int                            ref_entries = 0;
  int                            ref_at_peak = 0;
  int                            ref_late_expected = 0;
  int                            ref_late_seen = 0;
  bit                            status_busy = 1'b0;
  queue_t                        status_queue;
  bit                            status_answered = 1'b0;
  logic                          status_answer_pending;
  gen_t                          status_answer_gen;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL qstate: too many errors");
      $fatal(1);
    end
  endfunction

  function automatic len_t wire_of(len_t len);
    return len + len_t'(WIRE_EXTRA) + len_t'(OVERHEAD);
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      lists[q].delete();
      exact_sent[q].delete();
      qm[q] = '{
          default: '0,
          stage: ST_NONE,
          full: 1'b1,
          arrived_packet: '{default: 0},
          pend: '{default: '0},
          commit_req: '{default: '0}
      };
    end
    act_pending.delete();
    act_packets.delete();
    fb_plan.delete();
    commit_pending.delete();
    status_pending.delete();
    held_queues.delete();
    late_queues.delete();
    commit_waits.delete();
    credits = FEEDBACK_DEPTH;
    scrub_next = '0;
    scrub_visited = '0;
    scrub_last_cycle = -1;
    scrub_max_gap = 0;
    status_busy = 1'b0;
    late_expected = 0;
    late_seen = 0;
  endfunction

  // Records the entry a formation op must produce
  function automatic void expect_entry(queue_t q, gen_t gen, packet_t packet, time_t eligible);
    qm[q].stage = ST_FORMING;
    qm[q].expect_valid = 1'b1;
    qm[q].expect_gen = gen;
    qm[q].expect_wire = wire_of(packet.len);
    qm[q].expect_eligible = eligible;
    qm[q].expect_far = packet.far;
    forms++;
  endfunction

  // RUN SLOTS, SEED AND WAITS
  // The testbench drives the run status. A queue seen in an active slot may
  // be passed over by the scrubber until its next visit.
  bit              [NUM_QUEUES-1:0] run_seen = '0;
  int                               run_active_since[NUM_QUEUES];
  int                               run_active_last [NUM_QUEUES];
  bit              [NUM_QUEUES-1:0] tracked = '0;
  int                               scrub_skips = 0;
  bit                               status_expect_pending;
  gen_t                             status_expect_gen;
  int                               commit_wait = 0;
  int                               commit_wait_max = 0;
  int                               status_wait = 0;
  int                               status_wait_max = 0;
  int                               scrub_run_waits = 0;
  int                               seed_writes = 0;

  initial begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      run_active_since[q] = -1;
      run_active_last[q]  = -1;
    end
  end

  function automatic void run_monitor();
    for (int i = 0; i < RUN_SLOTS; i++) begin
      if (run.active[i]) begin
        automatic queue_t q = run.queue[i];
        if (run_active_last[q] != cycle - 1 && run_active_last[q] != cycle) begin
          run_active_since[q] = cycle;
        end
        run_active_last[q] = cycle;
        run_seen[q] = 1'b1;
      end
    end

    // Seed writes follow the state copies
    if (seed.valid !== u_dut.state_write) begin
      fail("run seed write differs from the state copy write");
    end else if (seed.valid) begin
      seed_writes++;
      if (seed.queue != u_dut.state_write_queue
          || seed.data.s_point != u_dut.state_write_data.times.s_point
          || seed.data.full != u_dut.state_write_data.times.full
          || seed.data.tau != u_dut.state_write_data.contract.tau
          || seed.data.sustain != u_dut.state_write_data.contract.sustain
          || seed.data.peak != u_dut.state_write_data.contract.peak) begin
        fail($sformatf("run seed of queue %0d differs from the state written", seed.queue));
      end
    end
`ifdef QSTATE_REAL_CALC
    track_write();
`endif

    // Waits of commits, status reads and scrubs of tracked queues
    if (cfg.queue_commit_valid && tracked[cfg.queue_commit.queue]) begin
      if (cfg.queue_commit_ready) begin
        commit_wait = 0;
      end else begin
        commit_wait++;
        if (commit_wait > commit_wait_max) commit_wait_max = commit_wait;
      end
    end
    if (u_dut.status_valid && tracked[u_dut.status_queue]) begin
      if (u_dut.status_grant) begin
        status_wait = 0;
        status_expect_pending = qm[u_dut.status_queue].pend_valid;
        status_expect_gen = qm[u_dut.status_queue].gen;
      end else begin
        status_wait++;
        if (status_wait > status_wait_max) status_wait_max = status_wait;
      end
    end
    if (u_dut.scrub_request && u_dut.scrub_busy && tracked[u_dut.scrub_queue]) begin
      scrub_run_waits++;
    end
  endfunction

  // RESUME OPS
  // Every exact feedback issues one resume op, in the order sent. A run
  // feedback changes nothing but the times, and a final feedback or run-end
  // op applies a pending commit and forms the next entry, or leaves the
  // queue idle.
  int run_late_expected = 0;
  int run_ops = 0;
  int final_ops = 0;
  int run_end_ops = 0;
  int resume_forms = 0;
  int resume_marks = 0;
  int resume_switches = 0;

  function automatic void check_resume(calc_op_t op);
    queue_t      q = op.queue;
    exact_sent_t sent;
    gen_t        gen;
    bit          form;
    packet_t     next;
    if (exact_sent[q].size() == 0) begin
      fail($sformatf("resume op for queue %0d without an exact feedback sent", q));
      return;
    end
    sent = exact_sent[q].pop_front();
    if (op.times != sent.data.times) begin
      fail($sformatf("queue %0d resume op does not carry the times of its feedback", q));
    end
    if (op.contract != qm[q].contract || op.overhead != OVERHEAD_W'(OVERHEAD)) begin
      fail($sformatf("queue %0d resume op carries the wrong contract or overhead", q));
    end
    if (qm[q].stage != ST_PICKED) begin
      fail($sformatf("resume op for queue %0d in stage %s", q, qm[q].stage.name()));
    end
    if (sent.data.late && !sent.data.run_end) begin
      run_late_expected++;
    end

    if (sent.data.run) begin
      run_ops++;
      if (op.form_entry || op.switch_contract || op.gen != qm[q].gen || op.cls != qm[q].cls
          || op.group != qm[q].group) begin
        fail($sformatf("queue %0d run feedback op formed, switched or changed its fields", q));
      end
      return;
    end

    if (sent.data.run_end) run_end_ops++;
    else final_ops++;
    gen = qm[q].gen;
    if (qm[q].pend_valid) begin
      gen = qm[q].gen + 1'b1;
      resume_switches++;
      if (!op.switch_contract || op.next_contract != qm[q].pend.contract
          || op.cls != qm[q].pend.cls || op.group != qm[q].pend.group) begin
        fail($sformatf("queue %0d pending commit not applied at the end of its run", q));
      end
      qm[q].contract = qm[q].pend.contract;
      qm[q].cls = qm[q].pend.cls;
      qm[q].group = qm[q].pend.group;
      qm[q].gen = gen;
      qm[q].pend_valid = 1'b0;
    end else if (op.switch_contract || op.cls != qm[q].cls || op.group != qm[q].group) begin
      fail($sformatf("queue %0d run ended with a switch and no commit", q));
    end
    if (op.gen != gen) begin
      fail($sformatf("queue %0d resume op generation %0d, expected %0d", q, op.gen, gen));
    end

    form = !sent.data.last || qm[q].arrived_valid;
    if (sent.data.last && qm[q].arrived_valid && !op.form_entry) begin
      form = 1'b0;
      late_activations++;
    end
    if (op.form_entry != form) begin
      fail($sformatf("queue %0d resume form_entry %0d, expected %0d", q, op.form_entry, form));
    end
    if (!form) begin
      qm[q].stage = ST_NONE;
      return;
    end
    if (lists[q].size() == 0) begin
      fail($sformatf("queue %0d resumes with nothing queued", q));
      return;
    end
    resume_forms++;
    next = lists[q][0];
    if (!sent.data.last) begin
      // A linked packet: E = E_st and S* = S
      if (op.arrival != sent.data.times.e_stored || op.wire_len != wire_of(next.len)
          || next.len != sent.data.next_len) begin
        fail($sformatf("queue %0d resumed packet fields wrong", q));
      end
      expect_entry(q, gen, next, sent.data.times.e_stored);
    end else begin
      resume_marks++;
      if (qm[q].arrived_packet.id != next.id || op.arrival != next.arrival
          || op.wire_len != wire_of(next.len)) begin
        fail($sformatf("queue %0d marked packet fields wrong at the end of its run", q));
      end
      qm[q].arrived_valid = 1'b0;
      expect_entry(q, gen, next, next.arrival);
    end
  endfunction

  // OP MONITOR
  function automatic void check_op(calc_op_t op);
    queue_t q = op.queue;
    gen_t   gen;

`ifdef QSTATE_REAL_CALC
    if (ref_active && q == ref_queue) begin
      ref_op(op);
    end
`endif

    // A feedback may issue while a scrub of its queue is in flight. It reads
    // the state from before the scrub and its write-back replaces the scrub.
    if (op.kind == CALC_FEEDBACK && qm[q].scrubs != 0
        && cycle - qm[q].scrub_cycle <= CALC_LAT + 1) begin
      qm[q].scrubs--;
      qm[q].full = qm[q].full_before_scrub;
      superseded_scrubs++;
    end
    if (op.kind == CALC_RESUME) begin
      check_resume(op);
      return;
    end
    if (STAND_IN && op.times.full != qm[q].full) begin
      fail($sformatf("queue %0d op %s read full %0d, expected %0d", q, op.kind.name(),
                     op.times.full, qm[q].full));
    end

    // The sweep leaves the whole part of S equal to the stored E, and the
    // stand-in counts write-backs in the fraction of S
    if (STAND_IN && (op.times.s_point[FRAC_W-1:0] != FRAC_W'(qm[q].writes)
        || op.times.d_slack != TIME_W'(qm[q].scrubs)
        || op.times.s_point[SPOINT_W-1:FRAC_W] != op.times.e_stored)) begin
      fail($sformatf(
           "queue %0d op %s read stale state (writes %0d, seen %0d)",
           q,
           op.kind.name(),
           qm[q].writes,
           op.times.s_point
           ));
    end
    if (op.contract != qm[q].contract) begin
      fail($sformatf("queue %0d op %s carries the wrong contract", q, op.kind.name()));
    end
    if (op.overhead != OVERHEAD_W'(OVERHEAD)) begin
      fail("op overhead wrong");
    end

    case (op.kind)
      CALC_ACTIVATE: begin
        if (!qm[q].arrived_valid || qm[q].stage != ST_NONE) begin
          fail($sformatf("activate op for queue %0d without an accepted activation, or with an entry out", q));
          return;
        end
        qm[q].arrived_valid = 1'b0;
        if (cycle - qm[q].arrived_cycle > act_use_max) begin
          act_use_max = cycle - qm[q].arrived_cycle;
        end
        if (collided_active && q == collided_queue && cycle - qm[q].arrived_cycle > ACT_OP_DELAY) begin
          collided_waits++;
        end
        if (measure_flow && !flow_exempt[q]) begin
          flow_acts++;
          if (cycle - qm[q].arrived_cycle > flow_act_delay_max) begin
            flow_act_delay_max = cycle - qm[q].arrived_cycle;
          end
          for (int t = qm[q].arrived_cycle + ACT_OP_DELAY; t < cycle; t++) begin
            if (!act_op_at.exists(t)) begin
              flow_held_acts++;
              fail($sformatf("activation of queue %0d waited while the lane was idle in cycle %0d", q, t));
              break;
            end
          end
        end
        if (lists[q].size() == 0 || lists[q][0].id != qm[q].arrived_packet.id) begin
          fail($sformatf("queue %0d activated a packet that is not its head", q));
        end
        if (!op.form_entry || op.switch_contract || op.gen != qm[q].gen
            || op.cls != qm[q].cls || op.group != qm[q].group) begin
          fail($sformatf("queue %0d activate op fields wrong", q));
        end
        if (op.arrival != qm[q].arrived_packet.arrival || op.wire_len != wire_of(
                qm[q].arrived_packet.len
            )) begin
          fail($sformatf("queue %0d activate op packet wrong", q));
        end
        expect_entry(q, qm[q].gen, qm[q].arrived_packet, qm[q].arrived_packet.arrival);
      end

      CALC_FEEDBACK: begin
        bit      form;
        packet_t next;
        if (qm[q].stage != ST_PICKED || !qm[q].fb_sent) begin
          fail($sformatf("feedback op for queue %0d without a feedback sent", q));
          return;
        end
        qm[q].fb_sent = 1'b0;
        if (measure_flow && !flow_exempt[q]) begin
          flow_fbs++;
          if (cycle - qm[q].fb_cycle > flow_fb_delay_max) begin
            flow_fb_delay_max = cycle - qm[q].fb_cycle;
          end
          for (int t = qm[q].fb_cycle + FB_OP_DELAY; t < cycle; t++) begin
            if (!wp_op_at.exists(t)) begin
              flow_held_fbs++;
              fail($sformatf("feedback of queue %0d waited while the write path was idle in cycle %0d", q, t));
              break;
            end
          end
        end
        if (op.departure != qm[q].fb_data.departure || op.carried_eligible != qm[q].fb_data.eligible
            || op.carried_sustain != qm[q].fb_data.prod_sustain
            || op.carried_peak != qm[q].fb_data.prod_peak) begin
          fail($sformatf("queue %0d feedback op lost carried values", q));
        end
        if (op.carried_eligible[0]) begin
          late_expected++;
          late_queues.push_back(q);
        end

        gen = qm[q].gen;
        if (qm[q].pend_valid) begin
          gen = qm[q].gen + 1'b1;
          if (!op.switch_contract || op.next_contract != qm[q].pend.contract
              || op.cls != qm[q].pend.cls || op.group != qm[q].pend.group) begin
            fail($sformatf("queue %0d pending commit not applied at feedback", q));
          end
          qm[q].contract = qm[q].pend.contract;
          qm[q].cls = qm[q].pend.cls;
          qm[q].group = qm[q].pend.group;
          qm[q].gen = gen;
          qm[q].pend_valid = 1'b0;
        end else if (op.switch_contract || op.cls != qm[q].cls || op.group != qm[q].group) begin
          fail($sformatf("queue %0d feedback switched contract without a commit", q));
        end
        if (op.gen != gen) begin
          fail($sformatf("queue %0d feedback op generation %0d, expected %0d", q, op.gen, gen));
        end
        qm[q].writes++;
        qm[q].full = 1'b0;

        // An arrival that met the feedback's grant waits and is activated
        // after the write-back, so a last feedback may leave it unused.
        form = !qm[q].fb_data.last || qm[q].arrived_valid;
        if (qm[q].fb_data.last && qm[q].arrived_valid && !op.form_entry) begin
          form = 1'b0;
          late_activations++;
        end
        if (op.form_entry != form) begin
          fail($sformatf("queue %0d feedback form_entry %0d, expected %0d", q, op.form_entry, form
               ));
        end
        if (!form) begin
          qm[q].stage = ST_NONE;
          return;
        end
        if (lists[q].size() == 0) begin
          fail($sformatf("queue %0d forms an entry with nothing queued", q));
          return;
        end
        next = lists[q][0];
        if (!qm[q].fb_data.last) begin
          if (op.arrival != qm[q].fb_data.departure || op.wire_len != wire_of(next.len)) begin
            fail($sformatf("queue %0d next packet fields wrong", q));
          end
          expect_entry(q, gen, next, qm[q].fb_data.departure);
        end else begin
          if (qm[q].arrived_packet.id != next.id || op.arrival != next.arrival
              || op.wire_len != wire_of(
                  next.len
              )) begin
            fail($sformatf("queue %0d marked packet fields wrong", q));
          end
          qm[q].arrived_valid = 1'b0;
          expect_entry(q, gen, next, next.arrival);
        end
      end

      CALC_COMMIT: begin
        if (!qm[q].commit_waiting || qm[q].stage != ST_NONE) begin
          fail($sformatf("commit op for queue %0d that should be pending", q));
          return;
        end
        qm[q].commit_waiting = 1'b0;
        if (!op.switch_contract || op.form_entry || op.next_contract != qm[q].commit_req.contract
            || op.cls != qm[q].commit_req.cls || op.group != qm[q].commit_req.group
            || op.gen != qm[q].gen + 1'b1) begin
          fail($sformatf("queue %0d commit op fields wrong", q));
        end
        qm[q].contract = qm[q].commit_req.contract;
        qm[q].cls = qm[q].commit_req.cls;
        qm[q].group = qm[q].commit_req.group;
        qm[q].gen = qm[q].gen + 1'b1;
        qm[q].writes++;
      end

      default: begin
        // The scrubber passes over queues whose run slot it saw active
        while (q != scrub_next && run_seen[scrub_next]) begin
          run_seen[scrub_next] = 1'b0;
          scrub_skips++;
          scrub_next = (scrub_next == queue_t'(NUM_QUEUES - 1)) ? '0 : scrub_next + 1'b1;
        end
        run_seen[q] = 1'b0;
        if (q != scrub_next) begin
          fail($sformatf("scrub of queue %0d, expected %0d", q, scrub_next));
        end
        if (run_active_since[q] >= 0 && run_active_since[q] <= cycle - 2
            && run_active_last[q] >= cycle - 2) begin
          fail($sformatf("scrub of queue %0d while its run slot was active", q));
        end
        if (op.form_entry || op.switch_contract) begin
          fail("scrub op forms an entry or switches a contract");
        end
        // An activation taken in the scrub's grant cycle counts as an entry
        // out, and its op follows one cycle after the scrub op.
        if (op.entry_out != (qm[q].stage != ST_NONE)
            && !(op.entry_out && qm[q].arrived_valid)) begin
          fail($sformatf("scrub of queue %0d with entry_out %0d in stage %s", q, op.entry_out,
                         qm[q].stage.name()));
        end
        qm[q].full_before_scrub = qm[q].full;
        qm[q].full = qm[q].full || !op.entry_out;
        scrub_next = (scrub_next == queue_t'(NUM_QUEUES - 1)) ? '0 : scrub_next + 1'b1;
        scrub_visited[q] = 1'b1;
        scrub_seen++;
        if (scrub_last_cycle >= 0 && cycle - scrub_last_cycle > scrub_max_gap) begin
          scrub_max_gap = cycle - scrub_last_cycle;
        end
        scrub_last_cycle = cycle;
        qm[q].scrubs++;
        qm[q].scrub_cycle = cycle;
      end
    endcase
  endfunction

  // ENTRY MONITOR
  function automatic void check_entry(entry_t entry, bit far);
    queue_t q = entry.queue;
    if (qm[q].stage != ST_FORMING || !qm[q].expect_valid) begin
      fail($sformatf("queue %0d got an entry it should not have (stage %s)", q, qm[q].stage.name()
           ));
      return;
    end
    if (entry.gen != qm[q].expect_gen || entry.wire_len != qm[q].expect_wire
        || (STAND_IN && entry.eligible != qm[q].expect_eligible)) begin
      fail($sformatf(
           "queue %0d entry fields wrong (gen %0d expected %0d)", q, entry.gen, qm[q].expect_gen));
    end
    if (STAND_IN && far != qm[q].expect_far) begin
      fail($sformatf("queue %0d entry routed to the %s", q, far ? "wheel" : "group limiter"));
    end
`ifdef QSTATE_REAL_CALC
    if (tracked[q]) begin
      check_tracked_entry(entry);
    end
`endif
    if (ref_active && q == ref_queue) begin
      if (entry.eligible != time_t'(ref_eligible) || entry.due != time_t'(ref_due)) begin
        fail($sformatf("queue %0d entry E %h D %h, unbounded reference %h %h", q, entry.eligible,
                       entry.due, time_t'(ref_eligible), time_t'(ref_due)));
      end
      ref_entries++;
      if (ref_eligible - ref_departure == ref_peak_gap) begin
        ref_at_peak++;
      end
    end
    qm[q].expect_valid = 1'b0;
    qm[q].stage = ST_HELD;
    qm[q].held = entry;
    held_queues.push_back(q);
    entries++;
  endfunction

  // DISPATCH MODEL
  // Pops the head descriptor of a held entry and plans its feedback.
  function automatic void pick(queue_t q, int delay, bit late);
    packet_t   head;
    feedback_t data;
    if (qm[q].stage != ST_HELD || lists[q].size() == 0) begin
      fail($sformatf("pick of queue %0d without an entry", q));
      return;
    end
    foreach (held_queues[i]) begin
      if (held_queues[i] == q) begin
        held_queues.delete(i);
        break;
      end
    end
    head = lists[q].pop_front();
    qm[q].stage = ST_PICKED;
    data = '0;
    data.queue = q;
    data.gen = qm[q].held.gen;
    data.last = (lists[q].size() == 0);
    data.next_len = data.last ? '0 : lists[q][0].len;
    if (!data.last && lists[q][0].far) begin
      data.departure = tm.now + FAR;
    end else begin
      data.departure = tm.now - BEHIND;
    end
    data.eligible = {$urandom(), $urandom()} & ~TIME_W'(1);
    data.eligible[0] = late;
    data.prod_sustain = {$urandom(), $urandom()};
    data.prod_peak = {$urandom(), $urandom()};
    // A queue followed by the unbounded reference leaves at its eligible time
    // with the values its entry carried.
    if (ref_active && q == ref_queue) begin
      data.departure = qm[q].held.eligible;
      data.eligible = qm[q].held.eligible;
      data.prod_sustain = qm[q].held.prod_sustain;
      data.prod_peak = qm[q].held.prod_peak;
    end
    fb_plan.push_back('{due: cycle + delay, data: data});
    departures++;
    if (head.id < 0) begin
      fail("bad packet id");
    end
  endfunction

  // Puts a descriptor on a queue and activates the queue if it was empty.
  function automatic void enqueue(queue_t q, len_t len, bit far);
    packet_t packet;
    packet.id = next_id++;
    packet.len = len;
    packet.far = far;
    packet.arrival = far ? tm.now + FAR : tm.now - BEHIND;
    if (lists[q].size() == 0) begin
      act_pending.push_back('{queue: q, len: len, arrival: packet.arrival});
      act_packets.push_back(packet);
    end
    lists[q].push_back(packet);
    enqueues++;
  endfunction

  // CYCLE PROCESS
  always @(posedge clk) begin
    if (!rst_n) begin
      act.valid <= 1'b0;
      fb.valid <= 1'b0;
      cfg.queue_commit_valid <= 1'b0;
      cfg.queue_status_req <= 1'b0;
      to_wheel.ready <= 1'b0;
      to_group.ready <= 1'b0;
    end else begin
      if (cycle > WATCHDOG) begin
        $display("FAIL qstate: watchdog after %0d cycles", cycle);
        $fatal(1);
      end

      // Calculator ops in issue order. An activation issued beside a scrub of
      // its queue read the state before the scrub, so it is checked first.
      if (calc_activate.op_valid) begin
        if (calc_activate.op.kind != CALC_ACTIVATE) begin
          fail($sformatf("%s op on the activation lane", calc_activate.op.kind.name()));
        end
        act_op_at[cycle] = 1'b1;
`ifdef QSTATE_REAL_CALC
        if (tracked[calc_activate.op.queue]) begin
          track_op(calc_activate.op);
        end
`endif
        check_op(calc_activate.op);
        lane_activations++;
      end
      if (calc.op_valid) begin
        if (calc.op.kind == CALC_ACTIVATE) begin
          fail("activation op on the write path");
        end
        wp_op_at[cycle] = 1'b1;
`ifdef QSTATE_REAL_CALC
        if (tracked[calc.op.queue]) begin
          track_op(calc.op);
        end
`endif
        check_op(calc.op);
        if (calc.op.kind == CALC_FEEDBACK) begin
          lane_feedbacks++;
        end
        if (calc.op.kind == CALC_SCRUB) begin
          lane_scrubs++;
        end
      end

      if (act.valid && !act.ready) begin
        act_wait++;
        if (act_wait > act_wait_max) begin
          act_wait_max = act_wait;
        end
      end else begin
        act_wait = 0;
      end

      // Activation handshake
      if (act.valid && act.ready) begin
        automatic queue_t  q = act.data.queue;
        automatic packet_t packet = act_packets.pop_front();
        act_accepted++;
        void'(act_pending.pop_front());
        if (!cfg.sys_ready) begin
          fail("activation accepted before sys_ready");
        end
        if (qm[q].arrived_valid) begin
          fail($sformatf("testbench sent a second activation to queue %0d", q));
        end
        qm[q].arrived_valid  = 1'b1;
        qm[q].arrived_packet = packet;
        qm[q].arrived_cycle  = cycle;
      end

      // Entry outputs
      if (to_wheel.valid && to_wheel.ready) begin
        check_entry(to_wheel.data, 1'b1);
      end
      if (to_group.valid && to_group.ready) begin
        check_entry(to_group.data, 1'b0);
      end

      // Commit handshake
      // A commit is applied at once when its op follows one cycle after the
      // handshake, and is otherwise pending. An activation taken just before
      // the handshake shows its op only after it, so the choice is checked
      // then.
      foreach (commit_waits[i]) begin
        automatic queue_t q = commit_waits[i];
        if (!qm[q].commit_waiting) begin
          commit_waits.delete(i);
          break;
        end
        if (cycle >= qm[q].commit_cycle + 1) begin
          if (qm[q].stage == ST_NONE) begin
            fail($sformatf("commit of idle queue %0d recorded as pending", q));
          end
          qm[q].commit_waiting = 1'b0;
          qm[q].pend_valid = 1'b1;
          qm[q].pend = qm[q].commit_req;
          commit_waits.delete(i);
          break;
        end
      end
      if (cfg.queue_commit_valid && cfg.queue_commit_ready) begin
        automatic commit_req_t req = commit_pending.pop_front();
        automatic queue_t q = req.queue;
        // An immediate commit holds the next one until its write-back, so a
        // first commit still waiting here was recorded as pending.
        if (qm[q].commit_waiting) begin
          if (qm[q].stage == ST_NONE) begin
            fail($sformatf("commit of idle queue %0d recorded as pending", q));
          end
          qm[q].pend_valid = 1'b1;
          qm[q].pend = qm[q].commit_req;
        end
        qm[q].commit_waiting = 1'b1;
        qm[q].commit_req = req;
        qm[q].commit_cycle = cycle;
        commit_waits.push_back(q);
      end

      // Status answer
      if (cfg.queue_status_valid) begin
        if (!tracked[status_queue]) begin
          status_expect_pending = qm[status_queue].pend_valid;
          status_expect_gen = qm[status_queue].gen;
        end
        if (!status_busy) begin
          fail("status answer without a request");
        end else if (cfg.queue_status_pending != status_expect_pending
                     || cfg.queue_status_gen != status_expect_gen) begin
          fail($sformatf(
               "queue %0d status pending %0d gen %0d, expected %0d %0d",
               status_queue,
               cfg.queue_status_pending,
               cfg.queue_status_gen,
               status_expect_pending,
               status_expect_gen
               ));
        end
        status_answer_pending = cfg.queue_status_pending;
        status_answer_gen = cfg.queue_status_gen;
        status_answered = 1'b1;
        status_busy = 1'b0;
      end

      if (cfg.late_event) begin
        late_seen++;
      end
      if (ref_active && cnt.late_valid && cnt.late_queue == ref_queue) begin
        ref_late_seen++;
      end
      if (cnt.late_valid !== cfg.late_event) begin
        fail("late counter event differs from the late interrupt event");
      end
      if (STAND_IN && cnt.late_valid) begin
        if (late_queues.size() == 0) begin
          fail($sformatf("late counter event for queue %0d without a late feedback", cnt.late_queue));
        end else if (cnt.late_queue != late_queues.pop_front()) begin
          fail($sformatf("late counter event for queue %0d out of order", cnt.late_queue));
        end
      end

      run_monitor();

      // Feedback credits
      if (fb.release_credit) begin
        credits++;
        if (credits > FEEDBACK_DEPTH) begin
          fail("credit released beyond the feedback depth");
        end
      end

      // Dispatch picks
      for (int i = 0; i < picks_per_cycle; i++) begin
        if (auto_pick && held_queues.size() != 0 && $urandom_range(99) < pick_percent) begin
          automatic int index = $urandom_range(held_queues.size() - 1);
          // Held entries at or above the limit wait, so take the oldest below it
          if (held_queues[index] >= pick_limit) begin
            index = -1;
            foreach (held_queues[j]) begin
              if (index < 0 && held_queues[j] < pick_limit) begin
                index = j;
              end
            end
          end
          if (index >= 0) begin
            pick(held_queues[index], $urandom_range(fb_delay_max), $urandom_range(7) == 0);
          end
        end
      end

      // Next feedback
      fb.valid <= 1'b0;
      if (credits > 0) begin
        foreach (fb_plan[i]) begin
          if (fb_plan[i].due <= cycle) begin
            fb.valid <= 1'b1;
            fb.data  <= fb_plan[i].data;
            if (fb_plan[i].data.exact) begin
              exact_sent[fb_plan[i].data.queue].push_back('{data: fb_plan[i].data, cycle: cycle});
            end else begin
              qm[fb_plan[i].data.queue].fb_sent = 1'b1;
              qm[fb_plan[i].data.queue].fb_cycle = cycle;
              qm[fb_plan[i].data.queue].fb_data = fb_plan[i].data;
            end
            credits--;
            fb_plan.delete(i);
            break;
          end
        end
      end

      // Next activation, commit and status request
      act.valid <= (act_pending.size() != 0);
      if (act_pending.size() != 0) begin
        act.data <= act_pending[0];
      end
      cfg.queue_commit_valid <= (commit_pending.size() != 0);
      if (commit_pending.size() != 0) begin
        cfg.queue_commit <= '{
            queue: commit_pending[0].queue,
            cfg: '{
                sustain: commit_pending[0].contract.sustain,
                peak: commit_pending[0].contract.peak,
                burst: '0,
                cls: 3'(commit_pending[0].cls),
                group: 9'(commit_pending[0].group),
                limit: '0,
                enable: 1'b1
            },
            derived: '{
                tau: commit_pending[0].contract.tau,
                debt_limit: commit_pending[0].contract.debt_limit
            }
        };
      end
      cfg.queue_status_req <= 1'b0;
      if (!status_busy && status_pending.size() != 0 && commit_pending.size() == 0
          && !cfg.queue_commit_valid) begin
        status_queue = status_pending.pop_front();
        status_busy  = 1'b1;
        cfg.queue_status_req   <= 1'b1;
        cfg.queue_status_queue <= status_queue;
      end

      to_wheel.ready <= ($urandom_range(99) < wheel_ready_percent);
      to_group.ready <= ($urandom_range(99) < group_ready_percent);
    end
  end

  // SCENARIO HELPERS
  task automatic step(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_stage(queue_t q, stage_e stage, int limit);
    int waited = 0;
    while (qm[q].stage != stage) begin
      step(1);
      if (++waited > limit) begin
        fail($sformatf("queue %0d did not reach %s in %0d cycles", q, stage.name(), limit));
        return;
      end
    end
  endtask

  task automatic wait_idle(queue_t q);
    int waited = 0;
    while (qm[q].stage != ST_NONE || act_pending.size() != 0 || fb_plan.size() != 0
           || qm[q].fb_sent || qm[q].arrived_valid) begin
      step(1);
      if (++waited > 500) begin
        fail($sformatf("queue %0d did not go idle", q));
        return;
      end
    end
    step(CALC_LAT + 4);
  endtask

  // A valid contract with its derived values, as the register block makes it
  function automatic commit_req_t random_commit(queue_t q);
    commit_req_t req;
    longint unsigned sustain;
    longint unsigned peak;
    longint unsigned burst;
    sustain = longint'(INTERVAL_MIN) + {$urandom_range(32'h7FFF_FFFF), 8'($urandom())};
    sustain = (sustain > longint'(INTERVAL_MAX)) ? longint'(INTERVAL_MAX) : sustain;
    peak = longint'(INTERVAL_MIN) + (sustain - longint'(INTERVAL_MIN)) / $urandom_range(1, 16);
    burst = $urandom_range(0, 1 << 24);
    req.queue = q;
    req.contract.sustain = interval_t'(sustain);
    req.contract.peak = interval_t'(peak);
    req.contract.tau = tau_t'((burst * sustain) >> FRAC_W);
    req.contract.debt_limit = LIMIT_W'((64'd591_104 * sustain + 64'hFFFF) >> FRAC_W);
    req.cls = class_t'($urandom_range(NUM_CLASSES - 1));
    req.group = group_t'($urandom_range(NUM_GROUPS - 1));
    return req;
  endfunction

  task automatic commit(queue_t q);
    int waited = 0;
    commit_pending.push_back(random_commit(q));
    while (commit_pending.size() != 0) begin
      step(1);
      if (++waited > 200) begin
        fail($sformatf("commit of queue %0d not accepted", q));
        return;
      end
    end
  endtask

  task automatic status(queue_t q, output logic pending, output gen_t gen);
    int waited = 0;
    status_answered = 1'b0;
    status_pending.push_back(q);
    while (!status_answered) begin
      step(1);
      if (++waited > 200) begin
        fail($sformatf("status of queue %0d not answered", q));
        break;
      end
    end
    pending = status_answer_pending;
    gen = status_answer_gen;
  endtask

  task automatic expect_status(queue_t q, logic pending, gen_t gen);
    logic got_pending;
    gen_t got_gen;
    status(q, got_pending, got_gen);
    if (got_pending !== pending || got_gen !== gen) begin
      fail($sformatf(
           "queue %0d status %0d/%0d, directed expectation %0d/%0d",
           q,
           got_pending,
           got_gen,
           pending,
           gen
           ));
    end
  endtask

  task automatic drain(int limit);
    int waited = 0;
    bit busy;
    auto_pick = 1'b1;
    wheel_ready_percent = 100;
    group_ready_percent = 100;
    do begin
      step(1);
      busy = (act_pending.size() != 0) || (fb_plan.size() != 0) || (commit_pending.size() != 0)
          || status_busy || (credits != FEEDBACK_DEPTH);
      for (int q = 0; q < NUM_QUEUES && !busy; q++) begin
        busy = (lists[q].size() != 0) || (qm[q].stage != ST_NONE) || qm[q].arrived_valid;
      end
      if (++waited > limit) begin
        fail("traffic did not drain");
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (lists[q].size() != 0 || qm[q].stage != ST_NONE) begin
            $display("  queue %0d: %0d queued, stage %s", q, lists[q].size(), qm[q].stage.name());
          end
        end
        return;
      end
    end while (busy);
    auto_pick = 1'b0;
    step(CALC_LAT + 4);
    if (STAND_IN && late_seen != late_expected) begin
      fail($sformatf("late events %0d, expected %0d", late_seen, late_expected));
    end
  endtask

  task automatic do_reset(bit offer_activation);
    int waited = 0;
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    run.active = '0;
    run.queue = '0;
    step(5);
    // An activation is offered in the first cycle after reset.
    if (offer_activation) begin
      enqueue(queue_t'(NUM_QUEUES - 1), len_t'(64), 1'b0);
    end
    rst_n = 1'b1;
    while (!cfg.sys_ready) begin
      step(1);
      waited++;
      if (act.ready && !cfg.sys_ready) begin
        fail("activation ready during the init sweep");
      end
      if (waited > NUM_QUEUES + 8) begin
        fail("init sweep did not finish");
        break;
      end
    end
    $display("init sweep: sys_ready %0d cycles after reset", waited);
  endtask

  // DIRECTED CASES
  task automatic case_idle();
    queue_t q = 1;
    enqueue(q, 100, 1'b0);
    wait_stage(q, ST_HELD, 100);
    pick(q, 3, 1'b0);
    wait_idle(q);
    step(50);
    if (qm[q].stage != ST_NONE) begin
      fail("idle queue formed an entry");
    end
    enqueue(q, 1500, 1'b1);
    wait_stage(q, ST_HELD, 100);
    pick(q, 0, 1'b1);
    wait_idle(q);
  endtask

  task automatic case_backlog();
    queue_t q = 2;
    enqueue(q, 64, 1'b0);
    enqueue(q, 9216, 1'b1);
    enqueue(q, 777, 1'b0);
    for (int i = 0; i < 3; i++) begin
      wait_stage(q, ST_HELD, 100);
      pick(q, i * 5, 1'b0);
    end
    wait_idle(q);
  endtask

  // Design-review case R4: the next packet arrives while the previous one is
  // in flight, and its feedback comes offset cycles after the arrival
  // (before it when offset is negative).
  task automatic case_r4(queue_t q, int offset);
    int entries_before;
    enqueue(q, 200, 1'b0);
    wait_stage(q, ST_HELD, 100);
    if (offset >= 0) begin
      pick(q, offset, 1'b0);
      enqueue(q, 300 + offset, offset[0]);
    end else begin
      pick(q, 0, 1'b0);
      step(-offset);
      enqueue(q, 300 - offset, offset[0]);
    end
    entries_before = entries;
    wait_stage(q, ST_HELD, 200);
    step(60);
    if (entries != entries_before + 1 || qm[q].stage != ST_HELD) begin
      fail($sformatf(
           "R4 offset %0d: %0d entries for the new packet", offset, entries - entries_before));
    end
    pick(q, 2, 1'b0);
    wait_idle(q);
  endtask

  task automatic case_commit();
    queue_t q = 5;
    // Idle: applied at once
    commit(q);
    expect_status(q, 1'b0, 8'd1);
    enqueue(q, 500, 1'b0);
    enqueue(q, 600, 1'b1);
    wait_stage(q, ST_HELD, 100);
    if (qm[q].held.gen != 8'd1) begin
      fail("entry after an idle commit does not carry generation 1");
    end

    // Entry out: pending, and a second commit replaces the first
    commit(q);
    expect_status(q, 1'b1, 8'd1);
    commit(q);
    expect_status(q, 1'b1, 8'd1);
    pick(q, 4, 1'b0);
    wait_stage(q, ST_HELD, 100);
    if (qm[q].held.gen != 8'd2) begin
      fail("entry after a pending commit does not carry generation 2");
    end
    expect_status(q, 1'b0, 8'd2);
    pick(q, 0, 1'b0);
    wait_idle(q);

    // Pending commit applied at a feedback that leaves the queue idle
    q = 6;
    enqueue(q, 100, 1'b0);
    wait_stage(q, ST_HELD, 100);
    commit(q);
    pick(q, 0, 1'b0);
    wait_idle(q);
    expect_status(q, 1'b0, 8'd1);
  endtask

  // Ops on one queue issued as close together as the ports allow: two
  // commits, then an activation and a status read in the same cycle.
  task automatic case_back_to_back();
    queue_t q = 7;
    commit_pending.push_back(random_commit(q));
    commit_pending.push_back(random_commit(q));
    while (commit_pending.size() != 0) begin
      step(1);
    end
    enqueue(q, 64, 1'b0);
    expect_status(q, 1'b0, 8'd2);
    wait_stage(q, ST_HELD, 200);
    commit(q);
    pick(q, 0, 1'b0);
    enqueue(q, 64, 1'b1);
    wait_stage(q, ST_HELD, 200);
    pick(q, 0, 1'b0);
    wait_idle(q);
    expect_status(q, 1'b0, 8'd3);
  endtask

  // Both outputs stalled: activations must stop at the credit limit
  task automatic case_credit();
    int forms_before = forms;
    int formed;
    wheel_ready_percent = 0;
    group_ready_percent = 0;
    for (int i = 0; i < 3 * ENTRY_FIFO_DEPTH; i++) begin
      enqueue(queue_t'(32 + i), len_t'(64 + i), i[0]);
    end
    step(200);
    formed = forms - forms_before;
    if (!(act.valid && !act.ready)) begin
      fail("activations not held while both outputs are stalled");
    end
    if (formed < ENTRY_FIFO_DEPTH || formed > 2 * ENTRY_FIFO_DEPTH) begin
      fail($sformatf("%0d entries formed against stalled outputs", formed));
    end
    $display("credit: %0d entries formed while both outputs were stalled", formed);
    wheel_ready_percent = 30;
    group_ready_percent = 60;
    step(100);
    drain(5000);
  endtask

  // Activations of idle queues with free outputs
  task automatic case_rate();
    int start = cycle;
    int taken;
    for (int i = 0; i < 64; i++) begin
      enqueue(queue_t'(100 + i), 64, 1'b0);
    end
    while (act_pending.size() != 0 && cycle - start < 1000) begin
      step(1);
    end
    taken = cycle - start;
    $display("rate: 64 activations accepted in %0d cycles", taken);
    if (taken > 64 + 4) begin
      fail("activations of idle queues not accepted at one per cycle");
    end
    drain(5000);
  endtask

  // Backlogged queues keep the feedback path busy every cycle while idle
  // queues are activated, so both compete for the calculator.
  task automatic case_contention();
    int start;
    int departures_before;
    for (int q = 128; q < 160; q++) begin
      for (int i = 0; i < 40; i++) begin
        enqueue(queue_t'(q), 64, 1'b0);
      end
    end
    auto_pick = 1'b1;
    pick_percent = 100;
    fb_delay_max = 0;
    step(100);
    act_wait_max = 0;
    start = cycle;
    departures_before = departures;
    for (int i = 0; i < 64; i++) begin
      enqueue(queue_t'(192 + (i % 32)), 64, 1'b1);
      step(4);
    end
    $display("contention: %0d departures in %0d cycles, longest activation wait %0d cycles",
             departures - departures_before, cycle - start, act_wait_max);
    if (act_wait_max > 32) begin
      fail($sformatf("activation waited %0d cycles behind feedback", act_wait_max));
    end
    drain(20_000);
  endtask

  // LANE RATES
  // The requirement is 297.6 Mpps of 64-byte frames at 320 MHz, so both
  // lanes must reach 0.93 ops per cycle. With +exact_rate the target is one op
  // per cycle on each lane, where a scrub counts as a write-path op.
  localparam real REQUIRED_RATE = 297.6 / 320.0;

  bit exact_rate = 1'b0;

  task automatic check_rates(string name, int window, int acts, int feedbacks, int scrubs,
                             bit check);
    real   act_rate = real'(acts) / real'(window);
    real   fb_rate = real'(feedbacks) / real'(window);
    string note = check ? "" : ", not checked";
    $display(
        "%s: %0d cycles, %0d activations (%.4f per cycle), %0d feedbacks (%.4f per cycle), %0d scrubs%s",
        name, window, acts, act_rate, feedbacks, fb_rate, scrubs, note);
    if (!check) begin
      return;
    end
    if (act_rate < REQUIRED_RATE || fb_rate < REQUIRED_RATE) begin
      fail($sformatf("%s: below the required %.4f per cycle", name, REQUIRED_RATE));
    end
    if (exact_rate && (acts < window || feedbacks + scrubs < window)) begin
      fail($sformatf("%s: a lane lost cycles against the target of one op per cycle", name));
    end
  endtask

  // Every activation finds its queue idle and every feedback leaves its queue
  // empty, so each packet costs one op on each lane.
  task automatic case_r6();
    localparam int Rotation = (NUM_QUEUES < 256) ? NUM_QUEUES : 256;
    localparam int Warmup = 300;
    localparam int Window = 4096;
    int next = 0;
    int busy_finds = 0;
    int acts_before;
    int feedbacks_before;
    int scrubs_before;
    auto_pick = 1'b1;
    pick_percent = 100;
    picks_per_cycle = 2;
    fb_delay_max = 0;
    wheel_ready_percent = 100;
    group_ready_percent = 100;
    for (int i = 0; i < Warmup + Window; i++) begin
      automatic queue_t q = queue_t'(next);
      if (i == Warmup) begin
        acts_before = act_accepted;
        feedbacks_before = lane_feedbacks;
        scrubs_before = lane_scrubs;
      end
      if (lists[q].size() != 0 || qm[q].stage != ST_NONE || qm[q].fb_sent) begin
        busy_finds++;
      end
      enqueue(q, 64, 1'b0);
      next = (next + 1) % Rotation;
      step(1);
    end
    check_rates("r6", Window, act_accepted - acts_before, lane_feedbacks - feedbacks_before,
                lane_scrubs - scrubs_before, 1'b1);
    if (busy_finds != 0) begin
      fail($sformatf("r6: %0d packets found their queue busy", busy_finds));
    end
    picks_per_cycle = 1;
    drain(20_000);
  endtask

  // Backlogged queues keep the feedback lane busy and form an entry at every
  // feedback, while idle queues are activated once each and their entries are
  // held until the end, so both lanes form entries in the same cycles.
  task automatic case_dual_rate();
    localparam int Backlogged = 32;
    localparam int Warmup = 100;
    localparam int Window = (NUM_QUEUES - Backlogged - Warmup < 4096) ?
        NUM_QUEUES - Backlogged - Warmup : 4096;
    int acts_before;
    int feedbacks_before;
    int scrubs_before;
    for (int q = 0; q < Backlogged; q++) begin
      for (int i = 0; i < (Warmup + Window) / Backlogged + 8; i++) begin
        enqueue(queue_t'(q), 64, 1'b1);
      end
    end
    auto_pick = 1'b1;
    pick_percent = 100;
    picks_per_cycle = 2;
    pick_limit = Backlogged;
    fb_delay_max = 0;
    wheel_ready_percent = 100;
    group_ready_percent = 100;
    step(50);
    for (int i = 0; i < Warmup + Window; i++) begin
      if (i == Warmup) begin
        acts_before = act_accepted;
        feedbacks_before = lane_feedbacks;
        scrubs_before = lane_scrubs;
      end
      enqueue(queue_t'(Backlogged + i), 64, 1'b0);
      step(1);
    end
    // The real calculator decides the routing, and both lanes may then aim at
    // one output that takes one entry per cycle, so the rates are only checked
    // with the stand-in.
    check_rates("dual", Window, act_accepted - acts_before, lane_feedbacks - feedbacks_before,
                lane_scrubs - scrubs_before, STAND_IN);
    picks_per_cycle = 1;
    pick_limit = NUM_QUEUES;
    drain(50_000);
  endtask

  // The next few queues the scrubber will visit are kept busy in the
  // feedback loop, so that scrubs meet in-flight ops on their own queue.
  task automatic case_scrub_collision();
    queue_t first = scrub_next;
    int waited = 0;
    for (int k = 0; k < 4; k++) begin
      for (int i = 0; i < 500; i++) begin
        enqueue(first + queue_t'(k), 64, 1'b0);
      end
    end
    auto_pick = 1'b1;
    pick_percent = 100;
    fb_delay_max = 0;
    start_flow_measure('0, 1'b0);
    while (scrub_next != first + queue_t'(4) && waited < 6 * SCRUB_PERIOD) begin
      step(1);
      waited++;
    end
    measure_flow = 1'b0;
    $display("scrub collision: %0d feedbacks (longest %0d cycles), %0d scrubs replaced by a feedback, %0d held",
             flow_fbs, flow_fb_delay_max, superseded_scrubs, flow_held_fbs);
    if (scrub_next != first + queue_t'(4)) begin
      fail("scrubber did not pass the busy queues");
    end
    drain(20_000);
  endtask

  task automatic start_flow_measure(queue_t exempt, bit use_exempt);
    act_op_at.delete();
    wp_op_at.delete();
    flow_exempt = '0;
    if (use_exempt) begin
      flow_exempt[exempt] = 1'b1;
    end
    flow_acts = 0;
    flow_fbs = 0;
    flow_held_acts = 0;
    flow_held_fbs = 0;
    flow_act_delay_max = 0;
    flow_fb_delay_max = 0;
    // The real calculator can send both lanes to one output, whose credit
    // then holds them, so only the stand-in build measures the flow.
    measure_flow = STAND_IN;
  endtask

  // One queue meets its own feedback and commits while other queues keep
  // both lanes busy. Activations and feedbacks of the other queues must
  // never wait while their lane is idle.
  bit flow_running = 1'b0;

  task automatic fresh_activations(int first, int count);
    int next = 0;
    while (flow_running) begin
      automatic queue_t q = queue_t'(first + next);
      if (lists[q].size() == 0 && qm[q].stage == ST_NONE && !qm[q].arrived_valid
          && !qm[q].fb_sent) begin
        enqueue(q, 64, 1'b0);
      end
      next = (next + 1) % count;
      step(2);
    end
  endtask

  task automatic case_collision_flow();
    localparam queue_t Collided = queue_t'(NUM_QUEUES - 6);
    localparam int Backlogged = 16;
    int collisions_before = late_activations;
    int collisions;
    collided_queue = Collided;
    collided_active = 1'b1;
    collided_waits = 0;
    for (int q = 0; q < Backlogged; q++) begin
      for (int i = 0; i < 80; i++) begin
        enqueue(queue_t'(q), 64, 1'b1);
      end
    end
    auto_pick = 1'b1;
    pick_percent = 100;
    pick_limit = Backlogged + 128;
    fb_delay_max = 0;
    wheel_ready_percent = 100;
    group_ready_percent = 100;
    step(40);
    start_flow_measure(Collided, 1'b1);
    flow_running = 1'b1;
    fork
      fresh_activations(Backlogged, 128);
    join_none

    for (int round = 0; round < 24; round++) begin
      // An arrival 0 to 9 cycles after the feedback that empties the queue,
      // so it meets the feedback in the FIFO, at its grant or in flight
      enqueue(Collided, 64, 1'b0);
      wait_stage(Collided, ST_HELD, 300);
      pick(Collided, 0, 1'b0);
      while (!qm[Collided].fb_sent) begin
        step(1);
      end
      step(round % 10);
      enqueue(Collided, 64, 1'b0);
      wait_stage(Collided, ST_HELD, 300);
      pick(Collided, 0, 1'b0);
      wait_stage(Collided, ST_NONE, 300);
      step(12);

      // An arrival while an immediate commit of the queue is in flight
      if (round % 3 == 0) begin
        commit(Collided);
        step(round % 4);
        enqueue(Collided, 64, 1'b0);
        wait_stage(Collided, ST_HELD, 300);
        pick(Collided, 0, 1'b0);
        wait_stage(Collided, ST_NONE, 300);
        step(12);
      end
    end

    flow_running = 1'b0;
    step(4);
    measure_flow = 1'b0;
    collided_active = 1'b0;
    collisions = late_activations - collisions_before;
    $display("collision flow: %0d other activations (longest %0d cycles), %0d other feedbacks (longest %0d cycles), %0d arrivals held by their own queue, %0d used after the feedback grant, %0d held",
             flow_acts, flow_act_delay_max, flow_fbs, flow_fb_delay_max, collided_waits, collisions,
             flow_held_acts + flow_held_fbs);
    if (STAND_IN && (flow_acts < 100 || flow_fbs < 100)) begin
      fail("collision flow: too little traffic on the other queues");
    end
    if (collided_waits == 0) begin
      fail("collision flow: no arrival was held by an op of its own queue");
    end
    pick_limit = NUM_QUEUES;
    drain(20_000);
  endtask

  // ROUTE CREDIT
  // Entries enter the FIFO the model routes them to when they leave a
  // stand-in calculator, and leave it at the output handshake. Every forming
  // op inside a calculator holds credit, so the fuller FIFO plus those ops
  // never exceeds the depth. The real calculator routes by its own
  // arithmetic, so only the stand-in build keeps these counts.
  localparam int ROUTE_DEPTH = 24;

  int route_fill[2] = '{0, 0};  // group, wheel
  int route_forming = 0;
  int route_fill_max = 0;
  int route_act_forms = 0;
  int route_fb_forms = 0;

  function automatic int route_fuller();
    return (route_fill[0] > route_fill[1]) ? route_fill[0] : route_fill[1];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      route_fill = '{0, 0};
      route_forming = 0;
    end else if (STAND_IN) begin
      if (calc_activate.op_valid && calc_activate.op.form_entry) begin
        route_forming++;
        route_act_forms++;
      end
      if (calc.op_valid && calc.op.form_entry) begin
        route_forming++;
        route_fb_forms++;
      end
      if (calc_activate.res_valid && calc_activate.res.entry_valid) begin
        route_forming--;
        route_fill[int'(qm[calc_activate.res.entry.queue].expect_far)]++;
      end
      if (calc.res_valid && calc.res.entry_valid) begin
        route_forming--;
        route_fill[int'(qm[calc.res.entry.queue].expect_far)]++;
      end
      if (to_wheel.valid && to_wheel.ready) route_fill[1]--;
      if (to_group.valid && to_group.ready) route_fill[0]--;

      if (route_fuller() > route_fill_max) route_fill_max = route_fuller();
      if (route_fill[0] > ROUTE_DEPTH || route_fill[1] > ROUTE_DEPTH) begin
        fail($sformatf("route FIFOs hold %0d and %0d entries, depth %0d", route_fill[1],
                       route_fill[0], ROUTE_DEPTH));
      end
      if (route_fuller() + route_forming > ROUTE_DEPTH) begin
        fail($sformatf("route credit overdrawn: %0d forming ops with the fuller FIFO at %0d",
                       route_forming, route_fuller()));
      end
    end
  end

  int route_next = 0;

  // Activates the next idle queue below the loop queues.
  task automatic route_activate(bit far);
    for (int tries = 0; tries < 200; tries++) begin
      automatic queue_t q = queue_t'(route_next);
      route_next = (route_next + 1) % 200;
      if (lists[q].size() == 0 && qm[q].stage == ST_NONE && !qm[q].arrived_valid
          && !qm[q].fb_sent) begin
        enqueue(q, len_t'(64 + route_next), far);
        return;
      end
    end
    fail("route credit: no idle queue to activate");
  endtask

  function automatic int feedbacks_waiting();
    int waiting = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (qm[q].fb_sent && !qm[q].fb_data.last) waiting++;
    end
    return waiting;
  endfunction

  // One stall: the stalled outputs take nothing for 234 cycles while fresh
  // queues are activated and the loop queues' feedbacks keep arriving. The
  // stalled FIFO must fill to exactly the depth and both lanes must then
  // stop. When the outputs run again, both lanes must form within a few
  // cycles, because their demand is still waiting.
  task automatic route_stall(string name, bit wheel_stalled, bit group_stalled);
    localparam int Restart = 12;
    int acts_before;
    int fbs_before;
    int acts_stopped;
    int fbs_stopped;
    int start;
    int stalled_fill;
    route_fill_max = 0;
    acts_before = route_act_forms;
    fbs_before = route_fb_forms;
    wheel_ready_percent = wheel_stalled ? 0 : 100;
    group_ready_percent = group_stalled ? 0 : 100;
    for (int i = 0; i < 64; i++) begin
      // A running output drains its own traffic, so with one output stalled
      // only every fourth activation goes to the running one.
      if (wheel_stalled && group_stalled) begin
        route_activate(i[0]);
      end else begin
        route_activate((i % 4 == 3) ? group_stalled : wheel_stalled);
      end
      step(1);
    end
    step(150);

    stalled_fill = wheel_stalled ? route_fill[1] : route_fill[0];
    acts_stopped = route_act_forms;
    fbs_stopped = route_fb_forms;
    $display("route credit, %s: %0d activations and %0d feedbacks formed, fuller FIFO at %0d",
             name, route_act_forms - acts_before, route_fb_forms - fbs_before, route_fill_max);
    if (stalled_fill != ROUTE_DEPTH || route_forming != 0) begin
      fail($sformatf("route credit, %s: stalled FIFO at %0d with %0d ops forming, expected %0d and 0",
                     name, stalled_fill, route_forming, ROUTE_DEPTH));
    end
    if (route_act_forms == acts_before || route_fb_forms == fbs_before) begin
      fail($sformatf("route credit, %s: a lane formed nothing against the stall", name));
    end
    if (!(act.valid && !act.ready) || feedbacks_waiting() == 0) begin
      fail($sformatf("route credit, %s: no activation or forming feedback left waiting", name));
    end

    step(20);
    if (route_act_forms != acts_stopped || route_fb_forms != fbs_stopped) begin
      fail($sformatf("route credit, %s: ops formed with the stalled FIFO full", name));
    end

    wheel_ready_percent = 100;
    group_ready_percent = 100;
    start = cycle;
    while ((route_act_forms == acts_stopped || route_fb_forms == fbs_stopped)
           && cycle - start < 200) begin
      step(1);
    end
    $display("route credit, %s: both lanes formed again %0d cycles after the outputs ran", name,
             cycle - start);
    if (cycle - start > Restart) begin
      fail($sformatf("route credit, %s: lanes restarted after %0d cycles, bound %0d", name,
                     cycle - start, Restart));
    end
    step(60);
  endtask

  task automatic case_route_credit();
    localparam int Loop = 24;
    int pick_percent_before = pick_percent;
    int fb_delay_before = fb_delay_max;
    if (!STAND_IN) begin
      return;
    end
    for (int q = 200; q < 200 + Loop; q++) begin
      for (int i = 0; i < 40; i++) begin
        enqueue(queue_t'(q), len_t'(100 + i), 1'b1);
      end
    end
    auto_pick = 1'b1;
    pick_percent = 100;
    picks_per_cycle = 2;
    fb_delay_max = 30;
    step(60);
    route_stall("both outputs", 1'b1, 1'b1);
    route_stall("wheel output", 1'b1, 1'b0);
    route_stall("group output", 1'b0, 1'b1);
    picks_per_cycle = 1;
    pick_percent = pick_percent_before;
    fb_delay_max = fb_delay_before;
    drain(20_000);
  endtask

`ifdef QSTATE_REAL_CALC
  // FULL BUCKET AGAINST THE UNBOUNDED REFERENCE
  // One 1 Mb/s queue with a 16 MiB burst. Every entry of it is compared with
  // dv/calc/calc_ref.c, which keeps absolute times that never wrap.
  function automatic longint unsigned abs_of(time_t t);
    return now_abs - 64'(time_t'(tm.now - t));
  endfunction

  function automatic void ref_op(calc_op_t op);
    longint unsigned tau_after;
    int late;
    tau_after = op.switch_contract ? 64'(op.next_contract.tau) : 64'(op.contract.tau);
    case (op.kind)
      CALC_COMMIT: begin
        unbounded_switch(0, abs_of(op.now), 64'(op.contract.tau), tau_after,
                         64'(op.next_contract.debt_limit));
      end
      CALC_ACTIVATE: begin
        ref_departure = abs_of(op.arrival);
        unbounded_entry(0, abs_of(op.arrival), tau_after, ref_eligible, ref_due);
      end
      CALC_FEEDBACK: begin
        unbounded_departure(0, abs_of(op.departure), ref_eligible, 64'(op.carried_sustain),
                            64'(op.carried_peak), 64'(op.contract.tau), OVERHEAD, late);
        if (late != 0) begin
          ref_late_expected++;
        end
        if (op.switch_contract) begin
          unbounded_switch(0, abs_of(op.now), 64'(op.contract.tau), tau_after,
                           64'(op.next_contract.debt_limit));
        end
        ref_departure = abs_of(op.departure);
        if (op.form_entry) begin
          unbounded_entry(0, abs_of(op.arrival), tau_after, ref_eligible, ref_due);
        end
      end
      default: begin
      end
    endcase
  endfunction

  task automatic jump_to(longint unsigned target);
    if (target > now_abs + 64'(TICKS_PER_CYCLE)) begin
      time_jump = target - now_abs - 64'(TICKS_PER_CYCLE);
      step(1);
      time_jump = 0;
    end
  endtask

  // Back-to-back packets of the reference queue, each leaving at its
  // eligible time
  task automatic ref_burst(int packets);
    ref_at_peak = 0;
    for (int i = 0; i < packets; i++) begin
      enqueue(ref_queue, len_t'(LEN_MAX), 1'b0);
    end
    for (int k = 0; k < packets; k++) begin
      wait_stage(ref_queue, ST_HELD, 400);
      jump_to(ref_eligible);
      pick(ref_queue, 0, 1'b0);
    end
    wait_idle(ref_queue);
  endtask

  task automatic case_full_bucket();
    localparam longint unsigned Sustain = 64'd12_800_000 << 16;  // 1 Mb/s
    localparam longint unsigned Peak = 64'd64 << 16;
    localparam longint unsigned Burst = 64'd1 << 24;
    commit_req_t req;
    longint unsigned burst_packets;
    longint unsigned visits;
    int waited;

    ref_queue = queue_t'(NUM_QUEUES - 3);
    ref_peak_gap = 64'(wire_of(len_t'(LEN_MAX))) * (Peak >> 16);
    unbounded_reset(0);
    ref_active = 1'b1;

    req.queue = ref_queue;
    req.contract.sustain = interval_t'(Sustain);
    req.contract.peak = interval_t'(Peak);
    req.contract.tau = tau_t'((Burst * Sustain) >> FRAC_W);
    req.contract.debt_limit = LIMIT_W'((64'd591_104 * Sustain + 64'hFFFF) >> FRAC_W);
    req.cls = '0;
    req.group = '0;
    commit_pending.push_back(req);
    while (commit_pending.size() != 0) begin
      step(1);
    end
    step(CALC_LAT + 4);
    burst_packets = 64'(req.contract.tau)
        / ((64'(wire_of(len_t'(LEN_MAX))) * (Sustain - Peak)) >> FRAC_W);

    ref_burst(int'(burst_packets) + 30);
    $display("full bucket: first burst after reset %0d packets at the peak interval, %0d expected",
             ref_at_peak, burst_packets);
    if (longint'(ref_at_peak) < longint'(burst_packets) - 1) begin
      fail("full bucket: first burst after reset cut short");
    end

    // TDT is tau ahead of the last departure. Move past it by more than the
    // full guard, let the scrubber visit, then idle across one and a half
    // wraps.
    jump_to(now_abs + 64'd233_000_000_000_000);
    visits = qm[ref_queue].scrubs;
    waited = 0;
    while (qm[ref_queue].scrubs == visits && waited < NUM_QUEUES * SCRUB_PERIOD + 2000) begin
      step(1);
      waited++;
    end
    if (qm[ref_queue].scrubs == visits) begin
      fail("full bucket: scrubber did not visit the queue");
    end
    jump_to(now_abs + (64'd3 << 47));

    ref_burst(int'(burst_packets) + 30);
    $display("full bucket: burst after a long idle %0d packets at the peak interval, %0d entries checked, late %0d of %0d expected",
             ref_at_peak, ref_entries, ref_late_seen, ref_late_expected);
    if (longint'(ref_at_peak) < longint'(burst_packets) - 1) begin
      fail("full bucket: burst after a long idle cut short");
    end
    if (ref_late_seen != ref_late_expected) begin
      fail("full bucket: late events differ from the unbounded reference");
    end
    ref_active = 1'b0;
  endtask
`endif

`ifdef QSTATE_REAL_CALC
  // SAME-QUEUE RUNS AGAINST THE REFERENCE
  // Tracked queues have every write-back and entry compared with
  // dv/calc/calc_ref.c, fed from the testbench's own state: the times it last
  // expected to be written, or those its exact feedback carried.
  typedef struct {
    queue_times_t times;
    contract_t    contract;
    class_t       cls;
    group_t       group;
    gen_t         gen;
  } write_expect_t;

  typedef struct {
    queue_times_t times;
    bit           entry_valid;
    time_t        eligible;
    time_t        due;
    product_t     prod_sustain;
    product_t     prod_peak;
    bit           late;
  } ref_result_t;

  write_expect_t run_writes        [NUM_QUEUES] [$];
  queue_times_t  written           [NUM_QUEUES];
  entry_t        entry_expect      [NUM_QUEUES];
  int            tracked_writes = 0;
  int            tracked_entries = 0;
  int            run_late_seen = 0;

  function automatic ref_result_t ref_calc(calc_op_t op);
    ref_result_t r;
    longint unsigned s_point;
    longint unsigned e_stored;
    longint unsigned d_slack;
    longint unsigned eligible;
    longint unsigned due;
    longint unsigned prod_sustain;
    longint unsigned prod_peak;
    int full;
    int entry_valid;
    int late;
    calc_ref(int'(op.kind), 64'(op.now), 64'(op.departure), 64'(op.arrival), int'(op.wire_len),
             int'(op.overhead), 64'(op.carried_eligible), 64'(op.carried_sustain),
             64'(op.carried_peak), 64'(op.times.s_point), 64'(op.times.e_stored),
             64'(op.times.d_slack), 64'(op.contract.sustain), 64'(op.contract.peak),
             64'(op.contract.tau), 64'(op.contract.debt_limit), int'(op.switch_contract),
             64'(op.next_contract.sustain), 64'(op.next_contract.peak), 64'(op.next_contract.tau),
             64'(op.next_contract.debt_limit), int'(op.form_entry), int'(op.times.full),
             int'(op.entry_out), s_point, e_stored, d_slack, full, entry_valid, eligible, due,
             prod_sustain, prod_peak, late);
    r.times = '{
        s_point: spoint_t'(s_point),
        e_stored: time_t'(e_stored),
        d_slack: time_t'(d_slack),
        full: full != 0
    };
    r.entry_valid = entry_valid != 0;
    r.eligible = time_t'(eligible);
    r.due = time_t'(due);
    r.prod_sustain = product_t'(prod_sustain);
    r.prod_peak = product_t'(prod_peak);
    r.late = late != 0;
    return r;
  endfunction

  // The op's own fields are checked against the model by check_op, so only
  // the times and the time base are replaced here.
  function automatic void track_op(calc_op_t op);
    queue_t      q = op.queue;
    calc_op_t    model_op = op;
    ref_result_t r;
    if (op.kind == CALC_RESUME) begin
      if (exact_sent[q].size() == 0) begin
        return;
      end
      model_op.times = exact_sent[q][0].data.times;
    end else begin
      model_op.times = written[q];
    end
    model_op.now = tm.now;
    r = ref_calc(model_op);
    if (op.kind != CALC_ACTIVATE) begin
      run_writes[q].push_back('{
          times: r.times,
          contract: op.switch_contract ? op.next_contract : op.contract,
          cls: op.cls,
          group: op.group,
          gen: op.gen
      });
    end
    if (r.entry_valid) begin
      entry_expect[q] = '{
          queue: q,
          cls: op.cls,
          group: op.group,
          gen: op.gen,
          wire_len: op.wire_len,
          eligible: r.eligible,
          due: r.due,
          prod_sustain: r.prod_sustain,
          prod_peak: r.prod_peak
      };
    end
  endfunction

  function automatic void track_write();
    queue_t q;
    if (cnt.late_valid && tracked[cnt.late_queue]) begin
      run_late_seen++;
    end
    if (!u_dut.state_write) begin
      return;
    end
    q = u_dut.state_write_queue;
    if (u_dut.sweep_active) begin
      // The sweep leaves a full bucket with S and E_st at the sweep time
      if (!u_dut.state_write_data.times.full || u_dut.state_write_data.times.d_slack != '0
          || u_dut.state_write_data.times.s_point
             != {u_dut.state_write_data.times.e_stored, FRAC_W'(0)}) begin
        fail($sformatf("init sweep wrote queue %0d with a bucket that is not full", q));
      end
      written[q] = u_dut.state_write_data.times;
    end else if (tracked[q]) begin
      write_expect_t e;
      if (run_writes[q].size() == 0) begin
        fail($sformatf("write-back of queue %0d without an op", q));
        return;
      end
      e = run_writes[q].pop_front();
      tracked_writes++;
      if (u_dut.state_write_data.times != e.times) begin
        fail($sformatf(
             "queue %0d wrote S %h E_st %h d %h full %0d, reference %h %h %h %0d", q,
             u_dut.state_write_data.times.s_point, u_dut.state_write_data.times.e_stored,
             u_dut.state_write_data.times.d_slack, u_dut.state_write_data.times.full,
             e.times.s_point, e.times.e_stored, e.times.d_slack, e.times.full));
      end
      if (u_dut.state_write_data.contract != e.contract || u_dut.state_write_data.cls != e.cls
          || u_dut.state_write_data.group != e.group || u_dut.state_write_data.gen != e.gen) begin
        fail($sformatf("queue %0d wrote the wrong contract, class, group or generation", q));
      end
      if (seed.data.s_point != e.times.s_point || seed.data.full != e.times.full
          || seed.data.tau != e.contract.tau || seed.data.sustain != e.contract.sustain
          || seed.data.peak != e.contract.peak) begin
        fail($sformatf("run seed of queue %0d differs from the reference", q));
      end
      written[q] = e.times;
    end else begin
      written[q] = u_dut.state_write_data.times;
    end
  endfunction

  function automatic void check_tracked_entry(entry_t entry);
    entry_t e = entry_expect[entry.queue];
    tracked_entries++;
    if (entry.eligible != e.eligible || entry.due != e.due || entry.prod_sustain != e.prod_sustain
        || entry.prod_peak != e.prod_peak) begin
      fail($sformatf("queue %0d entry E %h D %h, reference %h %h", entry.queue, entry.eligible,
                     entry.due, e.eligible, e.due));
    end
  endfunction

  // Exact state after a departure, as the stamp unit forms it for a run
  function automatic ref_result_t exact_after(queue_times_t start, contract_t c,
                                              time_t departure, time_t eligible,
                                              product_t sustain, product_t peak);
    calc_op_t op = '0;
    op.kind = CALC_FEEDBACK;
    op.now = tm.now;
    op.departure = departure;
    op.arrival = departure;
    op.overhead = OVERHEAD_W'(OVERHEAD);
    op.carried_eligible = eligible;
    op.carried_sustain = sustain;
    op.carried_peak = peak;
    op.times = start;
    op.contract = c;
    op.next_contract = c;
    return ref_calc(op);
  endfunction

  // A contract whose products keep a run's times within a few seconds of now
  function automatic commit_req_t run_commit(queue_t q);
    commit_req_t req = random_commit(q);
    longint unsigned sustain;
    longint unsigned peak;
    longint unsigned burst;
    sustain = longint'(INTERVAL_MIN) + ({32'($urandom_range(20_000)), 16'($urandom())});
    peak = longint'(INTERVAL_MIN) + (sustain - longint'(INTERVAL_MIN)) / $urandom_range(1, 16);
    burst = ($urandom_range(3) == 0) ? 0 : $urandom_range(0, 1 << 24);
    req.contract.sustain = interval_t'(sustain);
    req.contract.peak = interval_t'(peak);
    req.contract.tau = tau_t'((burst * sustain) >> FRAC_W);
    req.contract.debt_limit = LIMIT_W'((64'd591_104 * sustain + 64'hFFFF) >> FRAC_W);
    return req;
  endfunction

  typedef enum {
    END_FINAL,  // final feedback, packets left
    END_RUN_END,  // run-end op after the last run feedback
    END_EMPTY,  // final feedback that empties the queue
    END_MARKED  // final feedback that empties the queue after a new arrival
  } run_end_e;

  int ending_seen[2][4];
  int run_episodes = 0;

  task automatic run_slot(int slot, bit active, queue_t q);
    run.active[slot] = active;
    run.queue[slot] = q;
  endtask

  task automatic arrive_later(queue_t q, int delay);
    step(delay);
    enqueue(q, len_t'($urandom_range(LEN_MIN, 1500)), 1'b0);
  endtask

  task automatic release_slot_later(int slot, int delay);
    step(delay);
    run.active[slot] = 1'b0;
  endtask

  task automatic commit_later(queue_t q, int delay);
    step(delay);
    commit_pending.push_back(run_commit(q));
  endtask

  task automatic status_later(queue_t q, int delay);
    step(delay);
    status_pending.push_back(q);
  endtask

  // One run of a queue: every packet after the entry's pick departs from the
  // run slot, spacing cycles apart, and the run ends as asked. Commits and
  // status reads of the queue arrive during the run.
  task automatic run_episode(queue_t q, int slot, int spacing, int packets, run_end_e ending,
                             bit hold_slot, bit show_slot);
    queue_times_t times;
    contract_t    c;
    gen_t         gen;
    time_t        eligible;
    product_t     sustain;
    product_t     peak;
    int           due;
    int           last_due;
    int           waited;
    int           needed;

    needed = packets + ((ending inside {END_FINAL, END_RUN_END}) ? 1 : 0);
    if (qm[q].stage == ST_NONE || lists[q].size() < needed) begin
      for (int i = lists[q].size(); i < needed; i++) begin
        enqueue(q, len_t'($urandom_range(LEN_MIN, (i % 3 == 0) ? LEN_MAX : 256)), 1'b0);
      end
    end
    if (ending inside {END_EMPTY, END_MARKED}) begin
      packets = lists[q].size();
    end
    wait_stage(q, ST_HELD, 400);
    if (qm[q].stage != ST_HELD) begin
      return;
    end
    foreach (held_queues[i]) begin
      if (held_queues[i] == q) begin
        held_queues.delete(i);
        break;
      end
    end
    qm[q].stage = ST_PICKED;
    run_episodes++;
    ending_seen[spacing-1][int'(ending)]++;

    times = written[q];
    c = qm[q].contract;
    gen = qm[q].held.gen;
    eligible = qm[q].held.eligible;
    sustain = qm[q].held.prod_sustain;
    peak = qm[q].held.prod_peak;
    if (show_slot) begin
      run_slot(slot, 1'b1, q);
    end

    due = cycle + 2;
    for (int j = 0; j < packets; j++) begin
      packet_t     head;
      feedback_t   data;
      ref_result_t after;
      time_t       earliest;
      time_t       departure;
      head = lists[q].pop_front();
      earliest = tm.now + time_t'((due - cycle) * TICKS_PER_CYCLE);
      departure = (time_diff(eligible, earliest) > 0) ? eligible : earliest;
      departure = departure + time_t'($urandom_range(3000));
      if ($urandom_range(7) == 0) begin
        departure = departure + time_t'(800_000);
      end
      after = exact_after(times, c, departure, eligible, sustain, peak);

      data = '0;
      data.queue = q;
      data.gen = gen;
      data.departure = departure;
      data.eligible = eligible;
      data.prod_sustain = sustain;
      data.prod_peak = peak;
      data.last = lists[q].size() == 0;
      data.next_len = data.last ? '0 : lists[q][0].len;
      data.exact = 1'b1;
      data.run = !(j == packets - 1 && ending != END_RUN_END);
      data.times = after.times;
      data.late = after.late;

      // A gap before the last three feedbacks lets a new arrival mark the
      // queue while run feedbacks of it are still to come.
      if (ending == END_MARKED && j == packets - 3 && packets >= 3) begin
        fork
          arrive_later(q, due - cycle + CALC_LAT + 4);
        join_none
        due += CALC_LAT + 8;
      end
      fb_plan.push_back('{due: due, data: data});
      departures++;
      last_due = due;
      due += spacing;

      times = after.times;
      eligible = after.times.e_stored;
      if (!data.last) begin
        sustain = product_t'(64'(wire_of(lists[q][0].len)) * 64'(c.sustain));
        peak = product_t'(64'(wire_of(lists[q][0].len)) * 64'(c.peak));
      end
    end
    if (ending == END_MARKED && packets < 3) begin
      fork
        arrive_later(q, 1);
      join_none
    end

    if (ending == END_RUN_END) begin
      feedback_t data = '0;
      data.queue = q;
      data.gen = gen;
      data.departure = time_t'({$urandom(), $urandom()});
      data.next_len = lists[q][0].len;
      data.exact = 1'b1;
      data.run_end = 1'b1;
      data.times = times;
      data.late = $urandom_range(1);  // no departure, so never counted
      fb_plan.push_back('{due: due, data: data});
      last_due = due;
    end

    if (show_slot && !hold_slot) begin
      fork
        release_slot_later(slot, (last_due - cycle > 8) ? last_due - cycle - 8 : 1);
      join_none
    end
    if ($urandom_range(1) == 0) begin
      fork
        commit_later(q, $urandom_range(last_due - cycle + 2));
      join_none
    end
    if ($urandom_range(3) != 0) begin
      fork
        status_later(q, $urandom_range(last_due - cycle + 2));
      join_none
    end

    // The episode ends when its last op has issued and the next entry, if
    // any, is out
    waited = 0;
    while (cycle <= last_due + 2 || exact_sent[q].size() != 0 || qm[q].stage == ST_PICKED
           || qm[q].stage == ST_FORMING || commit_pending.size() != 0 || status_busy
           || status_pending.size() != 0) begin
      step(1);
      if (++waited > 2000) begin
        fail($sformatf("run of queue %0d did not end", q));
        return;
      end
    end
  endtask

  // With until_visit the phase lasts until the scrubber has moved past the
  // queue, by a visit or by passing over it. Without show_slot the slot is
  // never shown, as for the feedbacks left after a run has ended.
  task automatic run_phase(queue_t q, int slot, bit hold_slot, bit show_slot, int min_episodes,
                           bit until_visit);
    int episode = 0;
    longint unsigned visits = qm[q].scrubs;
    while (episode < min_episodes
           || (until_visit && u_dut.scrub_queue <= q && qm[q].scrubs == visits)) begin
      automatic int spacing = 1 + (episode % 2);
      automatic run_end_e ending = run_end_e'((episode / 2) % 4);
      run_episode(q, slot, spacing, $urandom_range(3, 30), ending, hold_slot, show_slot);
      episode++;
      if (episode > 400) begin
        fail($sformatf("scrubber never reached queue %0d", q));
        break;
      end
    end
  endtask

  task automatic case_runs();
    localparam queue_t SkipQueue = 1;  // its slot is held through its scrub visit
    localparam queue_t WaitQueue = 2;  // its slot is released while feedbacks are in flight
    localparam queue_t OtherQueue = 3;  // only in another slot, so the scrubber passes it
    int skips_before;

    tracked[SkipQueue] = 1'b1;
    tracked[WaitQueue] = 1'b1;
    for (int q = SkipQueue; q <= WaitQueue; q++) begin
      commit_pending.push_back(run_commit(queue_t'(q)));
      while (commit_pending.size() != 0) begin
        step(1);
      end
      step(CALC_LAT + 4);
    end

    // Other slots hold queues nobody sends, one of them next in the sweep
    run_slot(5, 1'b1, OtherQueue);
    run_slot(9, 1'b1, queue_t'(NUM_QUEUES - 2));
    run_slot(15, 1'b1, queue_t'(NUM_QUEUES - 7));

    skips_before = scrub_skips;
    run_phase(SkipQueue, 0, 1'b1, 1'b1, 8, 1'b1);
    run_slot(0, 1'b0, SkipQueue);
    run_phase(WaitQueue, 0, 1'b0, 1'b0, 8, 1'b1);
    if (qm[SkipQueue].scrubs != 0 || scrub_skips == skips_before || scrub_next <= WaitQueue) begin
      fail("runs: the queue with an active slot was scrubbed, or not passed over");
    end
    run_phase(WaitQueue, 0, 1'b0, 1'b1, 8, 1'b0);
    run_phase(SkipQueue, 1, 1'b0, 1'b1, 8, 1'b0);
    run_slot(5, 1'b0, OtherQueue);
    run_slot(9, 1'b0, '0);
    run_slot(15, 1'b0, '0);
    step(50);

    $display("runs: %0d episodes, %0d run ops, %0d final feedbacks, %0d run-end ops, %0d entries (%0d from a mark), %0d commits applied",
             run_episodes, run_ops, final_ops, run_end_ops, resume_forms, resume_marks,
             resume_switches);
    $display("runs: %0d write-backs and %0d entries against the reference, late %0d of %0d, %0d seed writes",
             tracked_writes, tracked_entries, run_late_seen, run_late_expected, seed_writes);
    $display("runs: longest commit wait %0d cycles, status wait %0d cycles, %0d scrub skips, %0d scrubs of the run queue, %0d cycles a scrub waited for them",
             commit_wait_max, status_wait_max, scrub_skips - skips_before, qm[WaitQueue].scrubs,
             scrub_run_waits);
    for (int s = 0; s < 2; s++) begin
      for (int e = 0; e < 4; e++) begin
        if (ending_seen[s][e] == 0) begin
          fail($sformatf("runs: no %s ending with feedbacks every %0d cycles",
                         run_end_e'(e), s + 1));
        end
      end
    end
    if (commit_wait_max > 7 || status_wait_max > 7) begin
      fail("runs: a commit or status read waited more than seven cycles");
    end
    if (run_late_seen != run_late_expected || run_late_expected == 0) begin
      fail("runs: late events differ from the reference, or none was tried");
    end
    if (qm[WaitQueue].scrubs == 0 || scrub_run_waits == 0) begin
      fail("runs: no scrub of a run queue waited for its feedbacks");
    end
    if (resume_marks == 0 || resume_switches == 0 || run_ops < 200) begin
      fail("runs: a case was not reached");
    end
  endtask
`endif

  task automatic random_traffic(int cycles, int enqueue_percent, int commit_percent);
    auto_pick = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      step(1);
      if ($urandom_range(99) < enqueue_percent) begin
        enqueue(queue_t'($urandom_range(NUM_QUEUES - 1)), len_t'($urandom_range(LEN_MIN, LEN_MAX)),
                $urandom_range(1));
      end
      if ($urandom_range(999) < commit_percent && commit_pending.size() == 0) begin
        commit_pending.push_back(random_commit(queue_t'($urandom_range(NUM_QUEUES - 1))));
      end
      if ($urandom_range(999) < commit_percent && status_pending.size() == 0 && !status_busy) begin
        status_pending.push_back(queue_t'($urandom_range(NUM_QUEUES - 1)));
      end
      if (i % 500 == 0) begin
        wheel_ready_percent = $urandom_range(20, 100);
        group_ready_percent = $urandom_range(20, 100);
        fb_delay_max = $urandom_range(0, 20);
        pick_percent = $urandom_range(20, 100);
      end
    end
  endtask

  // MAIN
  initial begin
    void'($urandom(SEED));
    model_reset();

    do_reset(1'b1);
    drain(2000);

`ifdef QSTATE_REAL_CALC
    // Same-queue runs alone
    if ($test$plusargs("runs")) begin
      case_runs();
      if (errors == 0) begin
        $display("PASS qstate runs");
        $finish;
      end else begin
        $display("FAIL qstate runs: %0d errors", errors);
        $fatal(1);
      end
    end
`endif

    // Lane rates alone, against the target of one op per cycle
    if ($test$plusargs("exact_rate")) begin
      exact_rate = 1'b1;
      case_r6();
      case_dual_rate();
      if (errors == 0) begin
        $display("PASS qstate rate");
        $finish;
      end else begin
        $display("FAIL qstate rate: %0d errors", errors);
        $fatal(1);
      end
    end

    case_idle();
    case_backlog();
    for (int offset = -20; offset <= 20; offset++) begin
      case_r4(queue_t'(10 + (offset & 7)), offset);
    end
    case_commit();
    case_back_to_back();
    case_credit();
    case_rate();
    case_contention();
    case_r6();
    case_dual_rate();
    case_scrub_collision();
    case_collision_flow();
    case_route_credit();

    random_traffic(20_000, 60, 20);
    drain(20_000);

    // Reset in mid-traffic
    random_traffic(3_000, 80, 20);
    do_reset(1'b1);
    random_traffic(10_000, 60, 20);
    drain(20_000);

`ifdef CBTM_REDUCED
    // Long light traffic so that the scrubber visits every queue
    random_traffic(NUM_QUEUES * SCRUB_PERIOD + 2 * SCRUB_PERIOD, 5, 2);
    drain(20_000);
    if (scrub_visited != '1) begin
      fail($sformatf("scrub visited %0d of %0d queues", $countones(scrub_visited), NUM_QUEUES));
    end
`else
    // A full scrub round takes 8.4 million cycles here, so only the order and
    // spacing of the first visits are checked.
    random_traffic(64 * SCRUB_PERIOD, 5, 2);
    drain(20_000);
    if (scrub_seen < 60) begin
      fail($sformatf("only %0d scrubs in %0d cycles", scrub_seen, 64 * SCRUB_PERIOD));
    end
`endif
    if (scrub_max_gap > SCRUB_PERIOD + 300) begin
      fail($sformatf("scrub gap of %0d cycles", scrub_max_gap));
    end

`ifdef QSTATE_REAL_CALC
    do_reset(1'b0);
    case_full_bucket();
`endif

    $display("enqueues %0d, entries %0d, departures %0d, scrubs %0d (max gap %0d), late %0d",
             enqueues, entries, departures, scrub_seen, scrub_max_gap, late_seen);
    $display("scrubs replaced by a feedback %0d, activations used after the feedback %0d, longest arrival to activation op %0d cycles",
             superseded_scrubs, late_activations, act_use_max);
    if (errors == 0) begin
      $display("PASS qstate");
      $finish;
    end else begin
      $display("FAIL qstate: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule

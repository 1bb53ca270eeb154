// Queue state table with its write path, activation path and scrubber.
module cbtm_qstate
  import cbtm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          cbtm_act_if.sink        act,
          cbtm_feedback_if.sink   fb,
          cbtm_calc_if.table_side calc,
          cbtm_calc_if.table_side calc_activate,
          cbtm_entry_if.source    to_wheel,
          cbtm_entry_if.source    to_group,
          cbtm_count_if.qstate    cnt,
          cbtm_cfg_if.qstate      cfg,
          cbtm_time_if.user       tm,
          cbtm_run_if.qstate      run,
          cbtm_seed_if.source     seed
);

  localparam int CALC_LAT = CALC_LATENCY;
  localparam int ENTRY_FIFO_DEPTH = 2 * (CALC_LAT + 6);
  localparam int HOLD_SLOTS = CALC_LAT + 2;  // stage 1, calculator, grant
  localparam int FB_CNT_W = $clog2(FEEDBACK_DEPTH + 1);
  localparam queue_t LAST_QUEUE = queue_t'(NUM_QUEUES - 1);

  // STATE WORDS
  typedef struct packed {
    queue_times_t times;
    contract_t    contract;
    class_t       cls;
    group_t       group;
    gen_t         gen;
  } state_word_t;

  typedef enum logic [2:0] {
    WP_NONE,
    WP_FEEDBACK,
    WP_COMMIT,
    WP_STATUS,
    WP_SCRUB
  } wp_sel_e;

  // INIT SWEEP
  logic   sweep_active;
  queue_t sweep_queue;
  logic   init_done;
  logic   live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_queue  <= '0;
      init_done    <= 1'b0;
    end else if (sweep_active) begin
      sweep_queue <= sweep_queue + 1'b1;
      if (sweep_queue == LAST_QUEUE) begin
        sweep_active <= 1'b0;
        init_done    <= 1'b1;
      end
    end
  end

  assign live = init_done && cfg.sys_ready;
  assign cfg.qstate_init_done = init_done;

  // PER-QUEUE FLAGS
  logic   [NUM_QUEUES-1:0] entry_out;
  logic   [NUM_QUEUES-1:0] arrival_mark;
  logic   [NUM_QUEUES-1:0] commit_pending;

  // IN-FLIGHT OPS
  logic                    flight_valid   [CALC_LAT+1];
  queue_t                  flight_queue   [CALC_LAT+1];
  logic                    flight_run     [CALC_LAT+1];

  // Run feedbacks can be left out, because they write only times
  function automatic logic in_flight(queue_t queue, logic count_runs);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < CALC_LAT + 1; i++) begin
      hit = hit || (flight_valid[i] && (flight_queue[i] == queue)
          && (count_runs || !flight_run[i]));
    end
    return hit;
  endfunction

  // WRITE-BACK
  logic                     wb_valid;
  logic                     wb_clear_out;
  logic                     wb_late;
  queue_t                   wb_queue;
  contract_t                wb_contract;
  class_t                   wb_cls;
  group_t                   wb_group;
  gen_t                     wb_gen;

  // FEEDBACK FIFO
  // Dispatch sends feedback only against credit, so the FIFO always has room
  // when feedback arrives. An empty FIFO hands the arriving feedback to the
  // arbiter in its own cycle, and stores it only when it is not granted.
  logic      [FB_CNT_W-1:0] fb_count;
  logic                     fb_push;
  logic                     fb_space;
  logic                     fb_stored_valid;
  feedback_t                fb_stored;
  logic                     fb_head_valid;
  feedback_t                fb_head;
  logic                     fb_grant;

  assign fb_push = fb.valid && fb_space && ((fb_count != '0) || !fb_grant);
  assign fb_head_valid = fb_stored_valid || fb.valid;
  assign fb_head = fb_stored_valid ? fb_stored : fb.data;

  cbtm_fifo #(
      .WIDTH($bits(feedback_t)),
      .DEPTH(FEEDBACK_DEPTH)
  ) u_fb_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fb_push),
      .in_ready (fb_space),
      .in_data  (fb.data),
      .out_valid(fb_stored_valid),
      .out_ready(fb_grant),
      .out_data (fb_stored),
      .count    (fb_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb.release_credit <= 1'b0;
    end else begin
      fb.release_credit <= fb_grant;
    end
  end

  // STATUS REQUEST
  logic   status_valid;
  queue_t status_queue;
  logic   status_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_valid <= 1'b0;
    end else if (cfg.queue_status_req) begin
      status_valid <= 1'b1;
    end else if (status_grant) begin
      status_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg.queue_status_req) begin
      status_queue <= cfg.queue_status_queue;
    end
  end

  // SCRUBBER
  logic scrub_request;
  logic scrub_urgent;
  queue_t scrub_queue;
  logic scrub_grant;

  logic run_active[RUN_SLOTS];
  queue_t run_queue[RUN_SLOTS];

  always_comb begin
    for (int i = 0; i < RUN_SLOTS; i++) begin
      run_active[i] = run.active[i];
      run_queue[i]  = run.queue[i];
    end
  end

  cbtm_qstate_scrub u_scrub (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (live),
      .grant     (scrub_grant),
      .run_active(run_active),
      .run_queue (run_queue),
      .request   (scrub_request),
      .urgent    (scrub_urgent),
      .queue     (scrub_queue)
  );

  // CREDIT AND ROUTING
  logic credit_one;
  logic credit_two;
  logic reserve_activate;
  logic reserve_write;

  cbtm_qstate_route #(
      .DEPTH(ENTRY_FIFO_DEPTH)
  ) u_route (
      .clk             (clk),
      .rst_n           (rst_n),
      .reserve_activate(reserve_activate),
      .reserve_write   (reserve_write),
      .credit_one      (credit_one),
      .credit_two      (credit_two),
      .activate_valid  (calc_activate.res_valid && calc_activate.res.entry_valid),
      .activate_entry  (calc_activate.res.entry),
      .write_valid     (calc.res_valid && calc.res.entry_valid),
      .write_entry     (calc.res.entry),
      .now             (tm.now),
      .release_lead    (cfg.global_cfg.release_lead),
      .to_wheel        (to_wheel),
      .to_group        (to_group)
  );

  // REQUESTS
  logic    commit_busy;
  logic    status_busy;
  logic    scrub_busy;

  logic    act_take;
  logic    act_mark;
  logic    act_waiting;
  act_t    act_packet;
  logic    act_credit;

  queue_t  fb_queue;
  logic    fb_run;
  logic    fb_form;
  logic    fb_credit;
  logic    fb_forming;
  logic    fb_turn;
  logic    fb_want;

  queue_t  commit_queue;
  logic    commit_hold;
  logic    commit_want;
  logic    commit_grant;

  logic    status_want;
  logic    scrub_want;

  wp_sel_e wp_grant;

  assign fb_queue = fb_head.queue;
  assign commit_queue = cfg.queue_commit.queue;

  // A feedback never waits for another op of its queue. A scrub issued before
  // it writes back first, and the feedback result, computed from the state
  // before the scrub, replaces it. A scrub waits while any write-path op of its
  // queue is in flight, so that it never writes over a newer result. Commits
  // and status reads pass run feedbacks, which leave the contract, generation
  // and pending flag as they are.
  always_comb begin
    commit_busy = in_flight(commit_queue, 1'b0);
    status_busy = in_flight(status_queue, 1'b0);
    scrub_busy  = in_flight(scrub_queue, 1'b1);
  end

  // A run feedback forms no entry and keeps the arrival mark and a pending
  // commit for the final feedback of its run.
  assign fb_run = fb_head.run;
  assign fb_form = !fb_run && (!fb_head.last || arrival_mark[fb_queue]);
  assign fb_forming = live && fb_head_valid && fb_form;

  // CREDIT SHARING
  // With room for one entry only, the lanes take the credit in turn, because
  // an activation every cycle would otherwise starve forming feedback. The
  // feedback side counts a waiting activation as a claim, so that its grant
  // does not wait for the activation decision.
  assign act_credit = credit_two || (credit_one && !(fb_turn && fb_forming));
  assign fb_credit = credit_two || (credit_one && (fb_turn || !act_waiting));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_turn <= 1'b0;
    end else if (!credit_two && reserve_write) begin
      fb_turn <= 1'b0;
    end else if (!credit_two && reserve_activate) begin
      fb_turn <= 1'b1;
    end
  end

  assign fb_want = live && fb_head_valid && (!fb_form || fb_credit);

  assign commit_hold = entry_out[commit_queue];
  assign commit_want = live && cfg.queue_commit_valid && !commit_busy;

  assign status_want = live && status_valid && !status_busy;
  assign scrub_want = live && scrub_request && !scrub_busy;

  // WRITE-PATH ARBITER
  // Commits and status reads are rare and go first. The scrubber waits for a
  // free cycle unless it has waited too long.
  always_comb begin
    if (scrub_want && scrub_urgent) wp_grant = WP_SCRUB;
    else if (commit_want) wp_grant = WP_COMMIT;
    else if (status_want) wp_grant = WP_STATUS;
    else if (fb_want) wp_grant = WP_FEEDBACK;
    else if (scrub_want) wp_grant = WP_SCRUB;
    else wp_grant = WP_NONE;
  end

  assign fb_grant = (wp_grant == WP_FEEDBACK);
  assign commit_grant = (wp_grant == WP_COMMIT);
  assign status_grant = (wp_grant == WP_STATUS);
  assign scrub_grant = (wp_grant == WP_SCRUB);
  assign cfg.queue_commit_ready = commit_grant;
  assign reserve_activate = act_take;
  assign reserve_write = fb_grant && fb_form;

  // FLAG UPDATES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_out      <= '0;
      arrival_mark   <= '0;
      commit_pending <= '0;
    end else begin
      if (act_take) begin
        entry_out[act_packet.queue] <= 1'b1;
      end
      if (wb_valid && wb_clear_out) begin
        entry_out[wb_queue] <= 1'b0;
      end
      if (act_mark) begin
        arrival_mark[act_packet.queue] <= 1'b1;
      end
      if (fb_grant && !fb_run) begin
        arrival_mark[fb_queue]   <= 1'b0;
        commit_pending[fb_queue] <= 1'b0;
      end
      if (commit_grant && commit_hold) begin
        commit_pending[commit_queue] <= 1'b1;
      end
    end
  end

  // STATE RAMS
  // Copy 1 serves the write path and copy 2 serves activations. Both are
  // written together.
  queue_t      read_queue;
  logic        read_copy1;
  state_word_t copy1_data;
  state_word_t copy2_data;
  logic        state_write;
  queue_t      state_write_queue;
  state_word_t state_write_data;

  always_comb begin
    case (wp_grant)
      WP_COMMIT: read_queue = commit_queue;
      WP_STATUS: read_queue = status_queue;
      WP_SCRUB: read_queue = scrub_queue;
      WP_FEEDBACK, WP_NONE: read_queue = fb_queue;
      default: read_queue = fb_queue;
    endcase
  end

  assign read_copy1 = fb_grant || scrub_grant || status_grant || (commit_grant && !commit_hold);

  always_comb begin
    state_write = sweep_active || wb_valid;
    state_write_queue = sweep_active ? sweep_queue : calc.res.queue;
    // Reset leaves every bucket full
    state_write_data = '0;
    state_write_data.times.s_point = {tm.now, FRAC_W'(0)};
    state_write_data.times.e_stored = tm.now;
    state_write_data.times.full = 1'b1;
    if (!sweep_active) begin
      state_write_data = '{
          times: calc.res.times,
          contract: wb_contract,
          cls: wb_cls,
          group: wb_group,
          gen: wb_gen
      };
    end
  end

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(state_word_t))
  ) u_state_copy1 (
      .clk    (clk),
      .wr_en  (state_write),
      .wr_addr(state_write_queue),
      .wr_data(state_write_data),
      .rd_en  (read_copy1),
      .rd_addr(read_queue),
      .rd_data(copy1_data)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(state_word_t))
  ) u_state_copy2 (
      .clk    (clk),
      .wr_en  (state_write),
      .wr_addr(state_write_queue),
      .wr_data(state_write_data),
      .rd_en  (act_take),
      .rd_addr(act_packet.queue),
      .rd_data(copy2_data)
  );

  // RUN SEED
  // Dispatch keeps a third copy of the bucket state and contract, written
  // with the two copies here.
  // A run must not start on a queue whose commit waits for its next feedback
  always_ff @(posedge clk) begin
    seed.pending <= commit_pending[seed.pending_queue];
  end

  assign seed.valid = state_write;
  assign seed.queue = state_write_queue;
  assign seed.data = '{
          s_point: state_write_data.times.s_point,
          full: state_write_data.times.full,
          tau: state_write_data.contract.tau,
          sustain: state_write_data.contract.sustain,
          peak: state_write_data.contract.peak
      };

  // STATUS ANSWER
  logic s1_status;
  logic s1_status_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_status <= 1'b0;
    end else begin
      s1_status <= status_grant;
    end
  end

  always_ff @(posedge clk) begin
    s1_status_pending <= commit_pending[status_queue];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.queue_status_valid <= 1'b0;
    end else begin
      cfg.queue_status_valid <= s1_status;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_status) begin
      cfg.queue_status_pending <= s1_status_pending;
      cfg.queue_status_gen     <= copy1_data.gen;
    end
  end

  // WRITE-PATH ISSUE
  cbtm_qstate_issue #(
      .CALC_LAT(CALC_LAT)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (read_copy1 && !status_grant),
      .fb_grant     (fb_grant),
      .commit_grant (commit_grant),
      .scrub_grant  (scrub_grant),
      .read_queue   (read_queue),
      .fb_queue     (fb_queue),
      .fb_departure (fb_head.departure),
      .fb_eligible  (fb_head.eligible),
      .fb_sustain   (fb_head.prod_sustain),
      .fb_peak      (fb_head.prod_peak),
      .fb_last      (fb_head.last),
      .fb_next_len  (fb_head.next_len),
      .fb_form      (fb_form),
      .fb_marked    (arrival_mark[fb_queue]),
      .fb_switch    (commit_pending[fb_queue]),
      .fb_exact     (fb_head.exact),
      .fb_run       (fb_run),
      .fb_late      (fb_head.exact && fb_head.late && !fb_head.run_end),
      .fb_times     (fb_head.times),
      .commit       (cfg.queue_commit),
      .pending_write(commit_grant && commit_hold),
      .mark         (act_mark),
      .packet       (act_packet),
      .times        (copy1_data.times),
      .contract     (copy1_data.contract),
      .cls          (copy1_data.cls),
      .group        (copy1_data.group),
      .gen          (copy1_data.gen),
      .entry_out    (entry_out),
      .now          (tm.now),
      .overhead     (cfg.global_cfg.overhead),
      .op_valid     (calc.op_valid),
      .op           (calc.op),
      .flight_valid (flight_valid),
      .flight_queue (flight_queue),
      .flight_run   (flight_run),
      .wb_valid     (wb_valid),
      .wb_clear_out (wb_clear_out),
      .wb_late      (wb_late),
      .wb_queue     (wb_queue),
      .wb_contract  (wb_contract),
      .wb_cls       (wb_cls),
      .wb_group     (wb_group),
      .wb_gen       (wb_gen)
  );

  // ACTIVATION LANE
  // An activation waits for a feedback or commit of its queue that is in
  // flight or granted in the same cycle. A scrub in flight also holds it.
  logic   hold_valid[HOLD_SLOTS];
  queue_t hold_queue[HOLD_SLOTS];

  always_comb begin
    for (int i = 0; i < CALC_LAT + 1; i++) begin
      hold_valid[i] = flight_valid[i];
      hold_queue[i] = flight_queue[i];
    end
    hold_valid[CALC_LAT+1] = fb_grant || commit_grant;
    hold_queue[CALC_LAT+1] = read_queue;
  end

  cbtm_qstate_activate #(
      .HOLD_SLOTS(HOLD_SLOTS)
  ) u_activate (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (live),
      .act        (act),
      .arrival_out(entry_out[act.data.queue]),
      .hold_valid (hold_valid),
      .hold_queue (hold_queue),
      .credit     (act_credit),
      .waiting    (act_waiting),
      .clear_valid(wb_valid && wb_clear_out),
      .clear_queue(wb_queue),
      .take       (act_take),
      .mark       (act_mark),
      .packet     (act_packet),
      .times      (copy2_data.times),
      .contract   (copy2_data.contract),
      .cls        (copy2_data.cls),
      .group      (copy2_data.group),
      .gen        (copy2_data.gen),
      .now        (tm.now),
      .overhead   (cfg.global_cfg.overhead),
      .op_valid   (calc_activate.op_valid),
      .op         (calc_activate.op)
  );

  // LATE DEPARTURES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.late_event <= 1'b0;
    end else begin
      cfg.late_event <= calc.res_valid
          && (((calc.res.kind == CALC_FEEDBACK) && calc.res.late) || wb_late);
    end
  end

  always_ff @(posedge clk) begin
    cnt.late_queue <= calc.res.queue;
  end

  assign cnt.late_valid = cfg.late_event;

endmodule

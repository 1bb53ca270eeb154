// Dispatch and feedback: picks, descriptor pop, command output and departure reports.
module cbtm_dispatch
  import cbtm_pkg::*;
#(
    parameter int RUN_SLOT_COUNT = RUN_SLOTS_BUILT
) (
    input  logic                             clk,
    input  logic                             rst_n,
           cbtm_sched_entry_if.sink          picked,
           cbtm_return_if.source             returned,
           cbtm_pop_if.client                pop,
           cbtm_axis_if.source               disp,
    output logic                             dep_valid,
    output logic                      [15:0] dep_queue,
    output logic                      [47:0] dep_time,
           cbtm_feedback_if.source           fb,
           cbtm_count_if.dispatch            cnt,
           cbtm_group_if.dispatch            grp,
           cbtm_wire_if.dispatch             wire_link,
           cbtm_cfg_if.dispatch              cfg,
           cbtm_time_if.user                 tm,
           cbtm_seed_if.sink                 seed,
           cbtm_run_if.source                run
);

  localparam int CAPACITY = 8;  // picked and not yet presented
  localparam int FLIGHT_W = $clog2(CAPACITY + 1);
  localparam int CREDIT_W = $clog2(FEEDBACK_DEPTH + 1);
  localparam int CHECK_LATENCY = 3;
  localparam logic [FLIGHT_W-1:0] CAPACITY_COUNT = FLIGHT_W'(CAPACITY);
  localparam logic [CREDIT_W-1:0] CREDIT_LIMIT = CREDIT_W'(FEEDBACK_DEPTH);

  logic handshake;
  logic out_valid;
  logic out_lane;
  logic out_ring;
  run_slot_t out_slot;
  logic load;
  logic load_ready;
  logic load_idle;
  logic [FLIGHT_W-1:0] in_flight;
  logic [CREDIT_W-1:0] credit_used;

  // PICK
  // An entry that dispatch returned to its heap brings its popped descriptor
  // back with it and is not popped again. A run slot wins against the root
  // on a more urgent class or a smaller due date, and the root then stays.
  logic         base_ok;
  logic         take_ok;
  logic         run_ok;
  logic         run_select;
  logic         run_fire;
  logic         heap_fire;
  logic         fire;
  logic         carried;
  logic         pop_open;
  logic         runs_busy;
  logic         end_go;
  logic         end_valid;
  feedback_t    end_data;
  sched_entry_t pick_data;
  run_command_t pick_run;

  logic         best_valid;
  run_slot_t    best_slot;
  class_t       best_class;
  time_t        best_due;
  entry_t       best_entry;
  handle_t      best_handle;
  len_t         best_len;
  logic         best_link_valid;
  desc_t        best_link;
  len_t         best_next_len;

  assign base_ok = cfg.sys_ready && wire_link.pick_allowed && !tm.stop
      && (in_flight < CAPACITY_COUNT)
      && (credit_used < CREDIT_LIMIT - CREDIT_W'(runs_busy));
  assign take_ok = base_ok && !tm.class_paused[picked.data.entry.cls];
  assign run_ok = base_ok && !tm.class_paused[best_class];
  assign run_select = best_valid && (!picked.valid || (best_class < picked.data.entry.cls)
      || (best_class == picked.data.entry.cls
          && time_diff(picked.data.entry.due, best_due) > 0));
  // The store gives the RAMs of a head pop to a waiting slot read in a cycle
  // that it flags ahead, and a pick that needs a head pop waits for the next
  // one. The request is then never refused, so nothing is withdrawn when the
  // root or the best slot changes.
  assign carried = picked.data.desc.valid;
  assign pop_open = !(pop.req_kind == POP_HEAD && pop.head_stall);
  assign pop.req_valid = pop_open && (run_select ? run_ok : (picked.valid && take_ok && !carried));
  assign pop.req_queue = run_select ? best_entry.queue : picked.data.entry.queue;
  assign pop.req_kind = (run_select && best_link_valid) ? POP_RELEASE : POP_HEAD;
  assign pop.req_link = best_link;
  assign picked.ready = !run_select && take_ok && (carried || (pop_open && pop.req_ready));
  assign heap_fire = picked.valid && picked.ready;
  assign run_fire = run_select && run_ok && pop_open && pop.req_ready;
  assign fire = heap_fire || run_fire;

  always_comb begin
    pick_data = picked.data;
    pick_run  = '0;
    if (run_select) begin
      pick_data = '{entry: best_entry, tie: '0, charge: '0, desc: '0};
      pick_run = '{
          lane: 1'b1,
          ring: 1'b1,
          slot: best_slot,
          handle: best_handle,
          len: best_len,
          released: best_link_valid,
          next_len: best_next_len
      };
    end
  end

  assign grp.check_valid = fire;
  assign grp.check_group = pick_data.entry.group;
  assign grp.check_wire = pick_data.entry.wire_len;
  assign wire_link.reserve_valid = fire;
  assign wire_link.reserve_wire = pick_data.entry.wire_len;

  // Entries travel beside the group lookup, which answers a fixed three
  // cycles after the pick.
  sched_entry_t lookup_pick[CHECK_LATENCY];
  run_command_t lookup_run [CHECK_LATENCY];
  logic         lookup_fire[CHECK_LATENCY];

  always_ff @(posedge clk) begin
    lookup_pick[0] <= pick_data;
    lookup_run[0]  <= pick_run;
    for (int i = 1; i < CHECK_LATENCY; i++) begin
      lookup_pick[i] <= lookup_pick[i-1];
      lookup_run[i]  <= lookup_run[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CHECK_LATENCY; i++) begin
        lookup_fire[i] <= 1'b0;
      end
    end else begin
      lookup_fire[0] <= run_fire;
      for (int i = 1; i < CHECK_LATENCY; i++) begin
        lookup_fire[i] <= lookup_fire[i-1];
      end
    end
  end

  // WAITING COMMANDS AND NEXT STAGE
  logic      command_take;
  group_t    take_group;
  logic      take_enable;
  logic      alloc_valid;
  run_slot_t alloc_slot;
  logic      written_valid;
  group_t    written_group;
  spoint_t   written_s_point;
  time_t     written_eligible;
  spoint_t   written_s_offset;
  time_t     written_e_offset;
  logic      send_back;

  logic      next_valid;
  entry_t    next_entry;
  time_t     next_tie;
  charge_t   next_charge;
  logic      next_pending;
  queue_t    next_queue;  // as popped
  handle_t   next_handle;
  len_t      next_len;
  logic      next_last;
  len_t      next_next_len;
  logic      next_enable;
  gen_t      next_group_gen;
  time_t     next_eligible;
  spoint_t   next_s_point;
  time_t     next_group_eligible;
  logic      next_full;
  time_t     next_wire;
  time_t     next_peak;
  spoint_t   next_tail;
  time_t     next_tail_ceil;
  time_t     next_wire_step;
  time_t     next_peak_step;
  spoint_t   next_tail_step;
  time_t     next_tail_ceil_step;
  spoint_t   next_sustain_step;
  spoint_t   next_sustain_up_step;
  logic      next_lane;
  logic      next_ring;
  run_slot_t next_slot;
  logic      next_paused;
  logic      next_stopped;

  cbtm_dispatch_command #(
      .CAPACITY(CAPACITY)
  ) u_command (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (tm.now),
      .class_paused        (tm.class_paused),
      .stop                (tm.stop),
      .pop_rsp_valid       (pop.rsp_valid),
      .pop_rsp             (pop.rsp),
      .rsp_valid           (grp.rsp_valid),
      .rsp_enable          (grp.rsp_enable),
      .rsp_gen             (grp.rsp_gen),
      .rsp_tau             (grp.rsp_tau),
      .rsp_sustain         (grp.rsp_sustain),
      .rsp_peak_ceil       (grp.rsp_peak_ceil),
      .rsp_s_point         (grp.rsp_s_point),
      .rsp_eligible        (grp.rsp_eligible),
      .rsp_full            (grp.rsp_full),
      .rsp_pending         (grp.rsp_pending),
      .lookup_pick         (lookup_pick[CHECK_LATENCY-1]),
      .lookup_run          (lookup_run[CHECK_LATENCY-1]),
      .alloc_valid         (alloc_valid),
      .alloc_slot          (alloc_slot),
      .written_valid       (written_valid),
      .written_group       (written_group),
      .written_s_point     (written_s_point),
      .written_eligible    (written_eligible),
      .written_s_offset    (written_s_offset),
      .written_e_offset    (written_e_offset),
      .handshake           (handshake),
      .load                (load),
      .load_ready          (load_ready),
      .load_idle           (load_idle),
      .send_back           (send_back),
      .command_take        (command_take),
      .take_group          (take_group),
      .take_enable         (take_enable),
      .next_valid          (next_valid),
      .next_entry          (next_entry),
      .next_tie            (next_tie),
      .next_charge         (next_charge),
      .next_pending        (next_pending),
      .next_queue          (next_queue),
      .next_handle         (next_handle),
      .next_len            (next_len),
      .next_last           (next_last),
      .next_next_len       (next_next_len),
      .next_enable         (next_enable),
      .next_group_gen      (next_group_gen),
      .next_eligible       (next_eligible),
      .next_s_point        (next_s_point),
      .next_group_eligible (next_group_eligible),
      .next_full           (next_full),
      .next_wire           (next_wire),
      .next_peak           (next_peak),
      .next_tail           (next_tail),
      .next_tail_ceil      (next_tail_ceil),
      .next_wire_step      (next_wire_step),
      .next_peak_step      (next_peak_step),
      .next_tail_step      (next_tail_step),
      .next_tail_ceil_step (next_tail_ceil_step),
      .next_sustain_step   (next_sustain_step),
      .next_sustain_up_step(next_sustain_up_step),
      .next_lane           (next_lane),
      .next_ring           (next_ring),
      .next_slot           (next_slot),
      .next_paused         (next_paused),
      .next_stopped        (next_stopped)
  );


  // LOAD CHECK AND RETURN
  // A command whose class has been paused too long to be presented goes back
  // to its heap. A command that could be presented but whose group is not
  // ready (E_g beyond now + lookahead, or a commit of the group waiting at the
  // pick) bounces to its parked list instead. Both leave through one return
  // register with the tie stamp, charge and popped descriptor, and give back
  // the wire reservation, in-flight count and feedback credit, so commands
  // behind them keep moving.
  //
  // The decision to send a command back never depends on TREADY. The group
  // state of the next command only moves later with a departure, so a command
  // found not ready goes back whether or not the presented one departs. While
  // the presented command belongs to the same group, the bounce waits for its
  // departure, so that the return carries the exact E_g. A command that would
  // load behind such a departure is checked against the terms of the new E_g
  // and held for one cycle when it fails.
  logic    return_valid;
  return_t return_data;
  logic    chain;
  logic    state_beyond;
  logic    chain_beyond;
  time_t   state_eligible;
  logic    presentable;
  logic    state_bounce;
  logic    chain_bounce;
  logic    return_free;
  logic    pause_back;
  logic    bounce;

  // RUN LANE OF THE NEXT COMMAND
  // A run queue's packet takes its E and bucket state from the departure of
  // the packet before it. When that packet is presented, the next one loads
  // only in the cycle of its departure and takes the lane's results of that
  // departure. Otherwise they come from one cycle back or from the slot. It
  // can go back only as the last packet of
  // a stopped slot, which then hands the queue's entry back to the group
  // limiter. Otherwise it waits, and a pending group commit does not send it
  // back, because packets of its queue may be behind it.
  logic                        lane_1_valid;
  run_slot_t                   lane_1_slot;
  queue_times_t                lane_times;
  time_t                       lane_eligible;
  queue_times_t                lane_1_times;
  time_t                       lane_1_eligible;
  spoint_t                     lane_slot_point;
  logic                        lane_slot_full;
  time_t                       lane_slot_eligible;
  tau_t                        lane_slot_tau;
  spoint_t                     next_q_point;
  logic                        next_q_full;
  time_t                       next_q_eligible;
  logic                        lane_wait;
  logic                        lane_stuck;
  logic                        next_pending_live;
  logic        [RUN_SLOTS-1:0] handback_allowed;

  always_comb begin
    next_q_point    = lane_slot_point;
    next_q_full     = lane_slot_full;
    next_q_eligible = lane_slot_eligible;
    if (lane_1_valid && lane_1_slot == next_slot) begin
      next_q_point    = lane_1_times.s_point;
      next_q_full     = lane_1_times.full;
      next_q_eligible = lane_1_eligible;
    end
  end

  assign lane_wait = next_lane && out_valid && out_lane && out_slot == next_slot;
  assign lane_stuck = next_lane && !(handback_allowed[next_slot] && !lane_wait);
  assign next_pending_live = next_pending && !lane_stuck;

  assign presentable = next_valid && !next_paused && !next_stopped;
  assign state_bounce = next_pending_live || state_beyond;
  assign chain_bounce = next_pending_live || chain_beyond;
  assign return_free = !return_valid || returned.ready;
  assign pause_back = next_valid && next_paused && return_free && !lane_stuck;
  assign bounce = presentable && state_bounce && !(out_valid && chain) && return_free
      && !lane_stuck;
  assign send_back = pause_back || bounce;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= 1'b0;
    end else if (send_back) begin
      return_valid <= 1'b1;
    end else if (returned.ready) begin
      return_valid <= 1'b0;
    end
  end

  entry_t next_return_entry;

  always_comb begin
    next_return_entry = next_entry;
    if (next_lane) begin
      next_return_entry.eligible = next_q_eligible;
    end
  end

  always_ff @(posedge clk) begin
    if (send_back) begin
      return_data <= '{
          item: '{
              entry: next_return_entry,
              tie: next_tie,
              charge: next_charge,
              desc: '{
                  valid: 1'b1,
                  rsp: '{
                      queue: next_queue,
                      handle: next_handle,
                      len: next_len,
                      last: next_last,
                      next_len: next_next_len
                  }
              }
          },
          bounce: !next_paused,
          pending: next_pending,
          group_eligible: state_eligible
      };
    end
  end

  assign returned.valid = return_valid;
  assign returned.data = return_data;

  assign wire_link.cancel_valid = send_back;
  assign wire_link.cancel_wire = next_entry.wire_len;

  // OUTPUT
  entry_t  out_entry;
  queue_t  out_queue;  // as popped
  handle_t out_handle;
  len_t    out_len;
  logic    out_last;
  len_t    out_next_len;
  gen_t    out_group_gen;
  charge_t out_charge;
  logic    out_pending;
  time_t   stamp;
  time_t   departure;
  time_t   launch_ahead;
  spoint_t out_q_point;
  logic    out_q_full;
  tau_t    out_q_tau;

  // The handshake selects between outcomes formed from registers.
  assign handshake = disp.tvalid && disp.tready;
  assign load_ready = presentable && !state_bounce && !(chain && chain_bounce);
  assign load_idle = presentable && !out_valid && !state_bounce;
  assign load = handshake ? load_ready : load_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
    end else if (handshake) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_entry     <= next_entry;
      out_queue     <= next_queue;
      out_handle    <= next_handle;
      out_len       <= next_len;
      out_last      <= next_last;
      out_next_len  <= next_next_len;
      out_group_gen <= next_group_gen;
      out_charge    <= next_charge;
      out_pending   <= next_pending;
      out_lane      <= next_lane;
      out_ring      <= next_ring;
      out_slot      <= next_slot;
      out_q_point   <= lane_wait ? lane_times.s_point : next_q_point;
      out_q_full    <= lane_wait ? lane_times.full : next_q_full;
      out_q_tau     <= lane_slot_tau;
      if (next_lane) begin
        out_entry.eligible <= lane_wait ? lane_eligible : next_q_eligible;
      end
    end
  end

  cbtm_dispatch_stamp u_stamp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (tm.now),
      .lookahead           (cfg.global_cfg.lookahead),
      .handshake           (handshake),
      .wire_ahead          (wire_link.wire_ahead),
      .load_after          (load_ready),
      .load_idle           (load_idle),
      .take                (command_take),
      .take_group          (take_group),
      .take_enable         (take_enable),
      .next_group          (next_entry.group),
      .next_enable         (next_enable),
      .next_eligible       (next_lane ? next_q_eligible - tm.now : next_eligible),
      .next_s_point        (next_s_point),
      .next_group_eligible (next_group_eligible),
      .next_full           (next_full),
      .next_wire           (next_wire),
      .next_peak           (next_peak),
      .next_tail           (next_tail),
      .next_tail_ceil      (next_tail_ceil),
      .next_wire_step      (next_wire_step),
      .next_peak_step      (next_peak_step),
      .next_tail_step      (next_tail_step),
      .next_tail_ceil_step (next_tail_ceil_step),
      .next_sustain_step   (next_sustain_step),
      .next_sustain_up_step(next_sustain_up_step),
      .next_q_chain        (lane_wait),
      .next_q_point        (next_q_point),
      .next_q_full         (next_q_full),
      .next_q_tau          (lane_slot_tau),
      .next_q_sustain      (next_entry.prod_sustain),
      .next_q_peak         (next_entry.prod_peak),
      .stamp               (stamp),
      .departure           (departure),
      .launch_ahead        (launch_ahead),
      .chain               (chain),
      .state_beyond        (state_beyond),
      .chain_beyond        (chain_beyond),
      .state_eligible      (state_eligible),
      .written_valid       (written_valid),
      .written_group       (written_group),
      .written_s_point     (written_s_point),
      .written_eligible    (written_eligible),
      .written_s_offset    (written_s_offset),
      .written_e_offset    (written_e_offset)
  );

  // A command taken in a reset cycle would lose its departure report, so
  // none is offered while rst_n is low.
  assign disp.tvalid = out_valid && rst_n;
  assign disp.tdata = {stamp, 12'd0, 4'(out_entry.cls), 16'(out_queue), 16'(out_len), out_handle};
  assign disp.tuser = {
    16'(out_entry.group), out_group_gen, out_entry.gen, out_entry.due, out_entry.eligible
  };

  // DEPARTURE
  assign wire_link.launch_valid = handshake;
  assign wire_link.launch_time = departure;
  assign wire_link.launch_wire = out_entry.wire_len;
  assign wire_link.launch_ahead = launch_ahead;

  // Every departure is reported to the group limiter, also one of a disabled
  // group, because the limiter counts the group's picks in flight and retires
  // the charge there. Waiting commands follow enabled groups only.
  logic    update_valid;
  class_t  update_class;
  charge_t update_charge;
  logic    update_pending;

  assign grp.upd_valid = update_valid;
  assign grp.upd_group = written_group;
  assign grp.upd_s_point = written_s_point;
  assign grp.upd_eligible = written_eligible;
  assign grp.upd_class = update_class;
  assign grp.upd_charge = update_charge;
  assign grp.upd_pending = update_pending;

  // EXACT STATE OF A RUN QUEUE
  logic         lane_late;
  logic         depart_final;

  cbtm_dispatch_lane u_lane (
      .departure    (departure),
      .s_point      (out_q_point),
      .full         (out_q_full),
      .eligible     (out_entry.eligible),
      .tau          (out_q_tau),
      .sustain      (out_entry.prod_sustain),
      .peak         (out_entry.prod_peak),
      .overhead     (cfg.global_cfg.overhead),
      .times        (lane_times),
      .eligible_next(lane_eligible),
      .late         (lane_late)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_1_valid <= 1'b0;
    end else begin
      lane_1_valid <= handshake && out_lane;
    end
  end

  always_ff @(posedge clk) begin
    lane_1_slot     <= out_slot;
    lane_1_times    <= lane_times;
    lane_1_eligible <= lane_eligible;
  end

  // FEEDBACK AND DEPARTURE REPORT
  logic   report_valid;
  queue_t report_queue;
  time_t  report_departure;
  len_t   departed_wire;
  logic   hold_full_next;

  cbtm_dispatch_feedback u_feedback (
      .clk             (clk),
      .rst_n           (rst_n),
      .handshake       (handshake),
      .queue           (out_entry.queue),
      .cls             (out_entry.cls),
      .gen             (out_entry.gen),
      .wire_len        (out_entry.wire_len),
      .eligible        (out_entry.eligible),
      .sustain         (out_entry.prod_sustain),
      .peak            (out_entry.prod_peak),
      .charge          (out_charge),
      .pending         (out_pending),
      .last            (out_last),
      .next_len        (out_next_len),
      .departure       (departure),
      .lane            (out_lane),
      .depart_final    (depart_final),
      .lane_times      (lane_times),
      .lane_late       (lane_late),
      .end_go          (end_go),
      .end_data        (end_data),
      .report_valid    (report_valid),
      .report_queue    (report_queue),
      .report_departure(report_departure),
      .departed_wire   (departed_wire),
      .update_valid    (update_valid),
      .update_class    (update_class),
      .update_charge   (update_charge),
      .update_pending  (update_pending),
      .hold_full_next  (hold_full_next),
      .fb_valid        (fb.valid),
      .fb_data         (fb.data)
  );

  assign dep_valid = report_valid;
  assign dep_queue = 16'(report_queue);
  assign dep_time = report_departure;

  assign cnt.dep_valid = report_valid;
  assign cnt.dep_queue = report_queue;
  assign cnt.dep_wire = departed_wire;

  // RUN SLOTS
  logic      start_pick;
  logic      start_group_ready;
  time_t     start_group_eligible;
  logic      pick_rsp_valid;
  len_t      pick_rsp_next_len;
  logic      depart_valid;
  logic      handback_valid;
  logic      end_ready;

  // No run starts while a run-end op waits. A run that ends without a run
  // pick costs the queue state table's write path a second op for its
  // packet, and an end op waits while the feedback hold is full.
  assign start_pick = heap_fire && !carried && !end_valid;
  assign seed.pending_queue = picked.data.entry.queue;
  assign start_group_ready = grp.rsp_full
      || time_diff(grp.rsp_eligible, tm.now) <= $signed(TIME_W'(cfg.global_cfg.release_lead));
  assign start_group_eligible = grp.rsp_full ? tm.now : grp.rsp_eligible;
  assign pick_rsp_valid = lookup_fire[1] && pop.rsp_valid;
  assign pick_rsp_next_len = lookup_run[1].released ? lookup_run[1].next_len : pop.rsp.next_len;
  assign depart_valid = handshake && out_lane;
  assign handback_valid = send_back && next_lane;
  assign end_ready = (credit_used < CREDIT_LIMIT)
      && (!handshake || !hold_full_next);
  assign end_go = end_valid && end_ready;

  // With no slots the unit is still elaborated and every output is constant.
  cbtm_run_slots #(
      .SLOTS(RUN_SLOT_COUNT)
  ) u_run_slots (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (tm.now),
      .lead                (cfg.global_cfg.release_lead),
      .overhead            (cfg.global_cfg.overhead),
      .class_paused        (tm.class_paused),
      .seed_valid          (seed.valid),
      .seed_queue          (seed.queue),
      .seed_data           (seed.data),
      .seed_pending        (seed.pending),
      .start_pick          (start_pick),
      .start_entry         (picked.data.entry),
      .root_valid          (picked.valid),
      .start_rsp_valid     (pop.rsp_valid),
      .start_rsp_more      (pop.rsp_more),
      .start_rsp_link      (pop.rsp_link),
      .start_rsp_next_len  (pop.rsp.next_len),
      .start_group_valid   (grp.rsp_valid),
      .start_group_enable  (grp.rsp_enable),
      .start_group_ready   (start_group_ready),
      .start_group_pending (grp.rsp_pending),
      .start_group_eligible(start_group_eligible),
      .alloc_valid         (alloc_valid),
      .alloc_slot          (alloc_slot),
      .best_valid          (best_valid),
      .best_slot           (best_slot),
      .best_class          (best_class),
      .best_due            (best_due),
      .best_entry          (best_entry),
      .best_handle         (best_handle),
      .best_len            (best_len),
      .best_link_valid     (best_link_valid),
      .best_link           (best_link),
      .best_next_len       (best_next_len),
      .pick                (run_fire),
      .pick_rsp_valid      (pick_rsp_valid),
      .pick_rsp_slot       (lookup_run[1].slot),
      .pick_rsp_more       (pop.rsp_more),
      .pick_rsp_popped     (!pop.rsp_released),
      .pick_rsp_link       (pop.rsp_link),
      .pick_rsp_next_len   (pick_rsp_next_len),
      .lane_slot           (next_slot),
      .lane_point          (lane_slot_point),
      .lane_full           (lane_slot_full),
      .lane_eligible       (lane_slot_eligible),
      .lane_tau            (lane_slot_tau),
      .depart_valid        (depart_valid),
      .depart_slot         (out_slot),
      .depart_ring         (out_ring),
      .depart_final        (depart_final),
      .exact_valid         (lane_1_valid),
      .exact_slot          (lane_1_slot),
      .exact_times         (lane_1_times),
      .exact_eligible      (lane_1_eligible),
      .exact_departure     (report_departure),
      .handback_valid      (handback_valid),
      .handback_slot       (next_slot),
      .handback_ring       (next_ring),
      .handback_allowed    (handback_allowed),
      .group_write_valid   (written_valid),
      .group_write_group   (written_group),
      .group_write_eligible(written_eligible),
      .queue_commit_valid  (cfg.queue_commit_valid),
      .queue_commit_queue  (cfg.queue_commit.queue),
      .group_commit_valid  (cfg.group_commit_valid),
      .group_commit_group  (cfg.group_commit.group),
      .end_valid           (end_valid),
      .end_data            (end_data),
      .end_ready           (end_ready),
      .busy                (runs_busy),
      .read_valid          (pop.read_valid),
      .read_slot           (pop.read_slot),
      .read_desc           (pop.read_desc),
      .read_run            (pop.read_run),
      .read_behind         (pop.read_behind),
      .read_urgent         (pop.read_urgent),
      .read_ready          (pop.read_ready),
      .read_rsp_valid      (pop.read_rsp_valid),
      .read_rsp            (pop.read_rsp),
      .run                 (run)
  );

  // FLOW CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight   <= '0;
      credit_used <= '0;
    end else begin
      in_flight <= in_flight + FLIGHT_W'(fire) - FLIGHT_W'(load) - FLIGHT_W'(send_back);
      credit_used <= credit_used + CREDIT_W'(fire) + CREDIT_W'(end_go)
          - CREDIT_W'(fb.release_credit) - CREDIT_W'(send_back);
    end
  end

endmodule

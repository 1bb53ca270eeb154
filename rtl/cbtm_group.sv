// Group limiter: group state and contracts, parking, returns, commits and scrubbing.
module cbtm_group
  import cbtm_pkg::*;
#(
    parameter logic      INIT_ENABLE  = 1'b0,  // the formal harness starts groups enabled
    parameter interval_t INIT_SUSTAIN = '0
) (
    input logic                clk,
    input logic                rst_n,
          cbtm_entry_if.sink   direct,
          cbtm_entry_if.sink   released,
          cbtm_return_if.sink  returned,
          cbtm_calc_if.monitor activation,
          cbtm_sched_entry_if.source to_sched,
          cbtm_group_if.group  grp,
          cbtm_cfg_if.group    cfg,
          cbtm_time_if.user    tm
);

  typedef struct packed {
    logic      enable;
    gen_t      gen;
    interval_t sustain;
    interval_t peak;
    time_t     tau;
  } group_contract_t;

  // A full bucket has S_g + tau_g behind now, so the next departure restarts
  // the bucket at a - tau_g and E_g is behind now.
  typedef struct packed {
    spoint_t s_point;
    time_t   eligible;
    logic    full;
  } group_state_t;

  typedef struct packed {
    gen_t  gen;
    time_t tau;
  } side_contract_t;

  typedef struct packed {
    time_t eligible;
    logic  full;
  } eligibility_t;

  localparam int CONTRACT_W = $bits(group_contract_t);
  localparam int STATE_W = $bits(group_state_t);
  localparam int SIDE_W = $bits(side_contract_t);
  localparam int ELIGIBILITY_W = $bits(eligibility_t);
  localparam int SUM_W = CHARGE_W + QUEUE_W;
  localparam int LIST_W = GROUP_W + CLASS_W;
  localparam group_t LAST_GROUP = group_t'(NUM_GROUPS - 1);

  // INIT SWEEP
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

  assign cfg.group_init_done = init_done;

  // GROUP FLAGS
  logic [NUM_GROUPS-1:0] enabled;
  logic [NUM_GROUPS-1:0] pending;
  logic [NUM_GROUPS-1:0] armed;
  logic [NUM_GROUPS-1:0] timer_live;  // armed and not left late by a retire
  logic [NUM_GROUPS-1:0] in_return;
  logic [NUM_GROUPS-1:0] return_busy;
  logic [NUM_GROUPS-1:0] locked;
  logic [NUM_GROUPS-1:0][NUM_CLASSES-1:0] nonempty;

  // STATE WRITE PORT
  // Init, commit, departure and scrub writes share one port. A commit waits
  // for a cycle without a departure write, and a scrub for a free cycle.
  logic            state_we;
  group_t          state_wr_group;
  group_state_t    state_wr_data;
  logic            contract_we;
  group_t          contract_wr_group;
  group_contract_t contract_wr_data;
  logic            depart_write;
  logic            commit_write;

  logic            commit_valid;
  logic            commit_ready;
  group_t          commit_group;
  group_state_t    commit_state;
  group_contract_t commit_contract;
  logic            scrub_write;
  group_t          scrub_group;
  group_state_t    scrub_state;

  // A disabled group keeps its state, as if it had no departures.
  assign depart_write = grp.upd_valid && enabled[grp.upd_group];
  assign commit_ready = init_done && !depart_write;
  assign commit_write = commit_valid && commit_ready;

  always_comb begin
    state_we          = 1'b0;
    state_wr_group    = grp.upd_group;
    state_wr_data     = '{s_point: grp.upd_s_point, eligible: grp.upd_eligible, full: 1'b0};
    contract_we       = 1'b0;
    contract_wr_group = commit_group;
    contract_wr_data  = commit_contract;
    if (!init_done) begin
      state_we          = 1'b1;
      state_wr_group    = init_group;
      state_wr_data     = '{
          s_point: {tm.now + FLOOR_LEAD, FRAC_W'(0)},
          eligible: tm.now + FLOOR_LEAD,
          full: 1'b1
      };
      contract_we       = 1'b1;
      contract_wr_group = init_group;
      contract_wr_data  = '0;
      contract_wr_data.enable  = INIT_ENABLE;
      contract_wr_data.sustain = INIT_SUSTAIN;
      contract_wr_data.peak    = INIT_SUSTAIN;
    end else if (commit_write) begin
      state_we       = 1'b1;
      state_wr_group = commit_group;
      state_wr_data  = commit_state;
      contract_we    = 1'b1;
    end else if (depart_write) begin
      state_we = 1'b1;
    end else if (scrub_write) begin
      state_we       = 1'b1;
      state_wr_group = scrub_group;
      state_wr_data  = scrub_state;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled <= '0;
    end else if (contract_we) begin
      enabled[contract_wr_group] <= contract_wr_data.enable;
    end
  end

  // RAMS
  // Every reader has its own copy of the group state, written in lockstep.
  logic            check_rd_en;
  group_t          check_rd_group;
  logic            side_port_en;
  group_t          side_rd_group;
  group_t          admit_rd_group;
  logic            return_rd_en;
  group_t          return_rd_group;
  group_state_t    check_state_rd;
  group_state_t    side_state_rd;
  eligibility_t    admit_state_rd;
  eligibility_t    return_state_rd;
  group_contract_t contract_rd;
  side_contract_t  side_contract_rd;
  interval_t       admit_sustain_rd;
  group_t          return_sustain_group;
  interval_t       return_sustain_rd;

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(CONTRACT_W)
  ) u_contract_ram (
      .clk    (clk),
      .wr_en  (contract_we),
      .wr_addr(contract_wr_group),
      .wr_data(contract_wr_data),
      .rd_en  (check_rd_en),
      .rd_addr(check_rd_group),
      .rd_data(contract_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(SIDE_W)
  ) u_side_contract_ram (
      .clk    (clk),
      .wr_en  (contract_we),
      .wr_addr(contract_wr_group),
      .wr_data({contract_wr_data.gen, contract_wr_data.tau}),
      .rd_en  (side_port_en),
      .rd_addr(side_rd_group),
      .rd_data(side_contract_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(INTERVAL_W)
  ) u_admit_sustain_ram (
      .clk    (clk),
      .wr_en  (contract_we),
      .wr_addr(contract_wr_group),
      .wr_data(contract_wr_data.sustain),
      .rd_en  (1'b1),
      .rd_addr(admit_rd_group),
      .rd_data(admit_sustain_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(INTERVAL_W)
  ) u_return_sustain_ram (
      .clk    (clk),
      .wr_en  (contract_we),
      .wr_addr(contract_wr_group),
      .wr_data(contract_wr_data.sustain),
      .rd_en  (1'b1),
      .rd_addr(return_sustain_group),
      .rd_data(return_sustain_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(STATE_W)
  ) u_state_check_ram (
      .clk    (clk),
      .wr_en  (state_we),
      .wr_addr(state_wr_group),
      .wr_data(state_wr_data),
      .rd_en  (check_rd_en),
      .rd_addr(check_rd_group),
      .rd_data(check_state_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(STATE_W)
  ) u_state_side_ram (
      .clk    (clk),
      .wr_en  (state_we),
      .wr_addr(state_wr_group),
      .wr_data(state_wr_data),
      .rd_en  (side_port_en),
      .rd_addr(side_rd_group),
      .rd_data(side_state_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(ELIGIBILITY_W)
  ) u_state_admit_ram (
      .clk    (clk),
      .wr_en  (state_we),
      .wr_addr(state_wr_group),
      .wr_data({state_wr_data.eligible, state_wr_data.full}),
      .rd_en  (1'b1),
      .rd_addr(admit_rd_group),
      .rd_data(admit_state_rd)
  );

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(ELIGIBILITY_W)
  ) u_state_return_ram (
      .clk    (clk),
      .wr_en  (state_we),
      .wr_addr(state_wr_group),
      .wr_data({state_wr_data.eligible, state_wr_data.full}),
      .rd_en  (return_rd_en),
      .rd_addr(return_rd_group),
      .rd_data(return_state_rd)
  );

  // PICK-TIME LOOKUP
  assign check_rd_en = grp.check_valid;
  assign check_rd_group = grp.check_group;

  logic         write_seen;  // the write of the previous cycle
  group_t       write_seen_group;
  group_state_t write_seen_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_seen <= 1'b0;
    end else begin
      write_seen <= state_we;
    end
  end

  always_ff @(posedge clk) begin
    write_seen_group <= state_wr_group;
    write_seen_data  <= state_wr_data;
  end

  logic         lookup_valid_1;
  group_t       lookup_group_1;
  len_t         lookup_wire_1;
  logic         lookup_pending_1;
  logic         lookup_valid_2;
  group_t       lookup_group_2;
  group_state_t lookup_state_2;
  logic         lookup_enable_2;
  gen_t         lookup_gen_2;
  time_t        lookup_tau_2;
  logic         lookup_pending_2;
  logic         lookup_valid_3;
  group_state_t lookup_state_3;
  logic         lookup_enable_3;
  gen_t         lookup_gen_3;
  time_t        lookup_tau_3;
  logic         lookup_pending_3;
  group_state_t state_fwd_1;
  group_state_t state_fwd_2;

  always_comb begin
    state_fwd_1 = check_state_rd;
    if (write_seen && write_seen_group == lookup_group_1) begin
      state_fwd_1 = write_seen_data;
    end
    if (state_we && state_wr_group == lookup_group_1) begin
      state_fwd_1 = state_wr_data;
    end
    state_fwd_2 = lookup_state_2;
    if (state_we && state_wr_group == lookup_group_2) begin
      state_fwd_2 = state_wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_1 <= 1'b0;
      lookup_valid_2 <= 1'b0;
      lookup_valid_3 <= 1'b0;
    end else begin
      lookup_valid_1 <= grp.check_valid;
      lookup_valid_2 <= lookup_valid_1;
      lookup_valid_3 <= lookup_valid_2;
    end
  end

  // The pending flag is taken in the pick cycle. A commit written in that
  // cycle is still pending then, and the contract read returns the old word.
  always_ff @(posedge clk) begin
    lookup_group_1   <= grp.check_group;
    lookup_wire_1    <= grp.check_wire;
    lookup_pending_1 <= pending[grp.check_group];
    lookup_group_2   <= lookup_group_1;
    lookup_state_2   <= state_fwd_1;
    lookup_enable_2  <= contract_rd.enable;
    lookup_gen_2     <= contract_rd.gen;
    lookup_tau_2     <= contract_rd.tau;
    lookup_pending_2 <= lookup_pending_1;
    lookup_state_3   <= state_fwd_2;
    lookup_enable_3  <= lookup_enable_2;
    lookup_gen_3     <= lookup_gen_2;
    lookup_tau_3     <= lookup_tau_2;
    lookup_pending_3 <= lookup_pending_2;
  end

  product_t sustain_product;
  product_t peak_rounded;

  cbtm_group_mult u_sustain_mult (
      .clk     (clk),
      .wire_len(lookup_wire_1),
      .interval(contract_rd.sustain),
      .product (sustain_product)
  );

  cbtm_group_mult #(
      .ROUND_UP(1'b1)
  ) u_peak_mult (
      .clk     (clk),
      .wire_len(lookup_wire_1),
      .interval(contract_rd.peak),
      .product (peak_rounded)
  );

  assign grp.rsp_valid = lookup_valid_3;
  assign grp.rsp_enable = lookup_enable_3;
  assign grp.rsp_gen = lookup_gen_3;
  assign grp.rsp_tau = lookup_tau_3;
  assign grp.rsp_sustain = sustain_product;
  assign grp.rsp_peak_ceil = TIME_W'(peak_rounded >> FRAC_W);
  assign grp.rsp_s_point = lookup_state_3.s_point;
  assign grp.rsp_eligible = lookup_state_3.eligible;
  assign grp.rsp_full = lookup_state_3.full;
  assign grp.rsp_pending = lookup_pending_3;

  // SIDE PORT
  // The commit switch, the status read and the scrubber share the side
  // copies, in that order of priority.
  logic   commit_side_read;
  group_t commit_side_group;
  logic   status_wait;
  group_t status_group;
  logic   status_read;
  logic   status_answer;
  logic   side_rd_en;  // the scrubber's read
  logic   scrub_read_wanted;

  // A scrub visit and a commit switch of one group never overlap, so
  // neither writes back a state that the other has changed. The scrubber
  // waits for a switch of its group, and a switch for a visit.
  logic                  switching;
  group_t                switching_group;
  logic                  scrub_checking;
  logic                  scrub_visiting;
  logic [NUM_GROUPS-1:0] scrub_visited;

  assign status_read = status_wait && !commit_side_read;
  assign side_rd_en = scrub_read_wanted && !commit_side_read && !status_read
      && !(switching && switching_group == scrub_group);
  assign side_port_en = commit_side_read || status_read || side_rd_en;
  assign side_rd_group = commit_side_read ? commit_side_group
      : status_read ? status_group : scrub_group;

  // GROUP STATUS
  // The pending flag is taken in the read cycle, with the generation. A commit
  // written in that cycle is still pending then, and the read returns the old
  // generation, so the answer never pairs not pending with the old generation.
  logic status_pending;

  always_ff @(posedge clk) begin
    if (status_read) begin
      status_pending <= pending[status_group];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_wait   <= 1'b0;
      status_answer <= 1'b0;
    end else begin
      status_answer <= status_read;
      if (cfg.group_status_req) begin
        status_wait <= 1'b1;
      end else if (status_read) begin
        status_wait <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cfg.group_status_req) begin
      status_group <= cfg.group_status_group;
    end
  end

  assign cfg.group_status_valid = status_answer;
  assign cfg.group_status_pending = status_pending;
  assign cfg.group_status_gen = side_contract_rd.gen;

  // COMMITS
  logic   applied_valid;
  group_t applied_group;

  assign cfg.group_commit_ready = init_done;

  cbtm_group_commit u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .now           (tm.now),
      .record_valid  (cfg.group_commit_valid && init_done),
      .record        (cfg.group_commit),
      .pick_valid    (grp.check_valid),
      .pick_group    (grp.check_group),
      .depart_valid  (grp.upd_valid),
      .depart_group  (grp.upd_group),
      .depart_pending(grp.upd_pending),
      .back_valid    (returned.valid && returned.ready),
      .back_group    (returned.data.item.entry.group),
      .back_pending  (returned.data.pending),
      .in_return     (in_return),
      .visited       (scrub_visited),
      .side_read     (commit_side_read),
      .side_group    (commit_side_group),
      .old_s_point   (side_state_rd.s_point),
      .old_eligible  (side_state_rd.eligible),
      .old_full      (side_state_rd.full),
      .old_tau       (side_contract_rd.tau),
      .old_gen       (side_contract_rd.gen),
      .write_valid   (commit_valid),
      .write_ready   (commit_ready),
      .write_group   (commit_group),
      .write_s_point (commit_state.s_point),
      .write_eligible(commit_state.eligible),
      .write_full    (commit_state.full),
      .write_enable  (commit_contract.enable),
      .write_gen     (commit_contract.gen),
      .write_sustain (commit_contract.sustain),
      .write_peak    (commit_contract.peak),
      .write_tau     (commit_contract.tau),
      .pending       (pending),
      .applied_valid (applied_valid),
      .applied_group (applied_group),
      .switching     (switching),
      .switching_group(switching_group)
  );

  // CHARGES
  // Charges are added at the send decisions of admission and of returns,
  // each into a bank of its own, and retired at the departure update or the
  // bounce of the entry.
  logic    admit_send_valid;
  group_t  admit_send_group;
  class_t  admit_send_class;
  charge_t admit_send_charge;
  logic    return_send_valid;
  group_t  return_send_group;
  class_t  return_send_class;
  charge_t return_send_charge;
  logic    retire_valid;
  logic    bounce_retire_valid;
  group_t  bounce_retire_group;
  class_t  bounce_retire_class;
  charge_t bounce_retire_charge;
  logic    [NUM_CLASSES-1:0][SUM_W-1:0] admit_added;
  logic    [NUM_CLASSES-1:0][SUM_W-1:0] admit_readded;
  logic    [NUM_CLASSES-1:0][SUM_W-1:0] admit_retired;
  logic    [NUM_CLASSES-1:0][SUM_W-1:0] return_added;
  logic    [NUM_CLASSES-1:0][SUM_W-1:0] return_readded;
  logic    [NUM_CLASSES-1:0][SUM_W-1:0] return_retired;

  group_t  retire_group;
  class_t  retire_class;
  charge_t retire_charge;

  assign retire_valid = grp.upd_valid || bounce_retire_valid;
  assign retire_group = grp.upd_valid ? grp.upd_group : bounce_retire_group;
  assign retire_class = grp.upd_valid ? grp.upd_class : bounce_retire_class;
  assign retire_charge = grp.upd_valid ? grp.upd_charge : bounce_retire_charge;

  cbtm_group_charge #(
      .SUM_W(SUM_W)
  ) u_added (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (!init_done),
      .init_group  (init_group),
      .add_valid   (admit_send_valid),
      .add_group   (admit_send_group),
      .add_class   (admit_send_class),
      .add_charge  (admit_send_charge),
      .first_valid (1'b1),
      .first_group (admit_rd_group),
      .first_sum   (admit_added),
      .second_valid(return_rd_en),
      .second_group(return_rd_group),
      .second_sum  (return_added)
  );

  cbtm_group_charge #(
      .SUM_W(SUM_W)
  ) u_readded (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (!init_done),
      .init_group  (init_group),
      .add_valid   (return_send_valid),
      .add_group   (return_send_group),
      .add_class   (return_send_class),
      .add_charge  (return_send_charge),
      .first_valid (1'b1),
      .first_group (admit_rd_group),
      .first_sum   (admit_readded),
      .second_valid(return_rd_en),
      .second_group(return_rd_group),
      .second_sum  (return_readded)
  );

  cbtm_group_charge #(
      .SUM_W(SUM_W)
  ) u_retired (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid  (!init_done),
      .init_group  (init_group),
      .add_valid   (retire_valid),
      .add_group   (retire_group),
      .add_class   (retire_class),
      .add_charge  (retire_charge),
      .first_valid (1'b1),
      .first_group (admit_rd_group),
      .first_sum   (admit_retired),
      .second_valid(return_rd_en),
      .second_group(return_rd_group),
      .second_sum  (return_retired)
  );

  // PARKED LISTS
  logic                admit_list_read_valid;
  logic   [LIST_W-1:0] admit_list_read_list;
  logic                admit_list_op_valid;
  logic                admit_list_op_push;
  queue_t              admit_list_op_queue;
  sched_entry_t        admit_list_op_item;
  logic                return_list_read_valid;
  logic   [LIST_W-1:0] return_list_read_list;
  logic                return_list_step;
  logic                return_list_adopt;
  logic                return_list_more;
  logic                return_list_next;
  charge_t             return_list_charge;
  len_t                return_list_wire_len;
  logic                return_list_remove;
  sched_entry_t        return_list_item;

  cbtm_group_park u_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .admit_read_valid (admit_list_read_valid),
      .admit_read_list  (admit_list_read_list),
      .admit_op_valid   (admit_list_op_valid),
      .admit_op_push    (admit_list_op_push),
      .admit_op_queue   (admit_list_op_queue),
      .admit_op_item    (admit_list_op_item),
      .return_read_valid(return_list_read_valid),
      .return_read_list (return_list_read_list),
      .return_step      (return_list_step),
      .return_adopt     (return_list_adopt),
      .return_more      (return_list_more),
      .return_next      (return_list_next),
      .return_charge    (return_list_charge),
      .return_wire_len  (return_list_wire_len),
      .return_remove    (return_list_remove),
      .return_item      (return_list_item),
      .nonempty         (nonempty)
  );

  // A head removed from its list is sent. A drained head has charge 0, and
  // its group stays disabled while it is in the return pipeline.

  // TIMERS
  logic   return_arm_valid;
  group_t return_arm_group;
  time_t  return_arm_base;
  time_t  return_arm_offset;
  logic   return_arm_space;
  logic   timer_valid;
  group_t timer_group;

  cbtm_group_timer u_timer (
      .clk         (clk),
      .rst_n       (rst_n),
      .arm_valid   (return_arm_valid),
      .arm_group   (return_arm_group),
      .arm_base    (return_arm_base),
      .arm_offset  (return_arm_offset),
      .arm_space   (return_arm_space),
      .armed       (armed),
      .fire_valid  (timer_valid),
      .fire_group  (timer_group),
      .global_cfg  (cfg.global_cfg),
      .sys_ready   (cfg.sys_ready),
      .tm          (tm)
  );

  // ADMISSION
  // Admission sees a group's lists as full while the group waits for a
  // pass held back by admission's own sends.
  logic         [NUM_GROUPS-1:0][NUM_CLASSES-1:0] admit_nonempty;
  group_t       admit_decide_group;
  class_t       admit_decide_class;
  logic         admit_behind;
  logic         admit_counted;
  logic         admit_request_valid;
  group_t       admit_request_group;
  logic         admit_waiting_valid;
  group_t       admit_waiting_group;
  class_t       admit_waiting_class;
  logic         admit_waiting_behind;
  logic         fast_valid;
  sched_entry_t fast_data;
  logic         fast_ready;
  logic         queued_valid;
  sched_entry_t queued_data;
  logic         queued_ready;
  logic         queued_full;

  // Admission is given the commit's write and the other writes apart, with
  // the commit's write select, so that the select picks among finished
  // offsets. The select comes late because a pick of the switched group cuts
  // the commit. An init write sets full, which zeroes the offset.
  time_t admit_other_eligible;
  logic  admit_other_full;

  assign admit_other_eligible = depart_write ? grp.upd_eligible : scrub_state.eligible;
  assign admit_other_full = !init_done || (!depart_write && scrub_state.full);

  cbtm_group_admit #(
      .SUM_W(SUM_W)
  ) u_admit (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .direct         (direct),
      .released       (released),
      .returned       (returned),
      .announce_valid (activation.op_valid),
      .announce_queue (activation.op.queue),
      .announce_group (activation.op.group),
      .announce_class (activation.op.cls),
      .announce_wire  (activation.op.wire_len),
      .result_valid   (activation.res_valid && activation.res.entry_valid),
      .result_entry   (activation.res.entry),
      .state_write_valid(state_we),
      .state_write_group(state_wr_group),
      .state_write_commit(commit_write),
      .commit_write_eligible(commit_state.eligible),
      .commit_write_full(commit_state.full),
      .other_write_eligible(admit_other_eligible),
      .other_write_full(admit_other_full),
      .retired_valid  (retire_valid),
      .retired_group  (retire_group),
      .retired_class  (retire_class),
      .retired_charge (retire_charge),
      .now            (tm.now),
      .class_paused   (tm.class_paused),
      .release_lead   (cfg.global_cfg.release_lead),
      .enabled        (enabled),
      .pending        (pending),
      .armed          (timer_live),
      .in_return      (in_return),
      .nonempty       (admit_nonempty),
      .locked         (locked),
      .waiting_valid  (admit_waiting_valid),
      .waiting_group  (admit_waiting_group),
      .waiting_class  (admit_waiting_class),
      .waiting_behind (admit_waiting_behind),
      .read_group     (admit_rd_group),
      .read_sustain   (admit_sustain_rd),
      .read_eligible  (admit_state_rd.eligible),
      .read_full      (admit_state_rd.full),
      .applied_valid  (applied_valid),
      .applied_group  (applied_group),
      .read_added_admit(admit_added),
      .read_added_return(admit_readded),
      .read_retired   (admit_retired),
      .send_valid     (admit_send_valid),
      .send_group     (admit_send_group),
      .send_class     (admit_send_class),
      .send_charge    (admit_send_charge),
      .return_send_valid(return_send_valid),
      .return_send_group(return_send_group),
      .return_send_class(return_send_class),
      .return_send_charge(return_send_charge),
      .decide_group   (admit_decide_group),
      .decide_class   (admit_decide_class),
      .return_behind  (admit_behind),
      .return_counted (admit_counted),
      .list_read_valid(admit_list_read_valid),
      .list_read_list (admit_list_read_list),
      .list_op_valid  (admit_list_op_valid),
      .list_op_push   (admit_list_op_push),
      .list_op_queue  (admit_list_op_queue),
      .list_op_item   (admit_list_op_item),
      .request_valid  (admit_request_valid),
      .request_group  (admit_request_group),
      .retire_valid   (bounce_retire_valid),
      .retire_group   (bounce_retire_group),
      .retire_class   (bounce_retire_class),
      .retire_charge  (bounce_retire_charge),
      .retire_ready   (!grp.upd_valid),
      .fast_valid     (fast_valid),
      .fast_data      (fast_data),
      .fast_ready     (fast_ready),
      .queued_valid   (queued_valid),
      .queued_data    (queued_data),
      .queued_ready   (queued_ready),
      .queued_full    (queued_full)
  );

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_admit_row
    assign admit_nonempty[g] = nonempty[g] | {NUM_CLASSES{return_busy[g]}};
  end

  // RETURN
  logic         head_valid;
  sched_entry_t head_data;
  logic         head_ready;
  logic         head_full;

  cbtm_group_return #(
      .SUM_W(SUM_W)
  ) u_return (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .now                (tm.now),
      .class_paused       (tm.class_paused),
      .release_lead       (cfg.global_cfg.release_lead),
      .timer_valid        (timer_valid),
      .timer_group        (timer_group),
      .depart_valid       (grp.upd_valid),
      .depart_group       (grp.upd_group),
      .depart_eligible    (grp.upd_eligible),
      .applied_valid      (applied_valid),
      .applied_group      (applied_group),
      .admit_request_valid(admit_request_valid),
      .admit_request_group(admit_request_group),
      .retire_valid       (bounce_retire_valid && !grp.upd_valid),
      .retire_group       (bounce_retire_group),
      .park_valid         (admit_list_op_valid && !admit_list_op_push),
      .park_group         (admit_list_op_item.entry.group),
      .park_class         (admit_list_op_item.entry.cls),
      .enabled            (enabled),
      .pending            (pending),
      .locked             (locked),
      .waiting_valid      (admit_waiting_valid),
      .waiting_group      (admit_waiting_group),
      .waiting_class      (admit_waiting_class),
      .waiting_behind     (admit_waiting_behind),
      .armed              (armed),
      .live               (timer_live),
      .nonempty           (nonempty),
      .in_return          (in_return),
      .busy               (return_busy),
      .decide_group       (admit_decide_group),
      .decide_class       (admit_decide_class),
      .admit_behind       (admit_behind),
      .admit_counted      (admit_counted),
      .read_valid         (return_rd_en),
      .read_group         (return_rd_group),
      .read_eligible      (return_state_rd.eligible),
      .read_full          (return_state_rd.full),
      .read_added_admit   (return_added),
      .read_added_return  (return_readded),
      .read_retired       (return_retired),
      .sustain_group      (return_sustain_group),
      .sustain            (return_sustain_rd),
      .admit_send_valid   (admit_send_valid),
      .admit_send_group   (admit_send_group),
      .admit_send_class   (admit_send_class),
      .admit_send_charge  (admit_send_charge),
      .return_send_valid  (return_send_valid),
      .return_send_group  (return_send_group),
      .return_send_class  (return_send_class),
      .return_send_charge (return_send_charge),
      .admit_out_pop      (queued_valid && queued_ready && queued_data.charge != '0),
      .list_read_valid    (return_list_read_valid),
      .list_read_list     (return_list_read_list),
      .list_step          (return_list_step),
      .list_adopt         (return_list_adopt),
      .list_more          (return_list_more),
      .list_next          (return_list_next),
      .list_charge        (return_list_charge),
      .list_wire_len      (return_list_wire_len),
      .list_remove        (return_list_remove),
      .list_item          (return_list_item),
      .arm_valid          (return_arm_valid),
      .arm_group          (return_arm_group),
      .arm_base           (return_arm_base),
      .arm_offset         (return_arm_offset),
      .arm_space          (return_arm_space),
      .sent_valid         (return_send_valid),
      .sent_group         (return_send_group),
      .sent_class         (return_send_class),
      .sent_charge        (return_send_charge),
      .out_valid          (head_valid),
      .out_data           (head_data),
      .out_ready          (head_ready),
      .out_full           (head_full)
  );

  // SCHEDULER INSERT
  cbtm_group_insert u_insert (
      .clk         (clk),
      .rst_n       (rst_n),
      .fast_valid  (fast_valid),
      .fast_data   (fast_data),
      .fast_ready  (fast_ready),
      .queued_valid(queued_valid),
      .queued_data (queued_data),
      .queued_full (queued_full),
      .queued_ready(queued_ready),
      .head_valid  (head_valid),
      .head_data   (head_data),
      .head_full   (head_full),
      .head_ready  (head_ready),
      .to_sched    (to_sched)
  );

  // SCRUBBER
  // A write of the same group by another writer between the read and the
  // write cancels the scrub write.
  logic scrub_cancel;
  logic scrub_write_wanted;

  assign scrub_write = scrub_write_wanted && !scrub_cancel && !commit_write && !depart_write;
  assign scrub_visiting = scrub_checking || scrub_write_wanted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_checking <= 1'b0;
    end else begin
      scrub_checking <= side_rd_en;
    end
  end

  always_comb begin
    scrub_visited = '0;
    scrub_visited[scrub_group] = scrub_visiting;
  end

  cbtm_group_scrub u_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .now           (tm.now),
      .read_wanted   (scrub_read_wanted),
      .read_granted  (side_rd_en),
      .group         (scrub_group),
      .read_s_point  (side_state_rd.s_point),
      .read_eligible (side_state_rd.eligible),
      .read_full     (side_state_rd.full),
      .read_tau      (side_contract_rd.tau),
      .other_write   (state_we && !scrub_write),
      .other_group   (state_wr_group),
      .write_wanted  (scrub_write_wanted),
      .write         (scrub_write),
      .write_s_point (scrub_state.s_point),
      .write_eligible(scrub_state.eligible),
      .write_full    (scrub_state.full),
      .cancel        (scrub_cancel)
  );

endmodule

// Group limiter: entry merge, group state and contracts, commits and scrubbing.
module cbtm_group
  import cbtm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          cbtm_entry_if.sink   direct,
          cbtm_entry_if.sink   released,
          cbtm_return_if.sink  returned,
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

  localparam int CONTRACT_W = $bits(group_contract_t);
  localparam int STATE_W = $bits(group_state_t);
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

  // ENTRY MERGE
  // An entry that dispatch returned goes first and keeps its tie stamp and
  // descriptor. The direct and released inputs take turns when both wait, and
  // their entries are stamped with the admission time. The scheduler's insert
  // port never blocks after reset, so a returned entry is always taken.
  logic         merge_valid;
  sched_entry_t merge_data;
  logic         merge_take;
  logic         prefer_released;
  logic         take_released;

  assign merge_take = init_done && (!merge_valid || to_sched.ready);
  assign take_released = released.valid && (!direct.valid || prefer_released);
  assign returned.ready = merge_take;
  assign direct.ready = merge_take && !returned.valid && !take_released;
  assign released.ready = merge_take && !returned.valid && take_released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_valid     <= 1'b0;
      prefer_released <= 1'b0;
    end else if (merge_take) begin
      merge_valid <= returned.valid || direct.valid || released.valid;
      if (!returned.valid && direct.valid && released.valid) begin
        prefer_released <= !take_released;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_take) begin
      if (returned.valid) begin
        merge_data <= returned.data.item;
      end else begin
        merge_data <= '{
            entry: take_released ? released.data : direct.data,
            tie: tm.now,
            charge: '0,
            desc: '0
        };
      end
    end
  end

  assign to_sched.valid = merge_valid;
  assign to_sched.data  = merge_data;

  // STATE WRITE PORT
  // Init, commit, departure and scrub writes share one port. A commit runs
  // only while dispatch is idle, and a scrub waits for a free cycle.
  logic            state_we;
  group_t          state_wr_group;
  group_state_t    state_wr_data;
  logic            contract_we;
  group_t          contract_wr_group;
  group_contract_t contract_wr_data;

  logic            commit_write;
  group_t          commit_group;
  group_state_t    commit_state;
  group_contract_t commit_contract;
  logic            scrub_write;
  group_t          scrub_group;
  group_state_t    scrub_state;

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
    end else if (commit_write) begin
      state_we       = 1'b1;
      state_wr_group = commit_group;
      state_wr_data  = commit_state;
      contract_we    = 1'b1;
    end else if (grp.upd_valid) begin
      state_we = 1'b1;
    end else if (scrub_write) begin
      state_we       = 1'b1;
      state_wr_group = scrub_group;
      state_wr_data  = scrub_state;
    end
  end

  // RAMS
  logic            check_rd_en;
  group_t          check_rd_group;
  logic            side_rd_en;
  group_t          side_rd_group;
  group_state_t    check_state_rd;
  group_state_t    side_state_rd;
  group_contract_t contract_rd;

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

  // Two copies written in lockstep: one read port serves picks, the other
  // the scrubber, so the scrubber never steals a pick cycle.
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
      .rd_en  (side_rd_en),
      .rd_addr(side_rd_group),
      .rd_data(side_state_rd)
  );

  // The scrubber keeps its own copy of tau, so that it never takes the
  // contract read port from a lookup.
  time_t scrub_tau;

  cbtm_ram_1r1w #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(TIME_W)
  ) u_scrub_tau_ram (
      .clk    (clk),
      .wr_en  (contract_we),
      .wr_addr(contract_wr_group),
      .wr_data(contract_wr_data.tau),
      .rd_en  (side_rd_en),
      .rd_addr(side_rd_group),
      .rd_data(scrub_tau)
  );

  // PICK-TIME LOOKUP
  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_DRAIN,
    COMMIT_READ,
    COMMIT_CONVERT,
    COMMIT_CLAMP,
    COMMIT_RAISE,
    COMMIT_WRITE
  } commit_state_e;

  commit_state_e commit_state_q;
  group_commit_t commit_request;

  assign check_rd_en = grp.check_valid || (commit_state_q == COMMIT_READ);
  assign check_rd_group = (commit_state_q == COMMIT_READ) ? commit_request.group : grp.check_group;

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
  logic         lookup_valid_2;
  group_t       lookup_group_2;
  group_state_t lookup_state_2;
  logic         lookup_enable_2;
  gen_t         lookup_gen_2;
  time_t        lookup_tau_2;
  logic         lookup_valid_3;
  group_state_t lookup_state_3;
  logic         lookup_enable_3;
  gen_t         lookup_gen_3;
  time_t        lookup_tau_3;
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

  always_ff @(posedge clk) begin
    lookup_group_1  <= grp.check_group;
    lookup_wire_1   <= grp.check_wire;
    lookup_group_2  <= lookup_group_1;
    lookup_state_2  <= state_fwd_1;
    lookup_enable_2 <= contract_rd.enable;
    lookup_gen_2    <= contract_rd.gen;
    lookup_tau_2    <= contract_rd.tau;
    lookup_state_3  <= state_fwd_2;
    lookup_enable_3 <= lookup_enable_2;
    lookup_gen_3    <= lookup_gen_2;
    lookup_tau_3    <= lookup_tau_2;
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
  assign grp.rsp_pending = 1'b0;

  // GROUP STATUS
  assign cfg.group_status_valid = 1'b0;
  assign cfg.group_status_pending = 1'b0;
  assign cfg.group_status_gen = '0;

  // COMMIT
  // A commit is recorded at once, then picks are held until dispatch has
  // nothing in flight, so no presented command of the group sees the switch.
  localparam int WIDE_W = SPOINT_W + 3;  // signed distance from now, with fraction
  localparam logic signed [WIDE_W-1:0] DISTANCE_FLOOR = -$signed(
      WIDE_W'({CLAMP_BEHIND, FRAC_W'(0)})
  );

  group_state_t              commit_old;
  gen_t                      commit_old_gen;
  time_t                     commit_old_tau;
  logic signed  [WIDE_W-1:0] commit_distance;
  logic signed  [WIDE_W-1:0] commit_limit;
  time_t                     commit_now;
  spoint_t                   commit_s_point;
  spoint_t                   old_offset;
  logic signed  [WIDE_W-1:0] old_distance;
  logic signed  [WIDE_W-1:0] tau_change;
  logic signed  [WIDE_W-1:0] new_distance;
  time_t                     s_ceil;

  function automatic logic not_before(time_t x, time_t y, time_t reference);
    time_t dx;
    time_t dy;
    dx = x - reference;
    dy = y - reference;
    return {dx < AHEAD_WINDOW, dx} >= {dy < AHEAD_WINDOW, dy};
  endfunction

  assign cfg.group_commit_ready = init_done && (commit_state_q == COMMIT_IDLE);
  assign grp.hold = (commit_state_q != COMMIT_IDLE);

  // The debt clamp needs the converted point without wrapping, because
  // S + tau - tau' can lie beyond the ahead window after a large cut in tau. A
  // point that falls further behind than the scrubber floor is held there,
  // which is exact because such a bucket is full.
  assign old_offset = commit_old.s_point - {commit_now, FRAC_W'(0)};
  assign old_distance = (old_offset[SPOINT_W-1-:(TIME_W-AHEAD_WINDOW_W)] == '0) ? $signed(
      {3'b000, old_offset}
  ) : $signed(
      {3'b111, old_offset}
  );
  assign tau_change = $signed(
      WIDE_W'(commit_old_tau)
  ) - $signed(
      WIDE_W'(commit_request.derived.tau)
  );
  assign new_distance = old_distance + (tau_change <<< FRAC_W);
  assign s_ceil = commit_s_point[SPOINT_W-1:FRAC_W] + TIME_W'(commit_s_point[FRAC_W-1:0] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_state_q <= COMMIT_IDLE;
      commit_write   <= 1'b0;
    end else begin
      commit_write <= 1'b0;
      case (commit_state_q)
        COMMIT_IDLE: begin
          if (cfg.group_commit_valid && init_done) begin
            commit_state_q <= COMMIT_DRAIN;
          end
        end
        COMMIT_DRAIN: begin
          if (grp.idle && !lookup_valid_1 && !lookup_valid_2 && !lookup_valid_3) begin
            commit_state_q <= COMMIT_READ;
          end
        end
        COMMIT_READ: commit_state_q <= COMMIT_CONVERT;
        COMMIT_CONVERT: commit_state_q <= COMMIT_CLAMP;
        COMMIT_CLAMP: commit_state_q <= COMMIT_RAISE;
        COMMIT_RAISE: begin
          commit_state_q <= COMMIT_WRITE;
          commit_write   <= 1'b1;
        end
        COMMIT_WRITE: commit_state_q <= COMMIT_IDLE;
        default: commit_state_q <= COMMIT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (cfg.group_commit_valid && cfg.group_commit_ready) begin
      commit_request <= cfg.group_commit;
    end
    case (commit_state_q)
      COMMIT_CONVERT: begin
        commit_old     <= check_state_rd;
        commit_old_gen <= contract_rd.gen;
        commit_old_tau <= contract_rd.tau;
        commit_now     <= tm.now;
      end
      COMMIT_CLAMP: begin
        commit_distance <= (new_distance < DISTANCE_FLOOR) ? DISTANCE_FLOOR : new_distance;
        commit_limit <= $signed(WIDE_W'({TIME_W'(commit_request.derived.debt_limit), FRAC_W'(0)}));
      end
      COMMIT_RAISE: begin
        commit_s_point <= {commit_now, FRAC_W'(0)} + ((commit_distance > commit_limit) ?
            SPOINT_W'(unsigned'(commit_limit)) : SPOINT_W'(unsigned'(commit_distance)));
      end
      COMMIT_IDLE, COMMIT_DRAIN, COMMIT_READ, COMMIT_WRITE: ;
      default: ;
    endcase
  end

  assign commit_group = commit_request.group;
  assign commit_state.s_point = commit_s_point;
  assign commit_state.full = commit_old.full;
  assign commit_state.eligible = not_before(
      commit_old.eligible, s_ceil, commit_now
  ) ? commit_old.eligible : s_ceil;
  assign commit_contract = '{
          enable: commit_request.cfg.enable,
          gen: commit_old_gen + 1'b1,
          sustain: commit_request.cfg.sustain,
          peak: commit_request.cfg.peak,
          tau: TIME_W'(commit_request.derived.tau)
      };

  // SCRUBBER
  typedef enum logic [1:0] {
    SCRUB_WAIT,
    SCRUB_READ,
    SCRUB_CHECK,
    SCRUB_WRITE
  } scrub_state_e;

  scrub_state_e scrub_state_q;
  logic [$clog2(SCRUB_PERIOD)-1:0] scrub_timer;
  group_t scrub_next;
  logic scrub_cancel;
  logic scrub_needed;
  time_t s_offset;
  time_t e_offset;
  time_t tdt_offset;  // ceil(S_g) + tau_g - now
  logic becomes_full;

  assign side_rd_en = (scrub_state_q == SCRUB_READ);
  assign side_rd_group = scrub_group;
  assign s_offset = side_state_rd.s_point[SPOINT_W-1:FRAC_W] - tm.now;
  assign e_offset = side_state_rd.eligible - tm.now;
  assign tdt_offset = side_state_rd.s_point[SPOINT_W-1:FRAC_W]
      + TIME_W'(side_state_rd.s_point[FRAC_W-1:0] != '0) + scrub_tau - tm.now;
  assign becomes_full = !side_state_rd.full && (tdt_offset >= AHEAD_WINDOW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_state_q <= SCRUB_WAIT;
      scrub_timer   <= '0;
      scrub_next    <= '0;
      scrub_cancel  <= 1'b0;
      scrub_needed  <= 1'b0;
    end else if (init_done) begin
      scrub_timer <= scrub_timer + 1'b1;
      if (scrub_state_q != SCRUB_WAIT && state_we && state_wr_group == scrub_group
          && !scrub_write) begin
        scrub_cancel <= 1'b1;
      end
      case (scrub_state_q)
        SCRUB_WAIT: begin
          if (scrub_timer == '1) begin
            scrub_state_q <= SCRUB_READ;
            scrub_cancel  <= 1'b0;
          end
        end
        SCRUB_READ: scrub_state_q <= SCRUB_CHECK;
        SCRUB_CHECK: begin
          scrub_state_q <= SCRUB_WRITE;
          scrub_needed <= (s_offset >= AHEAD_WINDOW && s_offset < FLOOR_LEAD)
              || (e_offset >= AHEAD_WINDOW && e_offset < FLOOR_LEAD) || becomes_full;
        end
        SCRUB_WRITE: begin
          if (scrub_write || scrub_cancel || !scrub_needed) begin
            scrub_state_q <= SCRUB_WAIT;
            scrub_next    <= (scrub_next == LAST_GROUP) ? '0 : scrub_next + 1'b1;
          end
        end
        default: scrub_state_q <= SCRUB_WAIT;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_state_q == SCRUB_CHECK) begin
      scrub_state <= side_state_rd;
      if (s_offset >= AHEAD_WINDOW && s_offset < FLOOR_LEAD) begin
        scrub_state.s_point <= {tm.now + FLOOR_LEAD, FRAC_W'(0)};
      end
      if (e_offset >= AHEAD_WINDOW && e_offset < FLOOR_LEAD) begin
        scrub_state.eligible <= tm.now + FLOOR_LEAD;
      end
      if (becomes_full) begin
        scrub_state.full <= 1'b1;
      end
    end
  end

  assign scrub_group = scrub_next;
  assign scrub_write = (scrub_state_q == SCRUB_WRITE) && scrub_needed && !scrub_cancel
      && (commit_state_q == COMMIT_IDLE) && !grp.upd_valid;

endmodule

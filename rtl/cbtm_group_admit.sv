// Group admission: entry merge, projected eligibility, park or send, and bounce pushes.
module cbtm_group_admit
  import cbtm_pkg::*;
#(
    parameter int SUM_W = CHARGE_W + QUEUE_W,
    localparam int LIST_W = GROUP_W + CLASS_W,
    localparam int TOTAL_W = SUM_W + 4
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      init_done,
           cbtm_entry_if.sink                         direct,
           cbtm_entry_if.sink                         released,
           cbtm_return_if.sink                        returned,

    // Activation lane: the op entering the calculator, and its result
    input  logic                                      announce_valid,
    input  queue_t                                    announce_queue,
    input  group_t                                    announce_group,
    input  class_t                                    announce_class,
    input  len_t                                      announce_wire,
    input  logic                                      result_valid,
    input  entry_t                                    result_entry,

    // State writes and retired charges, forwarded into early reads
    input  logic                                      state_write_valid,
    input  group_t                                    state_write_group,
    input  logic                                      state_write_commit,  // the write is a commit switch
    input  time_t                                     commit_write_eligible,
    input  logic                                      commit_write_full,
    input  time_t                                     other_write_eligible,  // init, departure or scrub
    input  logic                                      other_write_full,
    input  logic                                      retired_valid,
    input  group_t                                    retired_group,
    input  class_t                                    retired_class,
    input  charge_t                                   retired_charge,
    input  time_t                                     now,
    input  logic         [NUM_CLASSES-1:0]            class_paused,
    input  logic         [LEAD_W-1:0]                 release_lead,

    // Group flags
    input  logic         [NUM_GROUPS-1:0]             enabled,
    input  logic         [NUM_GROUPS-1:0]             pending,
    input  logic         [NUM_GROUPS-1:0]             armed,
    input  logic         [NUM_GROUPS-1:0]             in_return,
    input  logic         [NUM_GROUPS-1:0][NUM_CLASSES-1:0] nonempty,
    output logic         [NUM_GROUPS-1:0]             locked,  // a bounce push is on its way
    output logic                                      waiting_valid,  // the merge waited for a drain last cycle
    output group_t                                    waiting_group,  // of the merge register
    output class_t                                    waiting_class,
    input  logic                                      waiting_behind,  // heads of that list on their way out
    input  logic                                      applied_valid,  // a commit switch is written
    input  group_t                                    applied_group,

    // Reads of group state, contract and charges, answered one cycle later
    output group_t                                    read_group,
    input  interval_t                                 read_sustain,
    input  time_t                                     read_eligible,
    input  logic                                      read_full,
    input  logic         [NUM_CLASSES-1:0][SUM_W-1:0] read_added_admit,
    input  logic         [NUM_CLASSES-1:0][SUM_W-1:0] read_added_return,
    input  logic         [NUM_CLASSES-1:0][SUM_W-1:0] read_retired,

    // Charged sends: this side's decision, and the return side's in the same cycle
    output logic                                      send_valid,
    output group_t                                    send_group,
    output class_t                                    send_class,
    output charge_t                                   send_charge,
    input  logic                                      return_send_valid,
    input  group_t                                    return_send_group,
    input  class_t                                    return_send_class,
    input  charge_t                                   return_send_charge,

    // The return side against the entry in stage 5
    output group_t                                    decide_group,
    output class_t                                    decide_class,
    input  logic                                      return_behind,  // heads of its list on their way out
    input  logic                                      return_counted,  // a return element counts its class

    // Parked lists
    output logic                                      list_read_valid,
    output logic         [LIST_W-1:0]                 list_read_list,
    output logic                                      list_op_valid,
    output logic                                      list_op_push,
    output queue_t                                    list_op_queue,
    output sched_entry_t                              list_op_item,

    // Return requests
    output logic                                      request_valid,
    output group_t                                    request_group,

    // Charge retired by a bounce
    output logic                                      retire_valid,
    output group_t                                    retire_group,
    output class_t                                    retire_class,
    output charge_t                                   retire_charge,
    input  logic                                      retire_ready,

    // Entries for the scheduler: the merge register, or the pipeline FIFO
    output logic                                      fast_valid,
    output sched_entry_t                              fast_data,
    input  logic                                      fast_ready,
    output logic                                      queued_valid,
    output sched_entry_t                              queued_data,
    input  logic                                      queued_ready,
    output logic                                      queued_full
);

  localparam int OUT_DEPTH = 8;
  localparam int STAGES = 5;

  // An early op is read in the cycle that puts its decision one cycle after
  // its result leaves the calculator, which is when a disabled group's entry
  // would reach the merge register.
  localparam int ANNOUNCE_DELAY = CALC_LATENCY + 1 - STAGES;

  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic signed [TOTAL_W+1:0] room_t;

  typedef enum logic [1:0] {
    OP_NEW,
    OP_BOUNCE,
    OP_PAUSED,
    OP_EARLY
  } op_kind_e;

  typedef struct packed {
    op_kind_e     kind;
    sched_entry_t item;
  } op_t;

  // MERGE
  // A returned pick goes first. A paused pick keeps its charge and goes
  // straight to its heap. A bounce waits while its group is in the return
  // pipeline or its retire slot is busy, so the return side never sees a
  // push on a list it is reading.
  logic     merge_valid;
  op_t      merge_op;
  logic     merge_take;
  logic     merge_advance;
  logic     merge_fast;
  logic     prefer_released;
  logic     take_released;
  logic     bounce_blocked;
  logic     pipe_room;
  group_t   merge_group;
  logic     returned_bounce;
  group_t   returned_group;
  logic     direct_live;
  logic     direct_claimed;  // the direct entry is a copy of one the early lane has claimed
  logic     inject;
  logic     fast_held;  // a fast offer not taken last cycle
  logic     drain_held;  // the merge entry's list has entries parked, returning or in the pipeline
  logic     merge_wait;
  logic     waited;

  logic     retire_pending;
  group_t   retire_group_q;
  class_t   retire_class_q;
  charge_t  retire_charge_q;

  assign returned_bounce = returned.data.bounce;
  assign returned_group = returned.data.item.entry.group;
  assign merge_group = merge_op.item.entry.group;
  // A fast offer stays fast until taken, because a commit recorded while it
  // waits would otherwise withdraw it from the scheduler insert.
  //
  // A new entry of a disabled group waits in the merge register while older
  // entries of its list are parked, on their way from the return side or in
  // the pipeline, so that it never reaches its heap ahead of them. Parking
  // it behind them instead would keep the lists filled while the group's
  // traffic lasts.
  assign merge_fast = (merge_op.kind == OP_PAUSED) || (merge_op.kind == OP_NEW
      && ((!enabled[merge_group] && !pending[merge_group] && !drain_held) || fast_held));
  assign merge_wait = merge_op.kind == OP_NEW && !fast_held && !enabled[merge_group]
      && !pending[merge_group] && drain_held;
  assign waiting_valid = waited;
  assign waiting_group = merge_group;
  assign waiting_class = merge_op.item.entry.cls;
  assign merge_advance = merge_valid && !merge_wait
      && (merge_fast ? fast_ready : pipe_room && !inject);
  assign merge_take = init_done && (!merge_valid || merge_advance);
  assign bounce_blocked = returned_bounce && (in_return[returned_group] || retire_pending || waited);
  assign take_released = released.valid && (!direct_live || prefer_released);
  assign returned.ready = merge_take && !bounce_blocked;
  assign direct.ready = direct_claimed || (merge_take && !returned.valid && !take_released);
  assign released.ready = merge_take && !returned.valid && take_released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_valid     <= 1'b0;
      prefer_released <= 1'b0;
    end else if (merge_take) begin
      merge_valid <= (returned.valid && !bounce_blocked)
          || (!returned.valid && (direct_live || released.valid));
      if (!returned.valid && direct_live && released.valid) begin
        prefer_released <= !take_released;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_take) begin
      if (returned.valid) begin
        merge_op <= '{
            kind: returned_bounce ? OP_BOUNCE : OP_PAUSED,
            item: returned.data.item
        };
      end else begin
        merge_op <= '{
            kind: OP_NEW,
            item: '{
                entry: take_released ? released.data : direct.data,
                tie: now,
                charge: '0,
                desc: '0
            }
        };
      end
    end
  end

  assign fast_valid = merge_valid && merge_fast;
  assign fast_data  = merge_op.item;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fast_held <= 1'b0;
    end else begin
      fast_held <= fast_valid && !fast_ready;
    end
  end

  // A bounce is kept out of the merge in the cycle after a wait, because
  // the return side may take its group in that cycle, and it is not locked
  // while the merge waits, because the wait may be for its own group.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= 1'b0;
    end else begin
      waited <= merge_valid && merge_wait;
    end
  end

  // EARLY LANE
  // An activation of an enabled group, or of one with a commit pending, is
  // read here while its calculator works, and is decided when its result
  // comes out. The merge waits for the cycle of the read. An early op that
  // finds no room, or meets a merge op that already waited for the previous
  // one, is dropped and its entry takes the merge.
  logic   [ANNOUNCE_DELAY-1:0] announce_pipe;
  queue_t                      announce_queue_q[ANNOUNCE_DELAY];
  group_t                      announce_group_q[ANNOUNCE_DELAY];
  class_t                      announce_class_q[ANNOUNCE_DELAY];
  len_t                        announce_wire_q [ANNOUNCE_DELAY];
  logic                        early_want;
  logic                        copy_waiting;  // a copy of the queue's last claim is still on its way
  logic                        injected;
  op_t                         early_op;
  group_t                      early_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      announce_pipe <= '0;
      injected      <= 1'b0;
    end else begin
      announce_pipe[0] <= announce_valid;
      for (int d = 1; d < ANNOUNCE_DELAY; d++) begin
        announce_pipe[d] <= announce_pipe[d-1];
      end
      injected <= inject;
    end
  end

  always_ff @(posedge clk) begin
    announce_queue_q[0] <= announce_queue;
    announce_group_q[0] <= announce_group;
    announce_class_q[0] <= announce_class;
    announce_wire_q[0]  <= announce_wire;
    for (int d = 1; d < ANNOUNCE_DELAY; d++) begin
      announce_queue_q[d] <= announce_queue_q[d-1];
      announce_group_q[d] <= announce_group_q[d-1];
      announce_class_q[d] <= announce_class_q[d-1];
      announce_wire_q[d]  <= announce_wire_q[d-1];
    end
  end

  assign early_group = announce_group_q[ANNOUNCE_DELAY-1];
  assign early_want = init_done && announce_pipe[ANNOUNCE_DELAY-1] && !copy_waiting
      && (enabled[early_group] || pending[early_group]);
  assign inject = early_want && pipe_room
      && !(injected && merge_valid && !merge_fast);

  always_comb begin
    early_op = '0;
    early_op.kind = OP_EARLY;
    early_op.item.entry.queue = announce_queue_q[ANNOUNCE_DELAY-1];
    early_op.item.entry.group = early_group;
    early_op.item.entry.cls = announce_class_q[ANNOUNCE_DELAY-1];
    early_op.item.entry.wire_len = announce_wire_q[ANNOUNCE_DELAY-1];
  end

  // The result is held for the decision one cycle later, with the route's
  // test of the release lead, so the early lane claims exactly the entries
  // that the route sends to the limiter.
  time_t  lead_ref;
  logic   result_q_valid;
  logic   result_q_direct;
  entry_t result_q;
  time_t  result_ahead;

  assign result_ahead = result_entry.eligible - lead_ref;

  always_ff @(posedge clk) begin
    lead_ref <= now + TIME_W'(release_lead);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q_valid <= 1'b0;
    end else begin
      result_q_valid <= result_valid;
    end
  end

  always_ff @(posedge clk) begin
    result_q        <= result_entry;
    result_q_direct <= (result_ahead == '0) || (result_ahead >= AHEAD_WINDOW);
  end

  assign read_group = inject ? early_group : merge_group;

  // BOUNCE RETIRE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_pending <= 1'b0;
    end else if (returned.valid && returned.ready && returned_bounce) begin
      retire_pending <= 1'b1;
    end else if (retire_ready) begin
      retire_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (returned.valid && returned.ready && returned_bounce) begin
      retire_group_q  <= returned_group;
      retire_class_q  <= returned.data.item.entry.cls;
      retire_charge_q <= returned.data.item.charge;
    end
  end

  assign retire_valid  = retire_pending;
  assign retire_group  = retire_group_q;
  assign retire_class  = retire_class_q;
  assign retire_charge = retire_charge_q;

  // PIPELINE
  logic [STAGES:1] stage_valid;
  op_t             stage_op[STAGES+1];
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int s = 1; s <= STAGES; s++) begin
      in_flight = in_flight + $bits(in_flight)'(stage_valid[s]);
    end
  end

  assign pipe_room = (32'(out_count) + 32'(in_flight)) < unsigned'(OUT_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid[1] <= inject || (merge_advance && !merge_fast);
      for (int s = 2; s <= STAGES; s++) begin
        stage_valid[s] <= stage_valid[s-1];
      end
    end
  end

  logic [STAGES:1] stage_early;

  always_comb begin
    for (int s = 1; s <= STAGES; s++) begin
      stage_early[s] = stage_op[s].kind == OP_EARLY;
    end
  end

  always_ff @(posedge clk) begin
    stage_op[1] <= inject ? early_op : merge_op;
    for (int s = 2; s <= STAGES; s++) begin
      stage_op[s] <= stage_op[s-1];
    end
  end

  // Commit seen: a switch of the group written from the read cycle on, which
  // the reads of the merge cycle do not show.
  logic [STAGES:1] switched;

  always_ff @(posedge clk) begin
    switched[1] <= applied_valid && applied_group == read_group;
    for (int s = 2; s <= STAGES; s++) begin
      switched[s] <= switched[s-1]
          || (applied_valid && applied_group == stage_op[s-1].item.entry.group);
    end
  end

  // Bounce lock: from the merge to the push
  always_comb begin
    locked = '0;
    if (returned.valid && returned_bounce && !waited) begin
      locked[returned_group] = 1'b1;
    end
    if (merge_valid && merge_op.kind == OP_BOUNCE) begin
      locked[merge_group] = 1'b1;
    end
    for (int s = 1; s <= STAGES; s++) begin
      if (stage_valid[s] && stage_op[s].kind == OP_BOUNCE) begin
        locked[stage_op[s].item.entry.group] = 1'b1;
      end
    end
  end

  // CHARGE
  product_t charge_product;
  charge_t  charge_4;
  charge_t  charge_5;

  cbtm_group_mult #(
      .ROUND_UP(1'b1)
  ) u_charge_mult (
      .clk     (clk),
      .wire_len(stage_op[1].item.entry.wire_len),
      .interval(read_sustain),
      .product (charge_product)
  );

  always_ff @(posedge clk) begin
    charge_4 <= CHARGE_W'(charge_product >> FRAC_W);
    charge_5 <= charge_4;
  end

  // PROJECTION
  logic signed [  TOTAL_W:0] room_4;
  logic        [TOTAL_W-1:0] late_charge_4;
  logic        [TOTAL_W-1:0] fresh_charge_4;
  logic        [TOTAL_W-1:0] fresh_admit_4;
  logic        [TOTAL_W-1:0] fresh_return_4;
  logic                      over_5;

  cbtm_group_project #(
      .SUM_W(SUM_W)
  ) u_project (
      .clk               (clk),
      .rst_n             (rst_n),
      .added_admit       (read_added_admit),
      .added_return      (read_added_return),
      .retired           (read_retired),
      .group             (stage_op[1].item.entry.group),
      .cls               (stage_op[1].item.entry.cls),
      .paused            (class_paused),
      .eligible          (read_eligible),
      .full              (read_full || stage_early[1]),
      .now               (now),
      .release_lead      (release_lead),
      .admit_send_valid  (send_valid),
      .admit_send_group  (send_group),
      .admit_send_class  (send_class),
      .admit_send_charge (send_charge),
      .return_send_valid (return_send_valid),
      .return_send_group (return_send_group),
      .return_send_class (return_send_class),
      .return_send_charge(return_send_charge),
      .room              (room_4),
      .late_charge       (late_charge_4),
      .fresh_admit       (fresh_admit_4),
      .fresh_return      (fresh_return_4)
  );

  assign fresh_charge_4 = fresh_admit_4 + fresh_return_4;

  // The charges of the sends decided in stage 4 arrive last, so every other
  // operand of the compare is summed ahead of them.
  room_t room_late_4;

  assign room_late_4 = room_t'(room_4) - room_t'(late_charge_4);

  always_ff @(posedge clk) begin
    over_5  <= room_late_4 < room_t'(fresh_charge_4);
  end

  // EARLY FORWARDING
  // An early op is read several cycles before its entry reaches the limiter.
  // Every state write and retired charge of its group from the read to stage
  // 3 is applied here, so its decision takes E_g, the full flag and the
  // retired charges as they stand in the cycle its entry leaves the
  // calculator, as a merge op takes them in its merge cycle. Sends are
  // forwarded by the projection up to the cycle before the decision. The
  // projection sums the charges with the group taken as full, and E_g joins
  // at the end.
  time_t  fwd_eligible[STAGES-2:2];
  logic   fwd_full    [STAGES-2:2];
  total_t fwd_retired [STAGES:1];
  logic   fwd_hit_1;
  time_t  fwd_hit_eligible_1;
  logic   fwd_hit_full_1;
  time_t  cur_eligible[STAGES-2:1];
  logic   cur_full    [STAGES-2:1];
  time_t  decide_now;  // now of stage 5, seen from stage 3
  time_t  held_offset;
  time_t  held_base;
  time_t  write_base;
  time_t  base_4;
  room_t  early_room_4;
  logic   early_over;

  time_t  state_write_eligible;
  logic   state_write_full;

  assign state_write_eligible = state_write_commit ? commit_write_eligible : other_write_eligible;
  assign state_write_full = state_write_commit ? commit_write_full : other_write_full;

  function automatic logic written(group_t g);
    return state_write_valid && state_write_group == g;
  endfunction

  function automatic total_t counted_retire(group_t g, class_t c);
    if (retired_valid && retired_group == g && retired_class <= c && !class_paused[retired_class]) begin
      return TOTAL_W'(retired_charge);
    end
    return '0;
  endfunction

  always_ff @(posedge clk) begin
    fwd_hit_1          <= written(read_group);
    fwd_hit_eligible_1 <= state_write_eligible;
    fwd_hit_full_1     <= state_write_full;
    fwd_retired[1]     <= counted_retire(read_group, early_op.item.entry.cls);
  end

  always_comb begin
    cur_eligible[1] = fwd_hit_1 ? fwd_hit_eligible_1 : read_eligible;
    cur_full[1]     = fwd_hit_1 ? fwd_hit_full_1 : read_full;
    for (int s = 2; s <= STAGES - 2; s++) begin
      cur_eligible[s] = fwd_eligible[s];
      cur_full[s]     = fwd_full[s];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 1; s < STAGES - 2; s++) begin
      fwd_eligible[s+1] <= written(stage_op[s].item.entry.group) ? state_write_eligible
          : cur_eligible[s];
      fwd_full[s+1] <= written(stage_op[s].item.entry.group) ? state_write_full : cur_full[s];
    end
    for (int s = 1; s < STAGES - 1; s++) begin
      fwd_retired[s+1] <= fwd_retired[s]
          + counted_retire(stage_op[s].item.entry.group, stage_op[s].item.entry.cls);
    end
    fwd_retired[STAGES] <= fwd_retired[STAGES-1];
  end

  // Stage 3 takes E_g with the write of its own cycle and forms its offset
  // from the now of the decision cycle. Stage 4 then compares from flops
  // only, so the send decision of stage 5 starts from a register, as for a
  // merge op.
  always_ff @(posedge clk) begin
    decide_now <= now + time_t'(3 * TICKS_PER_CYCLE);
  end

  // The offsets of the held E_g and of both writes that can come in this
  // cycle are formed side by side, and the write's source and group compare
  // pick one of the finished bases. Whether the commit writes is known late,
  // because a pick of its group in the same cycle cuts it. The written E_g
  // of a departure arrives late too, so its subtract selects the upper half
  // by the borrow of the lower half instead of rippling through all 48 bits.
  // That select is an AND-OR, because Yosys turns a plain mux of the two
  // upper differences back into one subtract with the borrow as carry in.
  localparam int LOW_W = TIME_W / 2;
  localparam int HIGH_W = TIME_W - LOW_W;

  function automatic time_t written_base(time_t eligible, logic full, time_t reference);
    logic [LOW_W:0]        low;  // with the borrow on top
    logic [TIME_W-1:LOW_W] high;
    logic [TIME_W-1:LOW_W] high_borrow;
    time_t                 offset;
    low = {1'b0, eligible[LOW_W-1:0]} - {1'b0, reference[LOW_W-1:0]};
    high = eligible[TIME_W-1:LOW_W] - reference[TIME_W-1:LOW_W];
    high_borrow = eligible[TIME_W-1:LOW_W] + ~reference[TIME_W-1:LOW_W];
    offset = {
      ({HIGH_W{low[LOW_W]}} & high_borrow) | ({HIGH_W{!low[LOW_W]}} & high), low[LOW_W-1:0]
    };
    return (full || offset >= AHEAD_WINDOW) ? '0 : offset;
  endfunction

  time_t commit_base;
  time_t other_base;

  assign held_offset = cur_eligible[STAGES-2] - decide_now;
  assign held_base   = (cur_full[STAGES-2] || held_offset >= AHEAD_WINDOW) ? '0 : held_offset;
  assign commit_base = written_base(commit_write_eligible, commit_write_full, decide_now);
  assign other_base  = written_base(other_write_eligible, other_write_full, decide_now);
  assign write_base  = state_write_commit ? commit_base : other_base;

  always_ff @(posedge clk) begin
    base_4 <= written(stage_op[STAGES-2].item.entry.group) ? write_base : held_base;
  end

  assign early_room_4 = room_t'(room_4) - room_t'(late_charge_4) - room_t'(base_4)
      + room_t'(fwd_retired[STAGES-1]);

  always_ff @(posedge clk) begin
    early_over <= early_room_4 < room_t'(fresh_charge_4);
  end


  // LIST READ
  assign list_read_valid = stage_valid[3];
  assign list_read_list  = {stage_op[3].item.entry.group, stage_op[3].item.entry.cls};

  // DECISION
  // A disabled group sends with no charge. An entry parks while a commit of
  // its group is pending, while its list holds older entries or returned
  // heads of the list are on their way out, and in an enabled group while
  // the projection is beyond the release lead. An entry whose group was
  // switched after its reads parks as well, because its charge and
  // projection are of the old contract. A parked entry leaves a return
  // request behind unless its group has a pending commit, or a timer and a
  // projection beyond the lead, so it is never forgotten.
  op_t          op_5;
  sched_entry_t item_5;
  group_t       group_5;
  class_t       class_5;
  logic         early_5;
  logic         claim_5;
  logic         fresh_5;  // a new entry, from the merge or claimed by the early lane
  logic         live_5;
  logic         enabled_5;
  logic         pending_5;
  logic         filled_5;
  logic         armed_5;
  logic         over_d;
  logic         yield_5;
  logic         park_5;
  logic         send_5;
  logic         push_5;

  assign op_5 = stage_op[STAGES];
  assign group_5 = op_5.item.entry.group;
  assign class_5 = op_5.item.entry.cls;
  assign enabled_5 = enabled[group_5];
  assign pending_5 = pending[group_5];
  assign filled_5 = nonempty[group_5][class_5];
  assign armed_5 = armed[group_5];
  assign push_5 = stage_valid[STAGES] && op_5.kind == OP_BOUNCE;

  // An early op whose entry went to the wheel ends here with no effect.
  assign early_5 = stage_valid[STAGES] && stage_early[STAGES];
  assign claim_5 = early_5 && result_q_valid && result_q_direct
      && result_q.queue == op_5.item.entry.queue;
  assign fresh_5 = (stage_valid[STAGES] && op_5.kind == OP_NEW) || claim_5;
  assign live_5 = stage_valid[STAGES] && (!stage_early[STAGES] || claim_5);
  assign over_d = stage_early[STAGES] ? early_over : over_5;

  always_comb begin
    item_5 = op_5.item;
    if (stage_early[STAGES]) begin
      item_5 = '{entry: result_q, tie: now, charge: '0, desc: '0};
    end
    if (fresh_5) begin
      item_5.charge = enabled_5 ? charge_5 : '0;
    end
  end

  // A return send of the group in this cycle that counts for the entry is
  // not in its projection, and a return element deciding in this cycle
  // whose class counts the entry's class cannot count a send of it, so in
  // either case the entry parks and asks for a return pass.
  assign decide_group = group_5;
  assign decide_class = class_5;
  assign yield_5 = (return_send_valid && return_send_group == group_5
      && return_send_class <= class_5 && !class_paused[return_send_class]) || return_counted;
  assign park_5 = fresh_5 && (pending_5 || switched[STAGES] || filled_5 || return_behind
      || (enabled_5 && (over_d || yield_5)));
  assign send_5 = live_5 && !push_5 && !park_5;

  // The charge of a send is added here, so the next decision of the group
  // already counts it.
  assign send_valid  = send_5 && fresh_5 && enabled_5;
  assign send_group  = group_5;
  assign send_class  = class_5;
  assign send_charge = charge_5;

  assign list_op_valid = push_5 || park_5;
  assign list_op_push  = push_5;
  assign list_op_queue = item_5.entry.queue;
  assign list_op_item  = item_5;

  // Returns arm every timer, so a parked entry of a group without one asks
  // for a pass instead. An entry parked by a switch asks all the same,
  // because the commit's own pass may have ended before the entry reached
  // its list, and a timer armed under the old contract can lie far ahead.
  // A disabled group has no use for its timer and always asks.
  assign request_valid = !pending_5 && (park_5 || push_5)
      && (!armed_5 || !enabled_5 || (park_5 && (!over_d || switched[STAGES])));
  assign request_group = group_5;

  // DISABLED GROUP HOLD
  // The admission FIFO goes to the scheduler ahead of the merge register, so
  // only the pipeline is searched here.
  logic merge_in_pipe;

  always_comb begin
    merge_in_pipe = 1'b0;
    for (int s = 1; s <= STAGES; s++) begin
      if (stage_valid[s] && stage_op[s].item.entry.group == merge_group
          && stage_op[s].item.entry.cls == waiting_class) begin
        merge_in_pipe = 1'b1;
      end
    end
  end

  assign drain_held = nonempty[merge_group][waiting_class] || merge_in_pipe || waiting_behind;

  // CLAIMED ENTRIES
  // The route still hands a claimed entry to the limiter, at the earliest in
  // the cycle of its claim. One flag per queue marks the copy, which is
  // dropped on arrival.
  logic [NUM_QUEUES-1:0] claimed;

  assign direct_claimed = direct.valid && (claimed[direct.data.queue]
      || (claim_5 && direct.data.queue == result_q.queue));
  assign direct_live = direct.valid && !direct_claimed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claimed <= '0;
    end else begin
      if (claim_5) begin
        claimed[result_q.queue] <= 1'b1;
      end
      if (direct_claimed) begin
        claimed[direct.data.queue] <= 1'b0;
      end
    end
  end

  // The route FIFO can hold a copy for longer than the queue takes to depart
  // and activate again, because the merge serves returned picks first. Such
  // an activation is left to the merge, behind its old copy, so that a queue
  // never has two claims on their way. The flag is taken a cycle ahead and
  // misses only clears, which just leave one more entry to the merge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_waiting <= 1'b0;
    end else begin
      copy_waiting <= claimed[announce_queue_q[ANNOUNCE_DELAY-2]]
          || (claim_5 && result_q.queue == announce_queue_q[ANNOUNCE_DELAY-2]);
    end
  end

  // OUTPUT FIFO
  // Room for every operation in the pipeline is reserved at the merge, so
  // the pipeline never stalls.
  logic out_in_ready;

  cbtm_fifo #(
      .WIDTH($bits(sched_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_5),
      .in_ready (out_in_ready),
      .in_data  (item_5),
      .out_valid(queued_valid),
      .out_ready(queued_ready),
      .out_data (queued_data),
      .count    (out_count)
  );

  assign queued_full = !out_in_ready;

endmodule

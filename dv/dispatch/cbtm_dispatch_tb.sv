// Unit testbench for dispatch, group limiter and wire unit together.
module cbtm_dispatch_tb;
  import cbtm_pkg::*;

  localparam time_t START = 48'hFFFF_FC00_0000;  // wraps after about 13,000 cycles
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam longint unsigned TIME_MOD = 64'd1 << 48;
  localparam longint unsigned WINDOW = 64'd1 << 43;
  localparam longint unsigned FLOOR_AHEAD = 64'd1 << 45;
  localparam int CUTOFF = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [7:0] pfc_pause = '0;
  logic global_stop = 1'b0;

  always #1 clk = ~clk;

  // DUT
  cbtm_cfg_if cfg ();
  cbtm_time_if tm ();
  cbtm_sched_entry_if picked ();
  cbtm_return_if returned ();  // dispatch side
  cbtm_return_if returned_group ();  // group limiter side
  cbtm_entry_if direct ();
  cbtm_entry_if released ();
  cbtm_calc_if activation ();  // no early admission, tied off
  cbtm_sched_entry_if to_sched ();
  cbtm_pop_if pop ();
  cbtm_axis_if #(
      .DATA_W(128),
      .USER_W(128)
  ) disp ();
  cbtm_feedback_if fb ();
  cbtm_group_if grp ();
  cbtm_wire_if wire_link ();
  cbtm_count_if cnt ();
  logic        dep_valid;
  logic [15:0] dep_queue;
  logic [47:0] dep_time;

  cbtm_wire #(
      .NOW_AT_RESET(START)
  ) u_wire (
      .clk        (clk),
      .rst_n      (rst_n),
      .pfc_pause  (pfc_pause),
      .global_stop(global_stop),
      .wire_link  (wire_link),
      .cfg        (cfg),
      .tm         (tm)
  );

  cbtm_group u_group (
      .clk       (clk),
      .rst_n     (rst_n),
      .direct    (direct),
      .released  (released),
      .returned  (returned_group),
      .activation(activation),
      .to_sched  (to_sched),
      .grp       (grp),
      .cfg       (cfg),
      .tm        (tm)
  );

  assign activation.op_valid = 1'b0;
  assign activation.op = '0;
  assign activation.res_valid = 1'b0;
  assign activation.res = '0;

  // The bench has no queue state table, so it runs dispatch without run slots
  cbtm_seed_if seed ();
  cbtm_run_if run ();

  assign seed.valid = 1'b0;
  assign seed.queue = '0;
  assign seed.data = '0;
  assign seed.pending = 1'b0;

  cbtm_dispatch #(
      .RUN_SLOT_COUNT(0)
  ) u_dispatch (
      .clk      (clk),
      .rst_n    (rst_n),
      .picked   (picked),
      .returned (returned),
      .pop      (pop),
      .disp     (disp),
      .dep_valid(dep_valid),
      .dep_queue(dep_queue),
      .dep_time (dep_time),
      .fb       (fb),
      .cnt      (cnt),
      .grp      (grp),
      .wire_link(wire_link),
      .cfg      (cfg),
      .tm       (tm),
      .seed     (seed),
      .run      (run)
  );

  // RETURN STALL
  // The bench can hold the return link, as the group limiter may, and
  // dispatch must then keep its return register unchanged.
  int  return_stall_percent = 0;
  bit  return_stall = 1'b0;
  int  return_stall_cycles = 0;

  always @(posedge clk) begin
    return_stall <= ($urandom_range(0, 99) < return_stall_percent);
    if (rst_n && returned.valid && return_stall) return_stall_cycles++;
  end

  assign returned_group.valid = returned.valid && !return_stall;
  assign returned.ready = returned_group.ready && !return_stall;

  // COMMIT WAIT AT THE LOOKUP
  // The bench sets rsp_pending itself, for the lookups of the picks that it
  // marked pending, so that a waiting commit can be placed on any pick. The
  // limiter's own flag is overridden, and its commits are applied once the
  // picks of the group have drained.
  logic pending_line[3];
  logic stand_in_pending;

  assign stand_in_pending = pending_line[2];

  // The limiter counts the picks in flight by its own flag at the pick, so
  // the flag that comes back with a return or a departure update is its own
  // and not the bench's.
  logic own_pending[NUM_QUEUES];
  logic own_pending_departed;

  always @(posedge clk) begin
    if (grp.check_valid) own_pending[u_dispatch.pick_data.entry.queue] <= u_group.pending[grp.check_group];
    if (dep_valid) own_pending_departed <= own_pending[queue_t'(dep_queue)];
  end

  always_comb begin
    returned_group.data = returned.data;
    returned_group.data.pending = own_pending[returned.data.item.entry.queue];
  end

  initial begin
    force grp.rsp_pending = stand_in_pending;
    force grp.upd_pending = own_pending_departed;
  end

  // CONFIGURATION
  logic sys_ready;

  always_ff @(posedge clk) begin
    sys_ready <= rst_n && cfg.group_init_done;
  end

  assign cfg.sys_ready = sys_ready;

  initial begin
    cfg.global_cfg = '{
        overhead: '0,
        release_lead: RELEASE_LEAD_RESET,
        lookahead: LOOKAHEAD_RESET,
        pause_map: {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0},
        shared_limit: count_t'(NUM_DESCRIPTORS)
    };
    cfg.group_commit_valid = 1'b0;
    cfg.group_commit = '0;
    cfg.group_status_req = 1'b0;
    cfg.group_status_group = '0;
  end

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "FAIL: dispatch, too many errors");
    end
  endtask

  // WINDOW ARITHMETIC
  // Written from the rules of the specification, apart from the RTL.
  function automatic longint signed view(time_t x, time_t reference);
    longint unsigned d;
    d = (longint'(x) - longint'(reference)) & (TIME_MOD - 1);
    return (d < WINDOW) ? longint'(d) : longint'(d) - longint'(TIME_MOD);
  endfunction

  function automatic time_t latest(time_t x, time_t y, time_t reference);
    return (view(x, reference) >= view(y, reference)) ? x : y;
  endfunction

  // GROUP MODEL
  typedef struct {
    longint unsigned sustain;
    longint unsigned peak;
    longint unsigned tau;
    longint unsigned limit;
    bit              enable;
    gen_t            gen;
    longint unsigned s_point;   // 48.16, modulo 2^64
    time_t           eligible;
    bit              full;  // S + tau behind now, so the next departure restarts at a - tau
  } group_model_t;

  group_model_t groups[NUM_GROUPS];

  // The init sweep writes group g in the g-th cycle after reset, at the
  // scrubber floor of that cycle
  initial begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      time_t floor_time;
      floor_time = time_t'(longint'(START) + 5000 * g + FLOOR_AHEAD);
      groups[g] = '{0, 0, 0, 0, 1'b0, '0, {16'(0), floor_time} << 16, floor_time, 1'b1};
    end
  end

  function automatic time_t ceil_point(longint unsigned s);
    return time_t'((s + 64'hFFFF) >> 16);
  endfunction

  // Returns the new bucket point and eligible time of group g after a departure.
  function automatic void group_step(int g, time_t a, int wire_bytes, output longint unsigned s_new,
                                     output time_t e_new);
    longint unsigned s;
    longint unsigned a_point;
    longint unsigned behind;
    longint unsigned prod_s;
    longint unsigned prod_p;
    s = groups[g].s_point;
    a_point = longint'(a) << 16;
    prod_s = longint'(wire_bytes) * groups[g].sustain;
    prod_p = longint'(wire_bytes) * groups[g].peak;
    behind = a_point - s;
    if (groups[g].full) begin
      s_new = a_point - (groups[g].tau << 16) + prod_s;
    end else if (((s - a_point) >> 16) < WINDOW || behind <= (groups[g].tau << 16)) begin
      s_new = s + prod_s;
    end else begin
      s_new = a_point - (groups[g].tau << 16) + prod_s;
    end
    e_new = latest(time_t'(a + ((prod_p + 64'hFFFF) >> 16)), ceil_point(s_new), a);
  endfunction

  // SCRIPTED PICKS
  typedef struct {
    entry_t   entry;
    pop_rsp_t pop;
    time_t    tie;
    charge_t  charge;
    bit       carried;  // returned by dispatch with its descriptor already popped
    bit       pending;  // its lookup reports a waiting commit
  } command_t;

  command_t pick_script[$];  // not yet taken
  command_t reoffers[$];  // returned through the group limiter, waiting to be taken again
  command_t expect_cmd[$];  // taken and not yet departed or returned, in take order
  int handle_count = 0;
  int pick_gap_percent = 0;
  int pending_percent = 0;

  // QUEUE NUMBERS
  // The group limiter parks entries by queue number, so a queue must have at
  // most one entry in flight, as in the full design. A requested queue that
  // is busy is replaced by the next free one.
  bit busy_queue[int];
  int next_queue = 0;

  function automatic queue_t take_queue(int preferred);
    int q;
    q = preferred % NUM_QUEUES;
    while (busy_queue.exists(q)) begin
      q = next_queue;
      next_queue = (next_queue + 1) % NUM_QUEUES;
    end
    busy_queue[q] = 1'b1;
    return queue_t'(q);
  endfunction

  // Scripted picks carry charge 0, which the limiter never added and which
  // retires nothing. With feed_limiter set, picks enter through the direct
  // input instead, and the stand-in scheduler offers them as they leave
  // to_sched, with the tie stamp and charge that the limiter gave them.
  bit       feed_limiter = 1'b0;
  command_t feed_cmd[int];
  entry_t   direct_offers[$];

  function automatic void add_pick(int queue, int cls, int group, int len, longint offset);
    entry_t   e;
    pop_rsp_t r;
    command_t c;
    e = '0;
    e.queue = take_queue(queue);
    e.cls = class_t'(cls);
    e.group = group_t'(group);
    e.gen = gen_t'($urandom);
    e.wire_len = len_t'(len + WIRE_EXTRA);
    e.eligible = time_t'(longint'(tm.now) + offset);
    e.due = e.eligible + time_t'($urandom_range(0, 100000));
    e.prod_sustain = product_t'({$urandom, $urandom});
    e.prod_peak = product_t'({$urandom, $urandom});
    r.queue = e.queue;
    r.handle = handle_t'(handle_count++);
    r.len = len_t'(len);
    r.last = 1'($urandom);
    r.next_len = len_t'($urandom_range(64, 9216));
    c = '{e, r, time_t'({$urandom, $urandom}), '0, 1'b0, 1'b0};
    if (feed_limiter) begin
      feed_cmd[int'(e.queue)] = c;
      direct_offers.push_back(e);
    end else begin
      pick_script.push_back(c);
    end
  endfunction

  function automatic sched_entry_t as_sched(command_t c);
    return '{entry: c.entry, tie: c.tie, charge: c.charge,
             desc: '{valid: c.carried, rsp: c.carried ? c.pop : '0}};
  endfunction

  // The stand-in scheduler offers, in each cycle, the oldest returned entry
  // whose class is not paused, or else the oldest scripted one. An offer that
  // is not taken may change in the next cycle, as the scheduler's may.
  int offer_source = 0;  // 0 none, 1 returned, 2 script
  int offer_index;

  // The descriptor store is always ready after its sweep
  int pop_latency = 2;
  int pop_ready_percent = 100;
  pop_rsp_t pop_line[$];
  int pop_due[$];

  initial picked.valid = 1'b0;

  always @(posedge clk) begin
    bit taken;
    bit popped;
    taken  = rst_n && picked.valid && picked.ready;
    popped = rst_n && pop.req_valid && pop.req_ready;
    pending_line[0] <= 1'b0;
    if (taken) begin
      command_t c;
      if (offer_source == 1) begin
        c = reoffers[offer_index];
        reoffers.delete(offer_index);
      end else begin
        c = pick_script[offer_index];
        pick_script.delete(offer_index);
      end
      if (picked.data != as_sched(c)) fail("stand-in scheduler offer changed");
      c.pending = ($urandom_range(0, 99) < pending_percent);
      pending_line[0] <= c.pending;
      expect_cmd.push_back(c);
      if (popped != !c.carried) begin
        fail($sformatf("pick of queue %0d with%s a carried descriptor, pop request %0b",
                       c.entry.queue, c.carried ? "" : "out", popped));
      end
      if (popped) begin
        if (pop.req_queue != c.entry.queue) begin
          fail($sformatf("pop of queue %0d, expected %0d", pop.req_queue, c.entry.queue));
        end
        pop_line.push_back(c.pop);
        pop_due.push_back(cycle + pop_latency);
      end
    end else if (popped) begin
      fail("pop without a pick");
    end

    offer_source = 0;
    if ($urandom_range(0, 99) >= pick_gap_percent) begin
      foreach (reoffers[i]) begin
        if (offer_source == 0 && !tm.class_paused[reoffers[i].entry.cls]) begin
          offer_source = 1;
          offer_index  = i;
        end
      end
      foreach (pick_script[i]) begin
        if (offer_source == 0 && !tm.class_paused[pick_script[i].entry.cls]) begin
          offer_source = 2;
          offer_index  = i;
        end
      end
    end
    picked.valid <= (offer_source != 0);
    if (offer_source == 1) picked.data <= as_sched(reoffers[offer_index]);
    if (offer_source == 2) picked.data <= as_sched(pick_script[offer_index]);
  end

  always @(posedge clk) begin
    pending_line[1] <= pending_line[0];
    pending_line[2] <= pending_line[1];
  end

  // DESCRIPTOR STORE RESPONDER
  // The store may keep a cycle free of head pops for a slot read, never two
  // in a row, and flags it on head_stall. A head pop offered in that cycle is
  // refused here, so a client that then changes or drops it trips the pop
  // checker.
  int   pop_stall_percent = 0;
  int   stalled_picks = 0;  // stall cycles with a heap pick that needs a pop
  logic pop_ready_draw;

  always_ff @(posedge clk) begin
    pop_ready_draw <= rst_n && ($urandom_range(0, 99) < pop_ready_percent);
    pop.head_stall <= rst_n && !pop.head_stall && (pop_stall_percent != 0)
        && ($urandom_range(0, 99) < pop_stall_percent);
  end

  assign pop.req_ready = pop_ready_draw && !(pop.head_stall && pop.req_kind == POP_HEAD);

  always @(posedge clk) begin
    if (rst_n && pop.head_stall) begin
      if (pop.req_valid && pop.req_kind == POP_HEAD) fail("head pop offered in a stall cycle");
      if (picked.valid && !picked.data.desc.valid) stalled_picks++;
    end
  end

  // The responders and counters below ignore the DUT while rst_n is low. Its
  // outputs hold their random initial values until the first reset edge.
  always @(posedge clk) begin
    pop.rsp_valid <= 1'b0;
    if (!rst_n) begin
      pop_due.delete();
      pop_line.delete();
    end else if (pop_due.size() != 0 && pop_due[0] == cycle + 1) begin
      void'(pop_due.pop_front());
      pop.rsp_valid <= 1'b1;
      pop.rsp <= pop_line.pop_front();
    end
  end

  // FEEDBACK SINK
  int credit_delay_max = 4;
  int credit_due[$];
  feedback_t expect_fb[$];
  int outstanding = 0;

  always @(posedge clk) begin
    fb.release_credit <= 1'b0;
    if (!rst_n) begin
      credit_due.delete();
    end else if (credit_due.size() != 0 && credit_due[0] <= cycle + 1) begin
      void'(credit_due.pop_front());
      fb.release_credit <= 1'b1;
    end
    if (rst_n && fb.valid) begin
      credit_due.push_back(cycle + 1 + $urandom_range(0, credit_delay_max));
      if (expect_fb.size() == 0) begin
        fail("unexpected feedback");
      end else begin
        if (fb.data != expect_fb[0]) begin
          fail($sformatf("feedback %p, expected %p", fb.data, expect_fb[0]));
        end
        void'(expect_fb.pop_front());
      end
    end
  end

  // ENTRY MERGE
  // The drivers offer each entry once and hold it until it is taken. An
  // entry is expected on to_sched exactly once and unchanged, a new one with
  // the tie stamp of the cycle it was taken in, no descriptor and the charge
  // of its group's contract. A new entry of a disabled group and a paused
  // return pass the merge register and leave in the next cycle, unless the
  // port carries an entry of the admission or return pipeline, and the merge
  // takes nothing until they have left. Bounces and new entries of enabled
  // groups may park, so only their content is checked. Returned entries go
  // back to the stand-in scheduler.
  localparam int RETURN_WAIT_LIMIT = 200;

  typedef struct {
    sched_entry_t item;
    bit           fast;  // passes the merge register
    bit           pick;  // offered to dispatch when it leaves
    bit           bounce;
    int           since;  // cycle in which the limiter took it
    bit           judged;  // its group was enabled when the limiter took it
    command_t     cmd;
  } held_t;

  held_t        held                [int];  // given to the limiter and not yet out, by queue
  entry_t       released_offers     [$];
  int           offer_gap_percent = 0;
  int           fast_queue = -1;  // queue of the entry in the merge register
  int           return_wait = 0;
  int           merged_in = 0;
  int           merged_out = 0;
  int           parked_in = 0;  // entries that took the admission pipeline
  int           fast_delays = 0;  // cycles a fast entry waited behind the pipelines
  int           contested = 0;  // cycles with both inputs offered
  int           last_contest_winner = -1;  // 0 direct, 1 released
  bit           commit_waiting[NUM_GROUPS];
  int           left_parked = 0;

  // Charges that left through a pipeline and were not retired by a
  // departure update or a bounce, per group and class
  longint       owed[NUM_GROUPS][NUM_CLASSES];

  initial begin
    foreach (owed[g, c]) owed[g][c] = 0;
  end

  task automatic retire_charge(int g, int c, charge_t charge);
    owed[g][c] -= longint'(charge);
    if (owed[g][c] < 0) begin
      fail($sformatf("charge %0h of group %0d class %0d retired and never added", charge, g, c));
      owed[g][c] = 0;
    end
  endtask

  // An entry of an enabled group may stay parked while its projection lies
  // beyond the release lead.
  function automatic bit may_stay_parked(entry_t e);
    int g;
    longint ahead;
    g = int'(e.group);
    if (!groups[g].enable) return 1'b0;
    ahead = groups[g].full ? 0 : view(groups[g].eligible, tm.now);
    if (ahead < 0) ahead = 0;
    for (int k = 0; k <= int'(e.cls); k++) begin
      if (!tm.class_paused[k]) ahead += owed[g][k];
    end
    return ahead > longint'(cfg.global_cfg.release_lead);
  endfunction

  // PROJECTION AT THE SEND
  // E_g and the full flag as the limiter holds them, written at the departure
  // update (with the retire of its charge), the commit and the scrub, unlike
  // the model's state, which moves at the handshake.
  time_t seen_eligible[NUM_GROUPS];
  bit    seen_full    [NUM_GROUPS];

  initial begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      seen_eligible[g] = groups[g].eligible;
      seen_full[g]     = groups[g].full;
    end
  end

  function automatic void see_state(int g, time_t eligible, bit full);
    seen_eligible[g] = eligible;
    seen_full[g]     = full;
  endfunction

  // E_p - (now + R) of an entry of group g and class c, from the state of
  // this cycle and the charges of the sends that have left the limiter
  function automatic longint send_excess(int g, int c);
    longint ahead;
    ahead = seen_full[g] ? 0 : view(seen_eligible[g], tm.now);
    if (ahead < 0) ahead = 0;
    for (int k = 0; k <= c; k++) begin
      if (!tm.class_paused[k]) ahead += owed[g][k];
    end
    return ahead - longint'(cfg.global_cfg.release_lead);
  endfunction

  // A send may be decided on the state of any cycle of the entry's stay. A
  // send that left before that cycle was decided before it, and so was every
  // send of the same group and class that left ahead of the entry and came
  // in before it, because a list sends in order. The lowest excess over the
  // stay, each with the charges of those sends that left after its cycle,
  // therefore bounds the one the decision saw. Each (g, c) keeps its samples
  // as a rising trail, because a sample followed by a lower one can never
  // give the lowest bound.
  typedef struct {
    int     at;
    longint excess;
  } sample_t;

  typedef struct {
    int     at;
    int     since;
    longint charge;
  } sent_t;

  sample_t excess_trail[NUM_GROUPS * NUM_CLASSES][$];
  sent_t   list_sent   [NUM_GROUPS * NUM_CLASSES][$];
  int      sends_checked = 0;
  longint  send_excess_max = -64'sd1 << 62;
  longint  phase_excess_max;  // the same since the start of a phase

  always @(negedge clk) begin
    if (rst_n && cfg.group_init_done) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (groups[g].enable) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            int l;
            longint x;
            l = g * NUM_CLASSES + c;
            x = send_excess(g, c);
            while (excess_trail[l].size() != 0 && excess_trail[l][$].excess >= x) begin
              void'(excess_trail[l].pop_back());
            end
            excess_trail[l].push_back('{at: cycle, excess: x});
          end
        end
      end
    end
  end

  // Samples and sends older than every held entry are dropped
  always @(negedge clk) begin
    if (cycle % 1024 == 0) begin
      int oldest;
      oldest = cycle;
      foreach (held[q]) if (held[q].since < oldest) oldest = held[q].since;
      for (int l = 0; l < NUM_GROUPS * NUM_CLASSES; l++) begin
        while (excess_trail[l].size() > 1 && excess_trail[l][0].at < oldest) begin
          void'(excess_trail[l].pop_front());
        end
        while (list_sent[l].size() != 0 && list_sent[l][0].at < oldest) begin
          void'(list_sent[l].pop_front());
        end
      end
    end
  end

  // The sample is taken in the read cycle of a decision, whose offset of
  // E_g the limiter forms with now one cycle later.
  localparam longint SEND_MARGIN = TICKS_PER_CYCLE;

  task automatic check_send(int q, held_t h);
    int l;
    bit found;
    longint lowest;
    l = int'(h.item.entry.group) * NUM_CLASSES + int'(h.item.entry.cls);
    found = 1'b0;
    foreach (excess_trail[l][i]) begin
      if (excess_trail[l][i].at >= h.since) begin
        longint bound;
        bound = excess_trail[l][i].excess;
        foreach (list_sent[l][k]) begin
          if (list_sent[l][k].at >= excess_trail[l][i].at && list_sent[l][k].since < h.since) begin
            bound += list_sent[l][k].charge;
          end
        end
        if (!found || bound < lowest) lowest = bound;
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("queue %0d sent with no projection sample since cycle %0d", q, h.since));
    end else begin
      sends_checked++;
      if (lowest > send_excess_max) send_excess_max = lowest;
      if (lowest > phase_excess_max) phase_excess_max = lowest;
      if (lowest > SEND_MARGIN) begin
        string how;
        how = h.bounce ? "bounced" : h.pick ? "new pick" : "new entry";
        fail($sformatf("queue %0d of group %0d class %0d sent to its heap (%s since cycle %0d) with E_p - now at least %0d ticks at its decision, R %0d",
                       q, h.item.entry.group, h.item.entry.cls,
                       how, h.since, lowest + longint'(cfg.global_cfg.release_lead),
                       cfg.global_cfg.release_lead));
      end
    end
    list_sent[l].push_back('{at: cycle, since: h.since, charge: longint'(h.item.charge)});
  endtask

  initial begin
    direct.valid   = 1'b0;
    direct.data    = '0;
    released.valid = 1'b0;
    released.data  = '0;
  end

  assign to_sched.ready = 1'b1;

  function automatic entry_t random_entry();
    entry_t e;
    e.queue = take_queue($urandom_range(0, NUM_QUEUES - 1));
    e.cls = class_t'($urandom);
    e.group = group_t'($urandom);
    e.gen = gen_t'($urandom);
    e.wire_len = len_t'($urandom_range(84, 9236 + 255));
    e.eligible = time_t'({$urandom, $urandom});
    e.due = time_t'({$urandom, $urandom});
    e.prod_sustain = product_t'({$urandom, $urandom});
    e.prod_peak = product_t'({$urandom, $urandom});
    return e;
  endfunction

  // ceil(w * I_s) of the active contract, 0 for a disabled group
  function automatic charge_t expected_charge(entry_t e);
    int g;
    g = int'(e.group);
    if (!groups[g].enable) return '0;
    return charge_t'((longint'(e.wire_len) * groups[g].sustain + 64'hFFFF) >> 16);
  endfunction

  // CONTRACT HISTORY
  // An entry is charged under the contract in force when the limiter sends
  // it, which can be any contract active between its arrival at the limiter
  // and its offer to the scheduler. A bounced command is charged again at
  // that send, so its carried charge does not come back with it.
  typedef struct {
    int              applied;  // cycle of the commit write
    longint unsigned sustain;
    bit              enable;
  } contract_change_t;

  contract_change_t contract_history[NUM_GROUPS][$];

  function automatic charge_t charge_under(entry_t e, longint unsigned sustain, bit enable);
    if (!enable) return '0;
    return charge_t'((longint'(e.wire_len) * sustain + 64'hFFFF) >> 16);
  endfunction

  function automatic bit charge_allowed(entry_t e, int since, charge_t charge);
    int g;
    bit at_arrival_seen;
    g = int'(e.group);
    if (charge == expected_charge(e)) return 1'b1;
    at_arrival_seen = 1'b0;
    for (int i = contract_history[g].size() - 1; i >= 0; i--) begin
      if (!at_arrival_seen) begin
        contract_change_t k;
        k = contract_history[g][i];
        if (charge == charge_under(e, k.sustain, k.enable)) return 1'b1;
        if (contract_history[g][i].applied <= since) at_arrival_seen = 1'b1;
      end
    end
    return !at_arrival_seen && charge == '0;  // disabled since reset
  endfunction

  function automatic int held_in_pipeline();
    int n;
    n = 0;
    foreach (held[q]) if (!held[q].fast) n++;
    return n;
  endfunction

  task automatic hold_entry(entry_t e, bit fast);
    held_t h;
    int q;
    q = int'(e.queue);
    h.item = '{entry: e, tie: tm.now, charge: expected_charge(e), desc: '0};
    h.fast = fast;
    h.bounce = 1'b0;
    h.since = cycle;
    h.judged = groups[int'(e.group)].enable;
    h.pick = feed_cmd.exists(q);
    if (h.pick) begin
      h.cmd = feed_cmd[q];
      feed_cmd.delete(q);
    end else begin
      merged_in++;
    end
    if (!fast) parked_in++;
    if (held.exists(q)) fail($sformatf("queue %0d given to the group limiter twice", q));
    held[q] = h;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      fast_queue = -1;
      return_wait = 0;
    end else begin
      int taken;
      bit register_full;
      bit direct_taken;
      bit released_taken;

      // Leaving
      if (to_sched.valid) begin
        int q;
        q = int'(to_sched.data.entry.queue);
        if (!held.exists(q)) begin
          fail($sformatf("queue %0d offered to the scheduler although no input gave it", q));
        end else begin
          held_t h;
          sched_entry_t seen;
          h = held[q];
          held.delete(q);
          seen = to_sched.data;
          if (!h.fast && charge_allowed(h.item.entry, h.since, seen.charge)) begin
            h.item.charge = seen.charge;
          end
          if (seen != h.item) begin
            fail($sformatf(
                 "to_sched queue %0d%s tie %0h charge %0h desc %0b, expected tie %0h charge %0h desc %0b",
                 q, h.bounce ? " (bounced)" : "", seen.tie, seen.charge, seen.desc.valid,
                 h.item.tie, h.item.charge, h.item.desc.valid));
          end
          if (fast_queue >= 0 && q != fast_queue) begin
            if (h.fast) fail("two entries in the merge register");
            fast_delays++;
          end
          if (q == fast_queue) fast_queue = -1;
          if (!h.fast && h.judged && groups[int'(h.item.entry.group)].enable) begin
            check_send(q, h);
          end
          if (!h.fast) owed[int'(h.item.entry.group)][int'(h.item.entry.cls)] += longint'(h.item.charge);
          if (h.item.desc.valid) begin
            reoffers.push_back('{h.item.entry, h.item.desc.rsp, h.item.tie, h.item.charge, 1'b1,
                                 1'b0});
          end else if (h.pick) begin
            command_t c;
            c = h.cmd;
            c.tie = h.item.tie;
            c.charge = h.item.charge;
            pick_script.push_back(c);
          end else begin
            busy_queue.delete(q);
            merged_out++;
          end
        end
      end else if (fast_queue >= 0) begin
        fail($sformatf("queue %0d taken and not offered to the scheduler in the next cycle",
                       fast_queue));
      end

      // Taking
      register_full = fast_queue >= 0;
      direct_taken = direct.valid && direct.ready;
      released_taken = released.valid && released.ready;
      taken = 0;
      if (returned_group.valid) begin
        if (direct_taken || released_taken) fail("entry input taken ahead of a returned entry");
        if (returned_group.ready) begin
          held_t h;
          int q;
          q = int'(returned_group.data.item.entry.queue);
          h.item = returned_group.data.item;
          h.fast = !returned_group.data.bounce;
          h.pick = 1'b0;
          h.bounce = returned_group.data.bounce;
          h.since = cycle;
          h.judged = groups[int'(h.item.entry.group)].enable;
          if (!h.fast) begin
            parked_in++;
            retire_charge(int'(h.item.entry.group), int'(h.item.entry.cls), h.item.charge);
          end
          if (held.exists(q)) fail($sformatf("queue %0d given to the group limiter twice", q));
          held[q] = h;
          if (h.fast) fast_queue = q;
          taken++;
          return_wait = 0;
        end else begin
          // A paused return waits only behind a full merge register or
          // pipeline, a bounce also behind a pass of its group.
          if (!returned_group.data.bounce && fast_queue < 0 && held_in_pipeline() == 0) begin
            fail("paused return not taken by an idle group limiter");
          end
          return_wait++;
          if (return_wait == RETURN_WAIT_LIMIT) begin
            fail($sformatf("returned entry not taken in %0d cycles", RETURN_WAIT_LIMIT));
          end
        end
      end else begin
        return_wait = 0;
      end
      if (direct_taken || released_taken) begin
        entry_t e;
        int g;
        bit fast;
        e = direct_taken ? direct.data : released.data;
        g = int'(e.group);
        fast = !groups[g].enable && !commit_waiting[g];
        hold_entry(e, fast);
        if (fast) fast_queue = int'(e.queue);
        taken += int'(direct_taken) + int'(released_taken);
      end
      if (taken > 1) fail("two entries merged in one cycle");
      if (taken != 0 && register_full) fail("entry taken while the merge register is full");
      if (direct.valid && released.valid) begin
        int winner;
        winner = released.ready ? 1 : 0;
        contested++;
        if (!direct.ready && !released.ready) begin
          if (!returned_group.valid && fast_queue < 0 && held_in_pipeline() == 0) begin
            fail("both inputs offered and neither taken");
          end
        end else if (winner == last_contest_winner) begin
          fail("merge did not alternate between two waiting inputs");
        end else begin
          last_contest_winner = winner;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (direct.valid && direct.ready) void'(direct_offers.pop_front());
    if (!direct.valid || direct.ready) begin
      if (direct_offers.size() != 0 && $urandom_range(0, 99) >= offer_gap_percent) begin
        direct.valid <= 1'b1;
        direct.data  <= direct_offers[0];
      end else begin
        direct.valid <= 1'b0;
      end
    end
    if (released.valid && released.ready) void'(released_offers.pop_front());
    if (!released.valid || released.ready) begin
      if (released_offers.size() != 0 && $urandom_range(0, 99) >= offer_gap_percent) begin
        released.valid <= 1'b1;
        released.data  <= released_offers[0];
      end else begin
        released.valid <= 1'b0;
      end
    end
  end

  // OUTPUT
  int ready_percent = 100;

  always_ff @(posedge clk) begin
    disp.tready <= ($urandom_range(0, 99) < ready_percent);
  end

  // STAMP MODEL
  time_t  wire_free;
  time_t  stamp_expect;
  logic   presented_last;
  logic   handshake_last;
  int     departures = 0;
  int     handshakes_in_window = 0;
  longint wire_ticks_in_window = 0;
  bit     measuring = 1'b0;
  time_t  first_departure;
  time_t  last_end;
  int     paused_since             [NUM_CLASSES];
  int     stop_since;

  typedef struct {
    int              group;
    bit              enable;  // S and E are checked only for an enabled group
    longint unsigned s_point;
    time_t           eligible;
    class_t          cls;
    charge_t         charge;
  } group_write_t;

  group_write_t expect_write[$];

  typedef struct {
    sched_entry_t item;
    bit           bounce;
    time_t        group_eligible;
  } return_expect_t;

  return_expect_t expect_return[$];
  time_t          load_now;
  logic    [31:0] load_lookahead;
  int             bounces_beyond = 0;
  int             bounces_pending = 0;

  // E_g of the model lies beyond the lookahead at a load in the cycle of now
  function automatic bit group_beyond(int g, time_t now, logic [31:0] lookahead);
    return groups[g].enable && !groups[g].full
        && view(groups[g].eligible, now) > longint'(lookahead);
  endfunction

  bit          departed     [int];
  int          returns = 0;
  int          beside_pause_departures = 0;  // of an unpaused class while another is paused
  bit          report_due = 1'b0;
  time_t       report_time;
  logic [15:0] report_queue;
  len_t        report_wire;

  always @(posedge clk) begin
    if (!rst_n) begin
      presented_last <= 1'b0;
      handshake_last <= 1'b0;
      report_due = 1'b0;
      wire_free = START;
    end else begin
      presented_last <= disp.tvalid;
      handshake_last <= disp.tvalid && disp.tready;

      // Hold wire_free at now once behind
      if (view(wire_free, tm.now) < 0) wire_free = tm.now;

      // New presentation
      if (disp.tvalid && (!presented_last || handshake_last)) begin
        command_t c;
        time_t p;
        int g;
        if (expect_cmd.size() == 0) begin
          fail("command without a pick");
        end else begin
          c = expect_cmd[0];
          g = int'(c.entry.group);
          p = latest(wire_free, tm.now, tm.now);
          p = latest(p, c.entry.eligible, tm.now);
          if (groups[g].enable && !groups[g].full) begin
            p = latest(p, groups[g].eligible, tm.now);
          end
          stamp_expect = p;
          if (disp.tdata[127:80] != p) begin
            fail($sformatf(
                 "stamp %0h, expected %0h (wire %0h now %0h Eq %0h Eg %0h)",
                 disp.tdata[127:80],
                 p,
                 wire_free,
                 tm.now,
                 c.entry.eligible,
                 groups[g].eligible
                 ));
          end
          if (disp.tdata[79:0] != {12'd0, 4'(c.entry.cls), 16'(c.entry.queue), 16'(c.pop.len),
                                   c.pop.handle}) begin
            fail($sformatf(
                 "command fields %0h, expected queue %0d handle %0d",
                 disp.tdata[79:0],
                 c.entry.queue,
                 c.pop.handle
                 ));
          end
          if (disp.tuser != {16'(c.entry.group), groups[g].gen, c.entry.gen, c.entry.due,
                             c.entry.eligible}) begin
            fail($sformatf("command TUSER %0h for queue %0d", disp.tuser, c.entry.queue));
          end
          if (tm.class_paused[c.entry.cls] && cycle - paused_since[c.entry.cls] >= CUTOFF - 1) begin
            fail($sformatf(
                 "class %0d presented %0d cycles into a pause",
                 c.entry.cls,
                 cycle - paused_since[c.entry.cls] + 1
                 ));
          end
          if (tm.stop && cycle - stop_since >= CUTOFF - 1) begin
            fail("command presented during stop");
          end
          if (c.pending) begin
            fail($sformatf("queue %0d presented although its lookup reported a waiting commit",
                           c.entry.queue));
          end
          if (group_beyond(g, load_now, load_lookahead)) begin
            fail($sformatf("queue %0d presented with E_g %0h beyond the lookahead at the load (now %0h)",
                           c.entry.queue, groups[g].eligible, load_now));
          end
        end
      end

      // Return and bounce
      // The command that goes back is the oldest one not presented. Its
      // expected content is fixed in the cycle of the load, from the model's
      // group state, and checked when the return link takes it.
      if (wire_link.cancel_valid) begin
        int k;
        k = disp.tvalid ? 1 : 0;
        if (expect_cmd.size() <= k) begin
          fail("returned entry that dispatch does not hold");
        end else begin
          command_t c;
          return_expect_t x;
          int g;
          bit paused;
          bit beyond;
          c = expect_cmd[k];
          g = int'(c.entry.group);
          c.carried = 1'b1;
          paused = tm.class_paused[c.entry.cls] && cycle - paused_since[c.entry.cls] >= CUTOFF - 4;
          beyond = group_beyond(g, tm.now, cfg.global_cfg.lookahead);
          x.item = as_sched(c);
          x.bounce = !paused;
          x.group_eligible = (groups[g].enable && !groups[g].full) ? groups[g].eligible : tm.now;
          if (!paused && !c.pending && !beyond) begin
            fail($sformatf("queue %0d sent back with no pause, no waiting commit and E_g %0h (now %0h)",
                           c.entry.queue, groups[g].eligible, tm.now));
          end
          if (!paused) begin
            if (c.pending) bounces_pending++;
            else bounces_beyond++;
          end
          expect_return.push_back(x);
          expect_cmd.delete(k);
        end
      end

      if (returned.valid && returned.ready) begin
        if (expect_return.size() == 0) begin
          fail("return with no command sent back");
        end else begin
          return_expect_t x;
          x = expect_return.pop_front();
          if (returned.data.item != x.item) begin
            fail($sformatf("returned queue %0d handle %0d charge %0h, expected queue %0d handle %0d charge %0h",
                           returned.data.item.entry.queue, returned.data.item.desc.rsp.handle,
                           returned.data.item.charge, x.item.entry.queue, x.item.desc.rsp.handle,
                           x.item.charge));
          end
          if (returned.data.bounce != x.bounce) begin
            fail($sformatf("queue %0d returned with bounce %0b, expected %0b",
                           x.item.entry.queue, returned.data.bounce, x.bounce));
          end else if (x.bounce && returned.data.group_eligible != x.group_eligible) begin
            fail($sformatf("queue %0d bounced with E_g %0h, expected %0h", x.item.entry.queue,
                           returned.data.group_eligible, x.group_eligible));
          end
          if (!x.bounce) returns++;
        end
      end

      // Departure report, one cycle after the handshake
      if (report_due) begin
        if (!dep_valid || dep_time != report_time || dep_queue != report_queue) begin
          fail($sformatf(
               "departure %0b %0h q%0d, expected %0h q%0d",
               dep_valid,
               dep_time,
               dep_queue,
               report_time,
               report_queue
               ));
        end
        if (!cnt.dep_valid || 16'(cnt.dep_queue) != report_queue || cnt.dep_wire != report_wire) begin
          fail($sformatf("counter event %0b q%0d w%0d, expected q%0d w%0d", cnt.dep_valid,
                         cnt.dep_queue, cnt.dep_wire, report_queue, report_wire));
        end
      end else if (dep_valid || cnt.dep_valid) begin
        fail("departure report without a handshake");
      end
      report_due = 1'b0;

      // Departure
      if (disp.tvalid && disp.tready) begin
        command_t c;
        time_t a;
        int g;
        int w;
        c = expect_cmd.pop_front();
        g = int'(c.entry.group);
        if (departed.exists(int'(c.pop.handle))) begin
          fail($sformatf("handle %0d departed twice", c.pop.handle));
        end
        departed[int'(c.pop.handle)] = 1'b1;
        busy_queue.delete(int'(c.entry.queue));
        if (!tm.class_paused[c.entry.cls]) begin
          bit beside;
          beside = 1'b0;
          for (int k = 0; k < NUM_CLASSES; k++) begin
            if (tm.class_paused[k] && cycle - paused_since[k] >= CUTOFF + 2) beside = 1'b1;
          end
          if (beside) beside_pause_departures++;
        end
        w = int'(c.entry.wire_len);
        a = latest(stamp_expect, tm.now, tm.now);
        report_due  = 1'b1;
        report_time = a;
        report_queue = 16'(c.entry.queue);
        report_wire = c.entry.wire_len;
        if (view(a, tm.now) < 0 || view(a, wire_free) < 0 && view(wire_free, tm.now) >= 0) begin
          fail("departure overlaps the previous frame");
        end
        expect_fb.push_back('{queue: c.entry.queue, gen: c.entry.gen, departure: a,
                            eligible: c.entry.eligible, prod_sustain: c.entry.prod_sustain,
                            prod_peak: c.entry.prod_peak, last: c.pop.last,
                            next_len: c.pop.next_len, run: 1'b0, exact: 1'b0,
                            run_end: 1'b0, times: '0, late: 1'b0});
        if (groups[g].enable) begin
          longint unsigned s_new;
          time_t e_new;
          group_step(g, a, w, s_new, e_new);
          groups[g].s_point  = s_new;
          groups[g].eligible = e_new;
          groups[g].full     = 1'b0;
          expect_write.push_back('{g, 1'b1, s_new, e_new, c.entry.cls, c.charge});
        end else begin
          expect_write.push_back('{g, 1'b0, 0, '0, c.entry.cls, c.charge});
          touched_disabled[g] = 1'b1;
        end
        if (measuring) begin
          if (handshakes_in_window == 0) first_departure = a;
          handshakes_in_window++;
          wire_ticks_in_window += 64 * w;
          last_end = a + time_t'(64 * w);
        end
        wire_free = a + time_t'(64 * w);
        departures++;
      end

      // Group state written back
      if (grp.upd_valid) begin
        if (expect_write.size() == 0) begin
          fail("unexpected group write");
        end else begin
          group_write_t x;
          x = expect_write.pop_front();
          retire_charge(int'(grp.upd_group), int'(grp.upd_class), grp.upd_charge);
          if (x.enable) see_state(x.group, x.eligible, 1'b0);
          if (int'(grp.upd_group) != x.group || grp.upd_class != x.cls
              || grp.upd_charge != x.charge) begin
            fail($sformatf("departure update group %0d class %0d charge %0h, expected %0d %0d %0h",
                           grp.upd_group, grp.upd_class, grp.upd_charge, x.group, x.cls,
                           x.charge));
          end
          if (x.enable && (grp.upd_s_point != x.s_point || grp.upd_eligible != x.eligible)) begin
            fail($sformatf(
                 "group %0d write S %0h E %0h, expected group %0d S %0h E %0h",
                 grp.upd_group,
                 grp.upd_s_point,
                 grp.upd_eligible,
                 x.group,
                 x.s_point,
                 x.eligible
                 ));
          end
        end
      end
    end
    load_now = tm.now;
    load_lookahead = cfg.global_cfg.lookahead;
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!tm.class_paused[c]) paused_since[c] <= cycle + 1;
    end
    if (!tm.stop) stop_since <= cycle + 1;
  end

  // PAUSE AND STOP MASKS
  // Each class is paused in the cycle after a pause input mapped to it is
  // high, and reset clears both masks.
  logic [NUM_CLASSES-1:0] paused_expect;
  logic                   stop_expect;
  bit                     masks_known = 1'b0;
  int                     mask_checks = 0;

  always @(posedge clk) begin
    if (masks_known) begin
      mask_checks++;
      if (tm.class_paused != paused_expect || tm.stop != stop_expect) begin
        fail($sformatf("pause mask %b stop %b, expected %b %b (rst_n %b)", tm.class_paused,
                       tm.stop, paused_expect, stop_expect, rst_n));
      end
    end
    paused_expect = '0;
    stop_expect   = 1'b0;
    if (rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int p = 0; p < 8; p++) begin
          if (pfc_pause[p] && int'(cfg.global_cfg.pause_map[p]) == c) paused_expect[c] = 1'b1;
        end
      end
      stop_expect = global_stop;
    end
    masks_known = 1'b1;
  end

  // PICK GATE
  // The gate is predicted from the wire link as the wire unit sees it: the
  // wire end of launched frames, kept no earlier than now, plus the wire time
  // of picks reserved and not yet launched or cancelled. A launch or cancel
  // counts from the next cycle, a reserve in its own cycle.
  time_t           gate_wire_free;
  longint unsigned gate_pending;
  bit              gate_expect;
  bit              gate_known = 1'b0;
  logic [31:0]     gate_lookahead_last;
  int              gate_checks = 0;
  int              gate_closed = 0;  // checked cycles with the gate closed by the lookahead

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_wire_free = START;
      gate_pending = 0;
      gate_expect = 1'b0;
      gate_known = 1'b1;
    end else if (gate_known) begin
      longint unsigned reserve;
      longint signed reach;
      time_t now_next;

      // A lookahead written by the sequence below can race the edge, so the
      // cycle after a change is not checked.
      if (cfg.global_cfg.lookahead == gate_lookahead_last) begin
        gate_checks++;
        if (wire_link.pick_allowed != gate_expect) begin
          fail($sformatf("pick gate %b, expected %b (pending %0d ticks)", wire_link.pick_allowed,
                         gate_expect, gate_pending));
        end
      end

      now_next = tm.now + time_t'(TICKS_PER_CYCLE);
      reserve = wire_link.reserve_valid ? 64 * longint'(wire_link.reserve_wire) : 0;
      // The picks that the gate admits are made at now_next, and wire_free is
      // never earlier than now at that point.
      reach = view(gate_wire_free, now_next);
      if (reach < 0) reach = 0;
      reach += longint'(gate_pending + reserve);
      gate_expect = !global_stop && reach < longint'(cfg.global_cfg.lookahead);
      if (!global_stop && !gate_expect) gate_closed++;

      gate_pending += reserve;
      if (wire_link.cancel_valid) gate_pending -= 64 * longint'(wire_link.cancel_wire);
      if (wire_link.launch_valid) begin
        gate_pending -= 64 * longint'(wire_link.launch_wire);
        gate_wire_free = wire_link.launch_time + time_t'(64 * longint'(wire_link.launch_wire));
      end else if (view(gate_wire_free, now_next) < 0) begin
        gate_wire_free = now_next;
      end
    end
    gate_lookahead_last = cfg.global_cfg.lookahead;
  end

  // WINDOW EDGE MONITOR
  // Time of the last handshake, and a count of frames whose wire end lands
  // exactly 2^43 ahead of the next cycle's now
  time_t handshake_now;
  int    edge_hits = 0;

  always @(posedge clk) begin
    if (rst_n && disp.tvalid && disp.tready) begin
      handshake_now = tm.now;
      if (wire_link.launch_valid
          && wire_link.launch_time + time_t'(64 * longint'(wire_link.launch_wire))
             == tm.now + time_t'(2 * TICKS_PER_CYCLE) + time_t'(WINDOW)) begin
        edge_hits++;
      end
    end
  end

  // COMMAND RAM COVERAGE
  // Heads read from the command RAM, heads forwarded from a write in the
  // cycle before, and the deepest backlog of waiting commands
  int ram_heads = 0;
  int forwarded_heads = 0;
  int deepest_backlog = 0;

  always @(posedge clk) begin
    if (rst_n && u_dispatch.command_take && u_dispatch.u_command.slot_count != 0) begin
      if (u_dispatch.u_command.forward_valid) forwarded_heads++;
      else ram_heads++;
    end
    if (rst_n && int'(u_dispatch.u_command.slot_count) > deepest_backlog) begin
      deepest_backlog = int'(u_dispatch.u_command.slot_count);
    end
  end

  // LOAD CHECK COVERAGE
  // Cycles in which the next command was held because it failed the check
  // against the group state after a departure of its own group in the same
  // cycle, and bounces sent while the output held a command of another group
  int chain_holds = 0;
  int bounces_beside = 0;

  always @(posedge clk) begin
    if (rst_n && u_dispatch.handshake && u_dispatch.chain && u_dispatch.presentable
        && !u_dispatch.load && !u_dispatch.send_back) begin
      chain_holds++;
    end
    if (rst_n && u_dispatch.bounce && disp.tvalid) bounces_beside++;
  end

  // SCRUBBER
  localparam longint unsigned CLAMP_DISTANCE = TIME_MOD - FLOOR_AHEAD;

  time_t check_now;
  bit    check_next = 1'b0;
  bit    visit_open = 1'b0;
  bit    visit_needed;
  bit    visit_written;
  bit    visit_cancelled;
  int    visit_group = 0;
  int    scrub_writes = 0;
  int    scrub_checked = 0;
  int    scrub_skipped = 0;
  int    scrub_fills = 0;  // writes that found a full bucket not yet marked
  int    last_scrub_group = -1;
  int    last_scrub_cycle;
  int    visits_since_write = 0;
  int    last_visit_cycle = -1;
  bit    touched_disabled[NUM_GROUPS];  // a departure while disabled, so the state is not the model's

  // Points carry 16 fraction bits, so the 64-bit difference wraps with them.
  function automatic bit far_behind(longint unsigned point, time_t reference);
    longint unsigned d;
    d = point - (longint'(reference) << 16);
    return d >= (WINDOW << 16) && -d >= (CLAMP_DISTANCE << 16);
  endfunction

  // TDT = S + tau behind now, with S rounded up to whole ticks
  function automatic bit bucket_full(int g, time_t reference);
    time_t tdt;
    tdt = ceil_point(groups[g].s_point) + time_t'(groups[g].tau);
    return view(tdt, reference) < 0;
  endfunction

  function automatic bit group_pending(int g);
    foreach (expect_write[i]) begin
      if (expect_write[i].group == g) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      check_next = 1'b0;
    end else begin
      // The check cycle follows the side read. A visit that the model expects
      // to write must write, unless another write to the group cancels it.
      if (check_next) begin
        int g;
        g = int'(u_group.scrub_group);
        check_now = tm.now;
        if (visit_open && visit_needed && !visit_written && !visit_cancelled) begin
          fail($sformatf("scrubber left group %0d unwritten", visit_group));
        end
        visit_open = !group_pending(g) && !touched_disabled[g];
        visit_group = g;
        visit_written = 1'b0;
        visit_cancelled = 1'b0;
        visit_needed = far_behind(groups[g].s_point, check_now)
            || far_behind(longint'(groups[g].eligible) << 16, check_now)
            || (!groups[g].full && bucket_full(g, check_now));
      end
      check_next = u_group.side_rd_en;

      // Visits start on a free-running period, so two visits are a whole
      // number of periods apart, however long a write waited.
      if (u_group.side_rd_en) begin
        if (last_visit_cycle >= 0 && ((cycle - last_visit_cycle) % SCRUB_PERIOD != 0
                                      || cycle == last_visit_cycle)) begin
          fail($sformatf("scrub visit %0d cycles after the previous one", cycle - last_visit_cycle));
        end
        last_visit_cycle = cycle;
        visits_since_write++;
      end
      if (u_group.scrub_cancel || group_pending(visit_group)) visit_cancelled = 1'b1;
      if (u_group.scrub_write) visit_written = 1'b1;

      if (u_group.scrub_write) begin
        int g;
        int visits;
        int expect_group;
        g = int'(u_group.scrub_group);
        scrub_writes++;

        // Visit order
        // A write can wait behind commit and departure writes for as long as
        // they come in every cycle, so the visits are counted, not the cycles.
        if (last_scrub_group >= 0) begin
          visits = visits_since_write;
          expect_group = (last_scrub_group + visits) % NUM_GROUPS;
          if (visits == 0 || g != expect_group) begin
            fail($sformatf(
                 "scrub of group %0d %0d cycles after group %0d, expected group %0d",
                 g,
                 cycle - last_scrub_cycle,
                 last_scrub_group,
                 expect_group
                 ));
          end
        end
        last_scrub_group = g;
        last_scrub_cycle = cycle;
        visits_since_write = 0;

        // Clamped state
        // The check is skipped while a departure write of the group is still
        // on its way. The model already holds the departed state, and that
        // write replaces whatever the scrubber wrote.
        if (group_pending(g) || touched_disabled[g]) begin
          scrub_skipped++;
        end else begin
          longint unsigned s_expect;
          time_t e_expect;
          bit full_expect;
          time_t floor_time;
          floor_time  = time_t'(longint'(check_now) + FLOOR_AHEAD);
          s_expect    = groups[g].s_point;
          e_expect    = groups[g].eligible;
          full_expect = groups[g].full || bucket_full(g, check_now);
          if (far_behind(s_expect, check_now)) begin
            s_expect = longint'(floor_time) << 16;
          end
          if (far_behind(longint'(e_expect) << 16, check_now)) begin
            e_expect = floor_time;
          end
          if (u_group.scrub_state.s_point != s_expect || u_group.scrub_state.eligible != e_expect
              || u_group.scrub_state.full != full_expect) begin
            fail($sformatf(
                 "scrub of group %0d wrote S %0h E %0h full %0b, expected S %0h E %0h full %0b (now %0h)",
                 g,
                 u_group.scrub_state.s_point,
                 u_group.scrub_state.eligible,
                 u_group.scrub_state.full,
                 s_expect,
                 e_expect,
                 full_expect,
                 check_now
                 ));
          end
          if (full_expect && !groups[g].full) scrub_fills++;
          groups[g].s_point  = s_expect;
          groups[g].eligible = e_expect;
          groups[g].full     = full_expect;
          see_state(g, e_expect, full_expect);
          scrub_checked++;
        end
      end
    end
  end

  // COMMITS
  // The model applies a commit when the RTL writes it, with the rule of the
  // specification. The cycle whose now the conversion takes is not seen at
  // the ports, so every cycle from the commit handshake to the write is
  // tried, and the model keeps the first one that gives the written state.
  function automatic longint unsigned converted_point(int g, longint unsigned tau,
                                                      longint unsigned limit, time_t now_applied);
    logic signed [79:0] d;
    logic signed [79:0] floor_distance;
    logic signed [79:0] limit_distance;
    floor_distance = -(80'(CLAMP_BEHIND) <<< 16);
    limit_distance = 80'(limit) <<< 16;
    d = (80'(view(time_t'(groups[g].s_point >> 16), now_applied)) <<< 16) +
        80'(groups[g].s_point & 64'hFFFF) + ((80'(groups[g].tau) - 80'(tau)) <<< 16);
    if (d > limit_distance) d = limit_distance;
    if (d < floor_distance) d = floor_distance;
    return (longint'(now_applied) << 16) + 64'(d);
  endfunction

  task automatic commit_group(int g, longint unsigned sustain, longint unsigned peak,
                              longint unsigned burst, bit enable);
    group_commit_t   c;
    longint unsigned tau;
    longint unsigned limit;
    time_t           recorded_now;
    tau = (burst * sustain) >> 16;
    limit = (591104 * sustain + 64'hFFFF) >> 16;
    c = '0;
    c.group = group_t'(g);
    c.cfg.sustain = interval_t'(sustain);
    c.cfg.peak = interval_t'(peak);
    c.cfg.burst = burst_t'(burst);
    c.cfg.enable = enable;
    c.derived.tau = tau_t'(tau);
    c.derived.debt_limit = LIMIT_W'(limit);
    @(posedge clk);
    cfg.group_commit <= c;
    cfg.group_commit_valid <= 1'b1;
    do @(posedge clk); while (!cfg.group_commit_ready);
    recorded_now = tm.now - time_t'(TICKS_PER_CYCLE);
    cfg.group_commit_valid <= 1'b0;
    commit_waiting[g] = 1'b1;
    wait (u_group.commit_write);
    commit_waiting[g] = 1'b0;
    @(negedge clk);
    begin
      longint unsigned s_new;
      longint unsigned s_first;
      time_t e_new;
      time_t e_first;
      time_t now_applied;
      int span;
      bit matched;
      span = int'(view(tm.now, recorded_now) / TICKS_PER_CYCLE);
      matched = 1'b0;
      for (int k = 0; k <= span && !matched; k++) begin
        now_applied = recorded_now + time_t'(k * TICKS_PER_CYCLE);
        s_new = converted_point(g, tau, limit, now_applied);
        e_new = latest(groups[g].eligible, ceil_point(s_new), now_applied);
        if (k == 0) begin
          s_first = s_new;
          e_first = e_new;
        end
        matched = u_group.state_wr_data.s_point == s_new && u_group.state_wr_data.eligible == e_new;
      end
      if (!matched || u_group.state_wr_data.full != groups[g].full) begin
        fail($sformatf(
             "commit of group %0d wrote S %0h E %0h full %0b, expected S %0h E %0h full %0b, or a now up to %0d cycles later",
             g,
             u_group.state_wr_data.s_point,
             u_group.state_wr_data.eligible,
             u_group.state_wr_data.full,
             s_first,
             e_first,
             groups[g].full,
             span
             ));
        s_new = s_first;
        e_new = e_first;
      end
      groups[g].s_point = s_new;
      groups[g].eligible = e_new;
      groups[g].sustain = sustain;
      groups[g].peak = peak;
      groups[g].tau = tau;
      groups[g].limit = limit;
      groups[g].enable = enable;
      groups[g].gen = groups[g].gen + 1'b1;
      see_state(g, e_new, groups[g].full);
      contract_history[g].push_back('{applied: cycle, sustain: sustain, enable: enable});
    end
  endtask

  // PHASES
  function automatic longint projected_ahead(int g, int cls);
    longint ahead;
    ahead = groups[g].full ? 0 : view(groups[g].eligible, tm.now);
    if (ahead < 0) ahead = 0;
    for (int k = 0; k <= cls; k++) begin
      if (!tm.class_paused[k]) ahead += owed[g][k];
    end
    return ahead;
  endfunction

  task automatic report_held(int most);
    int shown;
    shown = 0;
    foreach (held[q]) begin
      if (shown < most) begin
        int g;
        g = int'(held[q].item.entry.group);
        $display("  held: queue %0d group %0d class %0d, %s since cycle %0d, group %s%s, E_p - now %0d ticks (R %0d)",
                 q, g, held[q].item.entry.cls,
                 held[q].bounce ? "bounced" : (held[q].pick ? "new pick" : "new entry"),
                 held[q].since, groups[g].enable ? "enabled" : "disabled",
                 groups[g].full ? " and full" : "", projected_ahead(g, int'(held[q].item.entry.cls)),
                 cfg.global_cfg.release_lead);
      end
      shown++;
    end
  endtask

  // Waits until the wire end is behind now and no pick holds wire time, as
  // the pick gate model sees them, and one cycle more.
  task automatic wait_wire_idle(int limit);
    int start;
    start = cycle;
    while ((view(gate_wire_free, tm.now) > 0 || gate_pending != 0) && cycle - start < limit) begin
      @(posedge clk);
    end
    if (view(gate_wire_free, tm.now) > 0 || gate_pending != 0) begin
      fail($sformatf("wire not idle after %0d cycles", limit));
    end
    @(posedge clk);
  endtask

  task automatic drain(int limit);
    int start;
    start = cycle;
    while ((pick_script.size() != 0 || reoffers.size() != 0 || expect_cmd.size() != 0
            || expect_fb.size() != 0 || expect_return.size() != 0 || held.size() != 0
            || direct_offers.size() != 0 || released_offers.size() != 0)
           && cycle - start < limit) begin
      @(posedge clk);
    end
    foreach (held[q]) begin
      if (!held[q].pick && !held[q].item.desc.valid && may_stay_parked(held[q].item.entry)) begin
        left_parked++;
        held.delete(q);
      end
    end
    if (pick_script.size() != 0 || reoffers.size() != 0 || expect_cmd.size() != 0
        || held.size() != 0 || direct_offers.size() != 0) begin
      fail($sformatf("%0d commands never departed, %0d of them held by the group limiter",
                     pick_script.size() + reoffers.size() + expect_cmd.size() + held.size()
                     + direct_offers.size(), held.size()));
      report_held(8);
      pick_script.delete();
      reoffers.delete();
      expect_cmd.delete();
      held.delete();
      direct_offers.delete();
    end
    repeat (20) @(posedge clk);

    // With nothing in flight, every pick must have been accounted for: its
    // wire time launched or given back, its feedback credit returned.
    if (u_dispatch.in_flight != 0 || u_dispatch.credit_used != 0 || u_wire.pending_now != 0) begin
      fail($sformatf("idle with %0d picks in flight, %0d credits used, %0d ticks pending",
                     u_dispatch.in_flight, u_dispatch.credit_used, u_wire.pending_now));
    end
  endtask

  task automatic measure(string name, int count, int group, real min_utilization, real min_rate);
    int  start_cycle;
    real utilization;
    real rate;
    real cycles;
    int  departures_before;
    departures_before = departures;
    for (int i = 0; i < count; i++) begin
      add_pick(i % 64, i % 4, group, 64, -1000);
    end
    while (departures == departures_before) @(posedge clk);
    repeat (200) @(posedge clk);
    handshakes_in_window = 0;
    wire_ticks_in_window = 0;
    measuring = 1'b1;
    start_cycle = cycle;
    while (pick_script.size() > 100) @(posedge clk);
    measuring = 1'b0;
    cycles = real'(cycle - start_cycle);
    rate = real'(handshakes_in_window) / cycles;
    utilization = real'(wire_ticks_in_window) / real'(view(last_end, first_departure));
    $display("%s: %0d departures in %0.0f cycles, %0.4f per cycle (%0.1f Mpps), wire %0.2f %%",
             name, handshakes_in_window, cycles, rate, rate * 320.0, utilization * 100.0);
    if (utilization < min_utilization || rate < min_rate) begin
      fail($sformatf("%s below target: utilization %0.4f, rate %0.4f", name, utilization, rate));
    end
    drain(5000);
  endtask

  task automatic random_traffic(int count);
    for (int i = 0; i < count; i++) begin
      int len;
      len = ($urandom_range(0, 9) == 0) ? $urandom_range(1519, 9216) : $urandom_range(64, 1518);
      add_pick($urandom_range(0, 200), $urandom_range(0, NUM_CLASSES - 1), $urandom_range(0, 5),
               len, longint'($urandom_range(0, 400000)) - 100000);
    end
  endtask

  initial begin
    if (!$value$plusargs("pop_latency=%d", pop_latency)) pop_latency = 2;
    $display("dispatch test, pop latency %0d", pop_latency);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (sys_ready);
    repeat (5) @(posedge clk);

    // Contracts: group 0 stays disabled
    commit_group(1, 64 << 16, 64 << 16, 20000, 1'b1);  // link rate
    commit_group(2, 256 << 16, 128 << 16, 3000, 1'b1);  // 50 Gb/s, peak 100 Gb/s
    commit_group(3, 1280 << 16, 640 << 16, 4000, 1'b1);  // 10 Gb/s, peak 20 Gb/s
    commit_group(4, (200 << 16) + 12345, (90 << 16) + 777, 100000, 1'b1);
    commit_group(5, 512 << 16, 512 << 16, 0, 1'b0);

    // Full group bucket
    // The S and E of a full bucket must not count, whatever they hold. Group 6
    // gets a full bucket whose S and E read far ahead, a state that only the
    // flag overrides, so its first pick must leave at once and restart the
    // bucket at a - tau.
    commit_group(6, 640 << 16, 320 << 16, 50000, 1'b1);
    repeat (10) @(posedge clk);
    begin
      time_t far_ahead;
      far_ahead = tm.now + (time_t'(1) << 42);
      u_group.u_state_check_ram.mem[6] = {far_ahead, 16'h0, far_ahead, 1'b1};
      u_group.u_state_side_ram.mem[6] = {far_ahead, 16'h0, far_ahead, 1'b1};
      groups[6].s_point = longint'(far_ahead) << 16;
      groups[6].eligible = far_ahead;
      groups[6].full = 1'b1;
      see_state(6, far_ahead, 1'b1);
    end
    for (int i = 0; i < 4; i++) add_pick(20, 1, 6, 500, 0);
    drain(20000);

    // Directed group recurrence: back-to-back packets of one group
    for (int i = 0; i < 6; i++) add_pick(7, 1, 3, 1000, 0);
    for (int i = 0; i < 6; i++) add_pick(8 + i % 2, 1, 2 + i % 2, 200 + 300 * i, 0);
    drain(20000);

    // One pick per cycle with the lookahead out of the way
    cfg.global_cfg.lookahead = 32'hFFFF_FFFF;
    measure("picks, 64-byte frames, no lookahead limit", 3000, 0, 0.995, 0.995);
    cfg.global_cfg.lookahead = LOOKAHEAD_RESET;
    repeat (3000) @(posedge clk);

    // Line rate with 64-byte frames, ungrouped
    measure("line rate, 64-byte frames", 3000, 0, 0.995, 0.995 * 5000.0 / 5376.0);

    // One group limited to the link rate
    measure("one group at link rate, 64-byte frames", 3000, 1, 0.995, 0.995 * 5000.0 / 5376.0);

    // Stalled output with the lookahead open, so that waiting commands pile up
    cfg.global_cfg.lookahead = 32'hFFFF_FFFF;
    ready_percent = 0;
    for (int i = 0; i < 400; i++) add_pick(i % 32, i % NUM_CLASSES, i % 6, 64 + 7 * i, -1000);
    repeat (60) @(posedge clk);
    ready_percent = 30;
    repeat (300) @(posedge clk);
    ready_percent = 100;
    drain(50000);
    cfg.global_cfg.lookahead = LOOKAHEAD_RESET;

    // Random traffic with backpressure on every side
    ready_percent = 60;
    pick_gap_percent = 20;
    credit_delay_max = 12;
    feed_limiter = 1'b1;
    random_traffic(1500);
    feed_limiter = 1'b0;
    drain(300000);

    // Commit while traffic runs
    random_traffic(300);
    repeat (100) @(posedge clk);
    commit_group(2, 300 << 16, 100 << 16, 9000, 1'b1);
    repeat (200) @(posedge clk);
    commit_group(4, 100 << 16, 64 << 16, 50, 1'b1);
    drain(300000);

    // Pause of one class with a stalled output
    ready_percent = 100;
    pick_gap_percent = 0;
    for (int i = 0; i < 200; i++) add_pick(i % 16, (i % 3 == 0) ? 2 : 0, i % 4, 64 + i, 0);
    repeat (30) @(posedge clk);
    ready_percent = 0;
    pfc_pause[2] <= 1'b1;
    repeat (40) @(posedge clk);
    ready_percent = 50;
    repeat (200) @(posedge clk);
    pfc_pause[2] <= 1'b0;
    ready_percent = 100;
    drain(20000);

    // Paused picks go back to their heap
    // In each round the output stalls while dispatch fills with commands of
    // classes 0 and 2, then class 2 is paused and the output runs again.
    // Class 2 commands that reach the output stage after the cutoff must go
    // back with their descriptors, class 0 must keep departing, and the
    // returned entries must depart once the pause ends.
    begin
      int returns_before;
      int beside_before;
      returns_before = returns;
      beside_before  = beside_pause_departures;
      cfg.global_cfg.lookahead = 32'hFFFF_FFFF;
      for (int round = 0; round < 30; round++) begin
        for (int i = 0; i < 24; i++) add_pick(i % 16, (i % 2 == 0) ? 2 : 0, i % 4, 64 + 13 * i, 0);
        ready_percent = 0;
        repeat (20) @(posedge clk);
        pfc_pause[2] <= 1'b1;
        repeat (14) @(posedge clk);
        ready_percent = (round % 2 == 0) ? 100 : 40;
        repeat (60) @(posedge clk);
        pfc_pause[2] <= 1'b0;
        repeat (20) @(posedge clk);
      end
      ready_percent = 100;
      drain(50000);
      cfg.global_cfg.lookahead = LOOKAHEAD_RESET;
      $display("paused picks: %0d returned, %0d departures of another class during the pauses",
               returns - returns_before, beside_pause_departures - beside_before);
      if (returns - returns_before < 50 || beside_pause_departures - beside_before < 100) begin
        fail("too few returns or departures of another class during the pauses");
      end
    end

    // Global stop
    for (int i = 0; i < 300; i++) add_pick(i % 16, i % NUM_CLASSES, i % 6, 64 + i * 3, 0);
    repeat (20) @(posedge clk);
    global_stop <= 1'b1;
    repeat (100) @(posedge clk);
    global_stop <= 1'b0;
    drain(20000);

    // Group far ahead
    // Group 7 runs at 1 Gb/s with no burst, so after each departure its E_g
    // lies about 560 cycles ahead, far beyond the lookahead. Its picked
    // commands must bounce at the load while class 0 of group 0 keeps
    // departing, and the return link stalls at random. The scripted picks
    // bypass the limiter, so all but the first bounce once. A bounced command
    // is charged again when the limiter sends it back, and the limiter sends
    // it only once its group can send it within R, so it rarely bounces a
    // second time. 24 commands are scripted for at least 20 bounces.
    begin
      int beyond_before;
      int departures_before;
      beyond_before = bounces_beyond;
      commit_group(7, 12800 << 16, 640 << 16, 0, 1'b1);
      return_stall_percent = 30;
      for (int i = 0; i < 24; i++) add_pick(70 + i % 2, 1, 7, 200, 0);
      repeat (40) @(posedge clk);
      departures_before = departures;
      for (int i = 0; i < 300; i++) add_pick(80 + i % 8, 0, 0, 64 + i, 0);
      drain(50000);
      return_stall_percent = 0;
      $display("group far ahead: %0d bounces, %0d departures", bounces_beyond - beyond_before,
               departures - departures_before);
      if (bounces_beyond - beyond_before < 20) fail("group far ahead: too few bounces");
    end

    // Waiting commit at the lookup
    // A fifth of the lookups report a waiting commit, so their commands
    // bounce at the load, enabled groups and disabled ones alike, while the
    // return link stalls and the output applies backpressure.
    begin
      int pending_before;
      int stall_before;
      pending_before = bounces_pending;
      stall_before = return_stall_cycles;
      pending_percent = 20;
      return_stall_percent = 50;
      ready_percent = 70;
      random_traffic(1200);
      repeat (6000) @(posedge clk);
      pending_percent = 0;
      drain(100000);
      return_stall_percent = 0;
      ready_percent = 100;
      $display("waiting commits: %0d bounces, return link stalled in %0d cycles",
               bounces_pending - pending_before, return_stall_cycles - stall_before);
      if (bounces_pending - pending_before < 50 || return_stall_cycles - stall_before < 50) begin
        fail("waiting commits: too few bounces or return stalls");
      end
    end

    // Wire end at the window edge
    // A frame of w = 1,020 wire bytes that departs at a = E_q in cycle t,
    // with now = n, ends at a + 65,280. With E_q = n + 10,000 + 2^43 - 65,280
    // the end lies exactly 2^43 ahead of n + 10,000, which is the next now in
    // cycle t + 1. An end 2^43 ahead counts as behind, so wire_free must be
    // held at now from cycle t + 1 on, the pick gate must stay open, and the
    // frames that follow, whose eligible times are already behind, must be
    // stamped at now. E_q is 2^43 - 55,280 ahead of n, inside the window, so
    // the edge frame leaves at E_q. The delay from the pick to the handshake
    // is measured first with one frame on the idle unit.
    // The frames that follow the edge frame run only with +window_edge
    // (its own test). Without them the phase checks the pick gate.
    // Both picks wait for an idle wire, because a long frame left by the
    // phase before keeps the pick gate closed and would move the handshake.
    begin
      longint delay;
      time_t pick_now;
      int wire_bytes;
      int departures_before;
      ready_percent = 100;
      pick_gap_percent = 0;
      wait_wire_idle(2000);
      departures_before = departures;
      pick_now = tm.now;
      add_pick(60, 0, 0, 200, 0);
      drain(2000);
      if (departures != departures_before + 1) fail("window edge: delay not measured");
      delay = view(handshake_now, pick_now);

      wire_bytes = 1000 + WIRE_EXTRA;
      edge_hits = 0;
      wait_wire_idle(2000);
      add_pick(61, 0, 0, 1000, delay + 2 * TICKS_PER_CYCLE + longint'(WINDOW) - 64 * wire_bytes);
      if ($test$plusargs("window_edge")) begin
        for (int i = 0; i < 6; i++) add_pick(62 + i, 0, 0, 64 + i, 0);
      end
      drain(2000);
      $display("wire window edge: handshake %0d cycles after the pick, %0d ends at the edge",
               delay / TICKS_PER_CYCLE, edge_hits);
      if (edge_hits != 1) fail("wire end never landed exactly on the window edge");
    end

    // Walk against its own charges
    // A command of group 1 is held at the stalled output, so a commit of the
    // group stays pending while 16 entries of class 0 park behind it. When
    // the output frees, the commit is applied and return passes send the
    // heads. Each head is charged 44,800 ticks, more than the group's
    // departures retire in the cycles between two heads, so the projection
    // reaches R before the list is empty, and each head must be decided with
    // the charges of the heads sent before it.
    begin
      int checked_before;
      int start;
      checked_before = sends_checked;
      phase_excess_max = -64'sd1 << 62;
      ready_percent = 0;
      pick_gap_percent = 0;
      feed_limiter = 1'b1;
      add_pick(300, 0, 1, 680, 0);
      start = cycle;
      while (!disp.tvalid && cycle - start < 2000) @(posedge clk);
      if (!disp.tvalid) fail("walk against its charges: holding command not presented");
      fork
        commit_group(1, 64 << 16, 64 << 16, 20000, 1'b1);
      join_none
      repeat (8) @(posedge clk);
      for (int i = 0; i < 16; i++) add_pick(301 + i, 0, 1, 680, 0);
      repeat (60) @(posedge clk);
      if (!commit_waiting[1]) fail("walk against its charges: commit applied before the output freed");
      ready_percent = 100;
      wait fork;
      feed_limiter = 1'b0;
      drain(20000);
      $display("walk against its charges: %0d sends checked, highest excess %0d ticks",
               sends_checked - checked_before, phase_excess_max);
      if (sends_checked - checked_before < 17) fail("walk against its charges: sends missing");
      if (phase_excess_max < -64'sd44800) fail("walk against its charges: R never came within a charge");
    end

    // Entries pass the group limiter unchanged, first back to back, then with gaps
    for (int pass = 0; pass < 2; pass++) begin
      int merged_before;
      int parked_before;
      merged_before = merged_out;
      parked_before = left_parked;
      offer_gap_percent = (pass == 0) ? 0 : 50;
      for (int i = 0; i < 40; i++) begin
        direct_offers.push_back(random_entry());
        released_offers.push_back(random_entry());
      end
      drain(5000);
      if (merged_out + left_parked - merged_before - parked_before != 80) begin
        fail($sformatf("group limiter passed %0d of 80 entries and holds %0d parked",
                       merged_out - merged_before, left_parked - parked_before));
      end
    end
    $display("group limiter: %0d entries through the admission pipeline, %0d left parked, fast path delayed in %0d cycles",
             parked_in, left_parked, fast_delays);
    if (merged_in != merged_out + left_parked || contested < 40 || parked_in == 0) begin
      fail($sformatf("merge: %0d in, %0d out, %0d contested cycles, %0d through the admission pipeline",
                     merged_in, merged_out, contested, parked_in));
    end

    // Head pops kept out of stall cycles
    // The store flags about one cycle in four, with gaps in the picks and
    // backpressure, so a pick that waits can leave or give way to a stalled
    // output. Short ungrouped frames keep the phase brief, and it runs last
    // because it draws random numbers in every cycle.
    begin
      int stalled_before;
      int start;
      stalled_before = stalled_picks;
      start = cycle;
      ready_percent = 60;
      pick_gap_percent = 20;
      pop_stall_percent = 30;
      for (int i = 0; i < 600; i++) begin
        add_pick($urandom_range(0, 200), $urandom_range(0, NUM_CLASSES - 1), 0,
                 $urandom_range(64, 256), 0);
      end
      drain(20000);
      pop_stall_percent = 0;
      $display("head stall: a pick waited in %0d stall cycles of %0d", stalled_picks - stalled_before,
               cycle - start);
      if (stalled_picks - stalled_before < 50) fail("head stall: too few picks met a stall cycle");
    end

    if (expect_write.size() != 0) fail("group writes missing");
    if (expect_return.size() != 0) fail("returns missing");
    $display("bounces: %0d with E_g beyond the lookahead, %0d with a waiting commit, %0d beside a presented command, %0d holds behind a departure of the group",
             bounces_beyond, bounces_pending, bounces_beside, chain_holds);
    if (chain_holds == 0 || bounces_beside == 0) fail("load check paths not exercised");
    if (departed.size() != handle_count) begin
      fail($sformatf("%0d of %0d handles departed", departed.size(), handle_count));
    end
    $display("%0d cycles, %0d scrub writes, %0d checked, %0d skipped, %0d marked full", cycle,
             scrub_writes, scrub_checked, scrub_skipped, scrub_fills);
    if (scrub_checked < 8) fail($sformatf("only %0d scrub writes checked", scrub_checked));
    if (mask_checks < cycle - 10) fail($sformatf("pause masks checked in %0d cycles", mask_checks));
    $display("pick gate checked in %0d cycles, closed by the lookahead in %0d", gate_checks,
             gate_closed);
    if (gate_checks < cycle - 20 || gate_closed == 0) fail("pick gate not exercised");
    $display("command heads: %0d from the RAM, %0d forwarded, deepest backlog %0d", ram_heads,
             forwarded_heads, deepest_backlog);
    if (ram_heads == 0 || forwarded_heads == 0 || deepest_backlog < 4) begin
      fail("command RAM paths not exercised");
    end
    $display("%0d departures, time wrapped: %0b", departures, tm.now < START);
    $display("sends of enabled groups checked against R: %0d, highest excess %0d ticks",
             sends_checked, send_excess_max);
    if (sends_checked < 100) fail("too few sends of enabled groups checked against R");
    if (errors != 0) begin
      $fatal(1, "FAIL: dispatch, %0d errors", errors);
    end
    $display("PASS: dispatch");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL: dispatch, watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule

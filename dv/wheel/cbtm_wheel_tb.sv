// Unit testbench of the timing wheel against a slot-order model.
module cbtm_wheel_tb
  import cbtm_pkg::*;
#(
    parameter int NODES = NUM_QUEUES  // node count of the wheel under test
);

  // Cycles an entry may take to leave after its slot end comes within the
  // lead, before counting the entries that left in between (two cycles each)
  // and the cycles the output was held by backpressure. Three cycles of
  // horizon pipeline, two of scan, one list push, three through the list
  // FIFO and three through the drain.
  localparam int RELEASE_BOUND = 12;
  // An entry that went past level 0 may also wait for the cascade: a fixed
  // latency for the walks through level 1 (and level 2), plus two cycles for
  // each coarse entry ahead of it in cascade order. Those are the coarse
  // entries of its own level-1 slot or an earlier one, and the level-2 entries
  // of its own level-2 slot, either still in the wheel when it leaves or
  // released while it waited. Two cycles, because a cascade takes turns with
  // direct inserts on a shared level.
  localparam int CASCADE_LATENCY = 16;
  localparam int FIT_MARGIN = 64;  // fine slots
  localparam int TIMELY_MARGIN = 4;  // accepted this early, an entry is never late
  localparam int MAX_CYCLES = 2_000_000;
  localparam int DRAIN_LIMIT = 40_000;
  localparam int LEVEL1_SHIFT = WHEEL_SLOT_SHIFT + WHEEL_SLOT_W;
  localparam int LEVEL2_SHIFT = LEVEL1_SHIFT + WHEEL_SLOT_W;
  localparam longint ABSOLUTE_BASE = 64'sd1 << 52;  // unwrapped time of time 0 after reset
  localparam longint unsigned TIME_MASK = (64'd1 << TIME_W) - 1;
  localparam longint unsigned SLOT_TICKS = 64'd1 << WHEEL_SLOT_SHIFT;
  localparam int FINE_SLOTS = 1 << WHEEL_SLOT_W;
  localparam longint unsigned NEAR_WRAP = (64'd1 << TIME_W) - 64'd600 * TICKS_PER_CYCLE;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  cbtm_entry_if ins ();
  cbtm_entry_if released ();
  cbtm_cfg_if cfg ();
  cbtm_time_if tm ();

  cbtm_wheel #(
      .NUM_NODES(NODES)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ins     (ins),
      .released(released),
      .cfg     (cfg),
      .tm      (tm)
  );

  // CONFIGURATION
  logic [LEAD_W-1:0] lead;

  always_comb begin
    cfg.global_cfg = '0;
    cfg.global_cfg.release_lead = lead;
    cfg.sys_ready = 1'b1;
    tm.class_paused = '0;
    tm.stop = 1'b0;
  end

  // MODEL STATE
  entry_t stored_entry[NODES];
  bit in_model[NODES];
  bit busy[NODES];  // queued to send or in the wheel
  int busy_count;
  longint accept_cycle[NODES];
  longint may_cycle[NODES];
  int slot_lists[longint unsigned][$];
  int in_model_count;

  // Cascade accounting, on unwrapped times
  longint absolute_now;
  longint ticks_per_cycle;
  bit coarse[NODES];  // aimed past level 0 on arrival
  bit aimed_level2[NODES];
  longint level1_point[NODES];
  longint level2_point[NODES];
  int coarse_by_point[longint];  // coarse entries in the wheel per level-1 point
  int level2_by_point[longint];  // level-2 entries in the wheel per level-2 point
  longint coarse_out_total;
  longint coarse_out_history[];
  longint coarse_total;
  longint closest_cascade;  // largest delay less bound of a coarse entry

  entry_t send_list[$];
  longint cycle;
  longint out_total;
  longint out_history[];
  longint stall_history[];
  longint stall_total;
  longint inserts_total;
  longint late_inserts;
  longint ready_low_while_valid;
  longint sustained_inserts;
  longint sustained_cycles;
  longint max_excess;
  longint max_delay;
  bit have_timely;
  longint unsigned last_timely_end;
  // Largest now + R since reset. After R is lowered the wheel may release an
  // entry whose E lies below it.
  logic [TIME_W-1:0] horizon_reached;
  bit horizon_known;
  longint rule_cycle[NODES];  // first cycle the entry may leave by that horizon
  int lead_changes;
  int lead_lowered;
  int errors;

  // STIMULUS CONTROLS
  int insert_percent;
  int ready_percent;
  bit check_sustained;
  logic [TIME_W-1:0] now_start;
  bit now_load;

  function automatic longint unsigned slot_of(logic [TIME_W-1:0] eligible);
    return longint'(eligible >> WHEEL_SLOT_SHIFT);
  endfunction

  function automatic logic [TIME_W-1:0] slot_end(logic [TIME_W-1:0] eligible);
    return TIME_W'(((eligible >> WHEEL_SLOT_SHIFT) + 1) << WHEEL_SLOT_SHIFT);
  endfunction

  function automatic entry_t make_entry(int queue, logic [TIME_W-1:0] eligible);
    entry_t e;
    e.queue = queue_t'(queue);
    e.cls = class_t'($urandom);
    e.group = group_t'($urandom);
    e.gen = gen_t'($urandom);
    e.wire_len = len_t'(LEN_MIN + WIRE_EXTRA + ($urandom % (LEN_MAX - LEN_MIN + 1)));
    e.eligible = eligible;
    e.due = eligible + time_t'({$urandom, $urandom});
    e.prod_sustain = product_t'({$urandom, $urandom});
    e.prod_peak = product_t'({$urandom, $urandom});
    return e;
  endfunction

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 10) begin
      $display("FAIL wheel: too many errors");
      $fatal(1);
    end
  endfunction

  function automatic void clear_model();
    for (int q = 0; q < NODES; q++) begin
      in_model[q] = 1'b0;
      busy[q] = 1'b0;
    end
    busy_count = 0;
    slot_lists.delete();
    coarse_by_point.delete();
    level2_by_point.delete();
    in_model_count = 0;
    have_timely = 1'b0;
  endfunction

  // MODEL: ACCEPT
  // An entry counts as coarse when it lies beyond level 0 as seen from
  // now + R, less a margin for the scan running behind that horizon. It also
  // counts when it may be routed behind a coarse entry still waiting: one of
  // its own level-1 slot, or one of an earlier level-1 slot that the horizon
  // has already left (the cascade lags). It counts as aimed at level 2 when it
  // may lie beyond level 1, or when a level-2 entry of its slot is waiting.
  function automatic void classify(int q, logic [TIME_W-1:0] eligible, logic [TIME_W-1:0] now);
    longint absolute_eligible = absolute_now + longint'(time_diff(eligible, now));
    longint absolute_horizon = absolute_now + longint'(lead);
    longint lowest;
    bit beyond;
    bit behind_coarse;
    level1_point[q] = absolute_eligible >>> LEVEL1_SHIFT;
    level2_point[q] = absolute_eligible >>> LEVEL2_SHIFT;
    beyond = (absolute_eligible >>> WHEEL_SLOT_SHIFT)
        >= (absolute_horizon >>> WHEEL_SLOT_SHIFT) + FINE_SLOTS - FIT_MARGIN;
    behind_coarse = coarse_by_point.exists(level1_point[q]);
    behind_coarse |= coarse_by_point.first(
        lowest
    ) && lowest < level1_point[q] && lowest < (absolute_horizon >>> LEVEL1_SHIFT);
    aimed_level2[q] = (level1_point[q] >= (absolute_horizon >>> LEVEL1_SHIFT) + FINE_SLOTS - 1)
        || level2_by_point.exists(level2_point[q]);
    coarse[q] = beyond || behind_coarse || aimed_level2[q];
    if (coarse[q]) begin
      coarse_total++;
      coarse_by_point[level1_point[q]]++;
    end
    if (aimed_level2[q]) begin
      level2_by_point[level2_point[q]]++;
    end
  endfunction

  function automatic longint cascade_ahead(int q, longint base);
    longint point;
    longint ahead = coarse_out_total - coarse_out_history[base];
    if (coarse_by_point.first(point)) begin
      do begin
        if (point > level1_point[q]) break;
        ahead += coarse_by_point[point];
      end while (coarse_by_point.next(
          point
      ));
    end
    ahead--;  // the entry itself
    if (aimed_level2[q]) begin
      ahead += level2_by_point[level2_point[q]] - 1;
    end
    return ahead;
  endfunction

  function automatic void forget_coarse(int q);
    if (coarse[q]) begin
      coarse_by_point[level1_point[q]]--;
      if (coarse_by_point[level1_point[q]] == 0) begin
        coarse_by_point.delete(level1_point[q]);
      end
      coarse_out_total++;
    end
    if (aimed_level2[q]) begin
      level2_by_point[level2_point[q]]--;
      if (level2_by_point[level2_point[q]] == 0) begin
        level2_by_point.delete(level2_point[q]);
      end
    end
  endfunction

  function automatic logic [TIME_W-1:0] horizon_in_force(logic [TIME_W-1:0] now);
    logic [TIME_W-1:0] current = now + TIME_W'(lead);
    return (horizon_known && time_diff(horizon_reached, current) > 0) ? horizon_reached : current;
  endfunction

  function automatic longint cycle_within(logic [TIME_W-1:0] eligible, logic [TIME_W-1:0] horizon);
    longint delta = longint'(time_diff(slot_end(eligible), horizon));
    return (delta <= 0) ? cycle : cycle + (delta + ticks_per_cycle - 1) / ticks_per_cycle;
  endfunction

  // The bound runs from the cycle in which the slot end comes within now + R
  // as R now stands. An entry that was already due keeps its cycle unless a
  // lower R takes the slot out of reach again.
  function automatic void model_lead_change(logic [TIME_W-1:0] now);
    longint lead_cycle;
    for (int q = 0; q < NODES; q++) begin
      if (in_model[q]) begin
        lead_cycle = cycle_within(stored_entry[q].eligible, now + TIME_W'(lead));
        if (may_cycle[q] > cycle || lead_cycle > cycle) begin
          may_cycle[q] = lead_cycle;
        end
      end
    end
  endfunction

  function automatic void model_accept(entry_t e, logic [TIME_W-1:0] now);
    longint delta;
    int q = int'(e.queue);
    if (in_model[q]) begin
      fail($sformatf("testbench inserted queue %0d twice", q));
    end
    stored_entry[q] = e;
    in_model[q] = 1'b1;
    in_model_count++;
    inserts_total++;
    accept_cycle[q] = cycle;
    delta = longint'(time_diff(slot_end(e.eligible), now + TIME_W'(lead)));
    if (delta <= 0) begin
      may_cycle[q] = cycle;
      late_inserts++;
    end else begin
      may_cycle[q] = cycle + (delta + ticks_per_cycle - 1) / ticks_per_cycle;
    end
    rule_cycle[q] = cycle_within(e.eligible, horizon_in_force(now));
    classify(q, e.eligible, now);
    slot_lists[slot_of(e.eligible)].push_back(q);
  endfunction

  // MODEL: RELEASE
  function automatic void model_release(entry_t e, logic [TIME_W-1:0] now);
    int q = int'(e.queue);
    longint unsigned slot = slot_of(e.eligible);
    longint base;
    longint delay;
    longint allowed;
    longint cascade;
    bit timely;
    if (!in_model[q]) begin
      fail($sformatf("queue %0d released without an entry", q));
      return;
    end
    if (e !== stored_entry[q]) begin
      fail($sformatf("queue %0d released with altered fields", q));
    end

    // Insertion order within the slot
    if (!slot_lists.exists(slot) || slot_lists[slot].size() == 0) begin
      fail($sformatf("queue %0d released from slot %0h that the model holds empty", q, slot));
    end else if (slot_lists[slot][0] != q) begin
      fail($sformatf("slot %0h released queue %0d ahead of queue %0d", slot, q, slot_lists[slot][0]
           ));
      foreach (slot_lists[slot][i]) begin
        if (slot_lists[slot][i] == q) begin
          slot_lists[slot].delete(i);
          break;
        end
      end
    end else begin
      void'(slot_lists[slot].pop_front());
    end
    if (slot_lists.exists(slot) && slot_lists[slot].size() == 0) begin
      slot_lists.delete(slot);
    end

    // Never before the slot end comes within the largest now + R so far
    if (time_diff(slot_end(e.eligible), horizon_in_force(now)) > 0) begin
      fail($sformatf(
           "queue %0d released early: slot end %0h, largest now + lead %0h",
           q,
           slot_end(
               e.eligible
           ),
           horizon_in_force(
               now
           )
           ));
    end

    // Within the bound after it may leave
    base = (may_cycle[q] > accept_cycle[q]) ? may_cycle[q] : accept_cycle[q];
    delay = cycle - base;
    allowed = RELEASE_BOUND + 2 * (out_total - out_history[base])
        + (stall_total - stall_history[base]);
    if (coarse[q]) begin
      cascade = CASCADE_LATENCY + 2 * cascade_ahead(q, base);
      allowed += cascade;
      if (delay - allowed > closest_cascade) begin
        closest_cascade = delay - allowed;
      end
    end
    if (delay > allowed) begin
      fail($sformatf("queue %0d released %0d cycles after it could, bound %0d", q, delay, allowed));
    end
    if (!coarse[q] && delay - allowed + RELEASE_BOUND > max_excess) begin
      max_excess = delay - allowed + RELEASE_BOUND;
    end
    if (delay > max_delay) begin
      max_delay = delay;
    end

    // Slot order among entries that reached level 0 in time. A coarse entry
    // may reach it late, after a busy cascade.
    timely = !coarse[q] && (accept_cycle[q] + TIMELY_MARGIN <= rule_cycle[q]);
    if (timely) begin
      if (have_timely && time_diff(slot_end(e.eligible), TIME_W'(last_timely_end)) < 0) begin
        fail($sformatf("queue %0d of slot %0h released after a later slot", q, slot));
      end
      if (!have_timely || time_diff(slot_end(e.eligible), TIME_W'(last_timely_end)) > 0) begin
        last_timely_end = longint'(slot_end(e.eligible));
      end
      have_timely = 1'b1;
    end

    forget_coarse(q);
    in_model[q] = 1'b0;
    busy[q] = 1'b0;
    busy_count--;
    in_model_count--;
  endfunction

  // CYCLE PROCESS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_history[cycle] = out_total;
    stall_history[cycle] = stall_total;
    coarse_out_history[cycle] = coarse_out_total;
    if (cycle >= MAX_CYCLES - 1) begin
      $display("FAIL wheel: watchdog at cycle %0d", cycle);
      $fatal(1);
    end

    if (!rst_n) begin
      if (now_load) begin
        tm.now <= now_start;
        absolute_now <= ABSOLUTE_BASE + longint'(now_start);
      end else begin
        tm.now <= tm.now + TIME_W'(ticks_per_cycle);
        absolute_now <= absolute_now + ticks_per_cycle;
      end
      released.ready <= 1'b0;
      horizon_known = 1'b0;
    end else begin
      tm.now <= tm.now + TIME_W'(ticks_per_cycle);
      absolute_now <= absolute_now + ticks_per_cycle;
      horizon_reached = horizon_in_force(tm.now);
      horizon_known = 1'b1;

      if (released.valid && released.ready) begin
        model_release(released.data, tm.now);
        out_total++;
      end
      if (released.valid && !released.ready) begin
        stall_total++;
      end

      if (check_sustained && ins.valid && !ins.ready) begin
        ready_low_while_valid++;
      end
      if (ins.valid && ins.ready) begin
        model_accept(ins.data, tm.now);
        void'(send_list.pop_front());
      end

      released.ready <= ($urandom % 100) < ready_percent;
    end

    // The offer stays up once made, reset included.
    if (ins.valid && !(ins.ready && rst_n)) begin
      ins.valid <= 1'b1;
    end else if (send_list.size() > 0 && ($urandom % 100) < insert_percent) begin
      ins.valid <= 1'b1;
      ins.data  <= send_list[0];
    end else begin
      ins.valid <= 1'b0;
    end
  end

  // STIMULUS HELPERS
  function automatic logic [TIME_W-1:0] horizon_now();
    return tm.now + TIME_W'(lead);
  endfunction

  function automatic int pick_free_queue();
    int q;
    if (busy_count >= NODES) begin
      return -1;
    end
    for (int tries = 0; tries < 64 * NODES; tries++) begin
      q = int'($urandom % NODES);
      if (!busy[q]) begin
        return q;
      end
    end
    return -1;
  endfunction

  function automatic void queue_insert(int q, logic [TIME_W-1:0] eligible);
    busy[q] = 1'b1;
    busy_count++;
    send_list.push_back(make_entry(q, eligible));
  endfunction

  task automatic reset_dut(logic [TIME_W-1:0] start_time);
    rst_n = 1'b0;
    now_start = start_time;
    now_load = 1'b1;
    @(negedge clk);
    now_load = 1'b0;
    repeat (4) @(negedge clk);
    clear_model();
    for (int i = 0; i < send_list.size(); i++) begin
      busy[int'(send_list[i].queue)] = 1'b1;
      busy_count++;
    end
    rst_n = 1'b1;
  endtask

  task automatic wait_drained(string phase, int limit = DRAIN_LIMIT);
    int waited = 0;
    while ((in_model_count > 0 || send_list.size() > 0 || ins.valid) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $display("FAIL wheel: %s did not drain, %0d entries left", phase, in_model_count);
      $fatal(1);
    end
    repeat (20) @(negedge clk);
    if (released.valid) begin
      fail($sformatf("%s: output valid with an empty model", phase));
    end
    $display("phase %s done at cycle %0d, %0d inserted so far", phase, cycle, inserts_total);
  endtask

  // PHASES
  task automatic phase_slot_order();
    int offsets[10] = '{40, 3, 17, 100, 64, 63, 65, 700, 4000, 128};
    logic [TIME_W-1:0] base;
    base = TIME_W'(((horizon_now() >> WHEEL_SLOT_SHIFT) + 1) << WHEEL_SLOT_SHIFT);
    insert_percent = 100;
    ready_percent = 100;
    for (int i = 0; i < 60; i++) begin
      queue_insert(
          i,
          base + TIME_W'(offsets[(i*7)%10]) * TIME_W'(SLOT_TICKS) + TIME_W'($urandom % SLOT_TICKS));
    end
    wait_drained("slot order");
  endtask

  task automatic phase_late();
    logic [TIME_W-1:0] target;
    insert_percent = 100;
    ready_percent = 100;

    // Entries placed in time, then more for the same slot once it is due
    target = horizon_now() + TIME_W'(30 * TICKS_PER_CYCLE);
    for (int i = 0; i < 8; i++) begin
      queue_insert(100 + i, target + TIME_W'(i));
    end
    repeat (45) @(negedge clk);
    for (int i = 8; i < 16; i++) begin
      queue_insert(100 + i, target + TIME_W'(i));
    end

    // Already due on arrival, and at the exact edge of the lead
    queue_insert(120, tm.now - TIME_W'(1_000_000));
    queue_insert(121, tm.now);
    queue_insert(122, horizon_now());
    queue_insert(123, horizon_now() + TIME_W'(SLOT_TICKS));
    wait_drained("late entries");
  endtask

  task automatic phase_level_edge();
    logic [TIME_W-1:0] base;
    insert_percent = 100;
    ready_percent = 100;
    base = TIME_W'((horizon_now() >> WHEEL_SLOT_SHIFT) << WHEEL_SLOT_SHIFT);
    for (int i = 0; i < 64; i++) begin
      queue_insert(200 + i,
                   base + TIME_W'(FINE_SLOTS - 32 + (i % 8)) * TIME_W'(SLOT_TICKS) + TIME_W'(i));
    end
    for (int i = 64; i < 128; i++) begin
      queue_insert(200 + i, base + TIME_W'($urandom % (FINE_SLOTS - 32)) * TIME_W'(SLOT_TICKS));
    end
    wait_drained("level edge");
  endtask

  task automatic phase_crowd(int count, int percent);
    logic [TIME_W-1:0] target;
    insert_percent = 100;
    ready_percent = percent;
    target = horizon_now() + TIME_W'(1000 * TICKS_PER_CYCLE);
    for (int i = 0; i < count; i++) begin
      queue_insert(i, target);
    end
    wait_drained($sformatf("crowd of %0d", count));
  endtask

  task automatic phase_sustained(int cycles);
    int q;
    // Keep the queues in flight well below the queue count at one insert per cycle
    int unsigned spread = (NODES / 2 * TICKS_PER_CYCLE < (1 << 22))
        ? NODES / 2 * TICKS_PER_CYCLE : (1 << 22);
    insert_percent = 100;
    ready_percent = 100;
    ready_low_while_valid = 0;
    check_sustained = 1'b1;
    sustained_cycles = cycles;
    // Fill the offer pipeline before the measured window
    for (int c = -3; c < cycles; c++) begin
      if (c == 0) begin
        sustained_inserts = inserts_total;
      end
      while (send_list.size() < 4) begin
        q = pick_free_queue();
        if (q < 0) break;
        queue_insert(q, horizon_now() + TIME_W'(64'(TICKS_PER_CYCLE) * 8 + $urandom % spread));
      end
      @(negedge clk);
    end
    sustained_inserts = inserts_total - sustained_inserts;
    wait_drained("sustained");
    check_sustained = 1'b0;
    if (ready_low_while_valid != 0) begin
      fail($sformatf("ready was low for %0d cycles of sustained inserts", ready_low_while_valid));
    end
    if (sustained_inserts != longint'(cycles)) begin
      fail($sformatf("%0d inserts in %0d cycles of sustained offers", sustained_inserts, cycles));
    end
  endtask

  task automatic random_traffic(int cycles, int percent_in, int percent_out);
    int q;
    longint unsigned offset;
    insert_percent = percent_in;
    ready_percent  = percent_out;
    for (int c = 0; c < cycles; c++) begin
      if (send_list.size() < 2) begin
        q = pick_free_queue();
        if (q >= 0) begin
          if ($urandom % 10 == 0) begin
            queue_insert(q, horizon_now() - TIME_W'($urandom % (1 << 20)));
          end else if ($urandom % 4 == 0) begin
            queue_insert(q, horizon_now() + TIME_W'($urandom % (1 << 16)));
          end else begin
            offset = longint'($urandom % ((1 << 23) - (1 << 20)));
            queue_insert(q, horizon_now() + TIME_W'(offset));
          end
        end
      end
      @(negedge clk);
    end
  endtask

  task automatic phase_reset_in_traffic();
    logic [TIME_W-1:0] restart;
    random_traffic(3000, 90, 60);
    restart = TIME_W'(64'h0000_1234_5678_9abc);
    // The entry on offer stays valid through reset and is taken afterwards.
    while (!ins.valid) begin
      queue_insert(pick_free_queue(), tm.now + TIME_W'(lead) + TIME_W'(123_456));
      @(negedge clk);
    end
    reset_dut(restart);
    random_traffic(3000, 90, 60);
    wait_drained("reset in traffic");
  endtask

  // COARSE PHASES
  localparam longint unsigned LEVEL1_TICKS = 64'd1 << LEVEL1_SHIFT;
  localparam longint unsigned LEVEL2_TICKS = 64'd1 << LEVEL2_SHIFT;
  localparam longint unsigned JUMBO_AHEAD = 64'd9236 * 64'd12_800_000;  // 9,216 B at 1 Mb/s
  localparam int FAST_SHIFT = 20;  // now advances 2^20 ticks a cycle in accelerated phases

  function automatic logic [TIME_W-1:0] level1_slot_start(int ahead);
    return TIME_W'((((horizon_now() >> LEVEL1_SHIFT) + ahead) << LEVEL1_SHIFT));
  endfunction

  function automatic logic [TIME_W-1:0] random_within(longint unsigned span);
    return TIME_W'({$urandom, $urandom} % span);
  endfunction

  // Entries past level 0 and past level 1, now running 2^20 ticks a cycle
  // so that level-2 slots pass within the test.
  task automatic phase_coarse_spread();
    int q;
    insert_percent = 100;
    ready_percent  = 90;
    for (int i = 0; i < 300 && busy_count < NODES; i++) begin
      queue_insert(pick_free_queue(), horizon_now() + TIME_W'(LEVEL1_TICKS) + random_within(
                   64'd1 << 26));
    end
    wait_drained("level 1 spread", 60_000);

    ticks_per_cycle = 64'd1 << FAST_SHIFT;
    queue_insert(7, horizon_now() + TIME_W'(JUMBO_AHEAD));
    for (int i = 0; i < 400 && busy_count < NODES; i++) begin
      q = pick_free_queue();
      if ($urandom % 2 == 0) begin
        queue_insert(q, horizon_now() + TIME_W'(LEVEL2_TICKS) + random_within(64'd1 << 37));
      end else begin
        queue_insert(q, horizon_now() + TIME_W'(LEVEL1_TICKS) + random_within(64'd1 << 34));
      end
    end
    wait_drained("level 2 spread and jumbo queue", 400_000);
    ticks_per_cycle = TICKS_PER_CYCLE;
  endtask

  // Entries for a few fine slots of the level-1 slot after next, offered from
  // while they are two levels away until after they are due. The early ones
  // wait in level 1, some join the list while it is walked, and the late ones
  // go straight to level 0. Other entries keep both levels busy in between.
  task automatic phase_cascade_order();
    logic [TIME_W-1:0] base;
    logic [TIME_W-1:0] targets[4];
    int q;
    int sent;
    insert_percent = 100;
    ready_percent = 80;
    base = level1_slot_start(2);
    targets[0] = base;
    targets[1] = base + TIME_W'(SLOT_TICKS) * TIME_W'(FINE_SLOTS / 2);
    targets[2] = base + TIME_W'(SLOT_TICKS) * TIME_W'(FINE_SLOTS - 1);
    targets[3] = base + TIME_W'(LEVEL1_TICKS);
    sent = 0;
    while (time_diff(
        targets[3] + TIME_W'(LEVEL1_TICKS) / 4, horizon_now()
    ) > 0) begin
      if (send_list.size() < 2) begin
        q = pick_free_queue();
        if (q >= 0) begin
          if (sent % 3 == 0) begin
            queue_insert(q, horizon_now() + random_within(64'd1 << 24));
          end else begin
            queue_insert(q, targets[sent%4] + random_within(SLOT_TICKS));
          end
          sent++;
        end
      end
      repeat (2) @(negedge clk);
    end
    wait_drained("cascade order");
  endtask

  // Every queue aimed at one level-1 slot, a quarter of them at its first
  // fine slot, so the whole list cascades at once and the first slot is due
  // as soon as the walk starts.
  task automatic phase_cascade_crowd();
    logic [TIME_W-1:0] base;
    insert_percent = 100;
    ready_percent = 100;
    base = level1_slot_start(7);
    for (int q = 0; q < NODES; q++) begin
      if (q % 4 == 0) begin
        queue_insert(q, base + random_within(SLOT_TICKS));
      end else begin
        queue_insert(q, base + random_within(LEVEL1_TICKS));
      end
    end
    wait_drained("cascade crowd", 80_000);
  endtask

  // Entries across an index wrap of level 1 (E bit 35 carries) at normal
  // speed, then across an index wrap of level 2 and across the time wrap.
  task automatic phase_index_wrap();
    logic [TIME_W-1:0] edge_time;
    insert_percent = 100;
    ready_percent  = 90;
    reset_dut(TIME_W'(5 * LEVEL2_TICKS - 3 * LEVEL1_TICKS));
    edge_time = TIME_W'(5 * LEVEL2_TICKS);
    for (int i = 0; i < 400 && busy_count < NODES; i++) begin
      queue_insert(pick_free_queue(), edge_time - TIME_W'(LEVEL1_TICKS) + random_within(
                   3 * LEVEL1_TICKS));
    end
    wait_drained("level-1 index wrap", 60_000);

    ticks_per_cycle = 64'd1 << FAST_SHIFT;
    for (int pass = 0; pass < 2; pass++) begin
      edge_time = (pass == 0) ? TIME_W'(64'd1 << (TIME_W - 1)) : TIME_W'(0);
      reset_dut(edge_time - TIME_W'(2 * LEVEL2_TICKS));
      for (int i = 0; i < 200 && busy_count < NODES; i++) begin
        queue_insert(pick_free_queue(), edge_time - TIME_W'(LEVEL2_TICKS) + random_within(
                     3 * LEVEL2_TICKS));
      end
      for (int i = 0; i < 16 && busy_count < NODES; i++) begin
        queue_insert(pick_free_queue(), edge_time + TIME_W'(SLOT_TICKS) * 5);
      end
      wait_drained((pass == 0) ? "level-2 index wrap" : "time wrap", 400_000);
    end
    ticks_per_cycle = TICKS_PER_CYCLE;
  endtask

  // Random inserts over all three levels and late ones, with backpressure,
  // while now runs 2^18 ticks a cycle.
  task automatic phase_mixed_random(int cycles);
    int q;
    int pick;
    logic [TIME_W-1:0] eligible;
    insert_percent  = 80;
    ready_percent   = 75;
    ticks_per_cycle = 64'd1 << (FAST_SHIFT - 2);
    for (int c = 0; c < cycles; c++) begin
      if (send_list.size() < 2) begin
        q = pick_free_queue();
        if (q >= 0) begin
          pick = int'($urandom % 100);
          if (pick < 10) begin
            eligible = horizon_now() - random_within(64'd1 << 24);
          end else if (pick < 50) begin
            eligible = horizon_now() + random_within(64'd1 << 23);
          end else if (pick < 85) begin
            eligible = horizon_now() + random_within(64'd1 << 33);
          end else begin
            eligible = horizon_now() + random_within(64'd1 << 36);
          end
          queue_insert(q, eligible);
        end
      end
      @(negedge clk);
    end
    wait_drained("mixed random", 400_000);
    ticks_per_cycle = TICKS_PER_CYCLE;
  endtask

  // RELEASE LEAD CHANGES
  // R is written to a random value up to 1,000,000 ticks every 100 to 800
  // cycles while entries wait, a third of them between now + R and the
  // largest horizon of the last 1,000,000 ticks.
  localparam int LEAD_TOP = 1_000_000;

  task automatic phase_lead_changes(int cycles);
    int q;
    int pick;
    int next_change = 0;
    logic [LEAD_W-1:0] new_lead;
    insert_percent = 80;
    ready_percent  = 85;
    for (int c = 0; c < cycles; c++) begin
      if (c == next_change) begin
        new_lead = LEAD_W'($urandom_range(LEAD_TOP, 0));
        if (new_lead < lead) lead_lowered++;
        lead_changes++;
        lead = new_lead;
        model_lead_change(tm.now);
        next_change = c + $urandom_range(800, 100);
      end
      if (send_list.size() < 2) begin
        q = pick_free_queue();
        if (q >= 0) begin
          pick = int'($urandom % 10);
          if (pick == 0) begin
            queue_insert(q, horizon_now() - TIME_W'($urandom % (1 << 20)));
          end else if (pick < 4) begin
            queue_insert(q, horizon_now() + TIME_W'($urandom % (LEAD_TOP + 200_000)));
          end else begin
            queue_insert(q, horizon_now() + TIME_W'($urandom % (1 << 22)));
          end
        end
      end
      @(negedge clk);
    end
    wait_drained("release lead changes");
    $display("release lead written %0d times, lowered %0d times", lead_changes, lead_lowered);
    if (lead_lowered < cycles / 1000) begin
      fail($sformatf("release lead lowered only %0d times", lead_lowered));
    end
  endtask

  // RELEASE LEAD RAISED AND LOWERED AGAIN
  // A few nodes stand for the queues of a shaped link. Each is inserted again
  // after it leaves, the near ones 500,000 to 2,200,000 ticks ahead of now in
  // level 0 and four far ones 9 to 60 million ticks ahead in level 1. R is
  // raised to 600,000 to 3,000,000 ticks and lowered to 200,000 or less 1 to
  // 12 cycles later, so that it often falls while the scan still walks
  // towards the raised horizon. The dense phase keeps sixteen near nodes in
  // level 0 and resets the wheel halfway, just after a raise, with R back at
  // its reset value as the register has it. The sparse phase has three near
  // nodes that pause up to 400 cycles between inserts, so level 0 is often
  // empty, as in the group timer wheel.
  localparam int SPIKE_FIRST = 100;
  localparam int SPIKE_FAR = 4;
  localparam int SPIKE_HIGH_MIN = 600_000;
  localparam int SPIKE_HIGH_MAX = 3_000_000;
  localparam int SPIKE_LOW_MAX = 200_000;
  localparam longint unsigned SPIKE_FAR_AHEAD = 64'd9_000_000;

  int spike_near;
  int spike_pause;
  bit spike_resting[NODES];
  longint spike_next[NODES];
  int spike_far_inserts;

  task automatic spike_feed();
    for (int q = SPIKE_FIRST; q < SPIKE_FIRST + spike_near + SPIKE_FAR; q++) begin
      if (!busy[q] && !spike_resting[q]) begin
        spike_resting[q] = 1'b1;
        spike_next[q] = cycle + ((q < SPIKE_FIRST + spike_near) ? $urandom_range(spike_pause, 0) : 0);
      end
      if (!busy[q] && cycle >= spike_next[q]) begin
        spike_resting[q] = 1'b0;
        if (q < SPIKE_FIRST + spike_near) begin
          queue_insert(q, tm.now + TIME_W'(500_000 + $urandom % 1_700_000));
        end else begin
          queue_insert(q, tm.now + TIME_W'(SPIKE_FAR_AHEAD) + random_within(64'd51_000_000));
          spike_far_inserts++;
        end
      end
    end
    @(negedge clk);
  endtask

  task automatic phase_lead_spikes(string phase, int rounds, int near, int pause, bit with_reset);
    logic [TIME_W-1:0] reached;
    longint released_before = out_total;
    int behind = 0;
    int lowered = 0;
    int waiting;
    insert_percent = 100;
    ready_percent = 90;
    spike_near = near;
    spike_pause = pause;
    spike_far_inserts = 0;
    for (int q = 0; q < NODES; q++) begin
      spike_resting[q] = 1'b0;
      spike_next[q] = 0;
    end
    repeat (3000) spike_feed();
    for (int round = 0; round < rounds; round++) begin
      repeat ($urandom_range(400, 20)) spike_feed();
      lead = LEAD_W'($urandom_range(SPIKE_HIGH_MAX, SPIKE_HIGH_MIN));
      lead_changes++;
      model_lead_change(tm.now);
      repeat ($urandom_range(12, 1)) spike_feed();
      if (with_reset && round == rounds / 2) begin
        lead = RELEASE_LEAD_RESET;
        reset_dut(tm.now + TIME_W'(64'd3_000_000_000));
        continue;
      end

      // Entries that only the raise made due and that still wait
      reached = horizon_in_force(tm.now);
      lead = LEAD_W'($urandom_range(SPIKE_LOW_MAX, 0));
      lead_changes++;
      lowered++;
      model_lead_change(tm.now);
      waiting = 0;
      for (int q = SPIKE_FIRST; q < SPIKE_FIRST + near + SPIKE_FAR; q++) begin
        if (in_model[q] && time_diff(slot_end(stored_entry[q].eligible), reached) <= 0
            && time_diff(slot_end(stored_entry[q].eligible), horizon_now()) > 0) begin
          waiting++;
        end
      end
      if (waiting > 0) begin
        behind++;
      end
    end
    lead = RELEASE_LEAD_RESET;
    model_lead_change(tm.now);
    wait_drained(phase);
    $display("%s: R lowered %0d times, %0d of them with entries due only by the raise waiting",
             phase, lowered, behind);
    $display("%s: %0d entries released, %0d inserted into level 1", phase,
             out_total - released_before, spike_far_inserts);
    if (behind < rounds / 8) begin
      fail($sformatf("%s: only %0d lowerings found entries due only by the raise waiting", phase,
                     behind));
    end
  endtask

  initial begin
    string test;
    cycle = 0;
    out_total = 0;
    stall_total = 0;
    inserts_total = 0;
    late_inserts = 0;
    max_excess = 0;
    max_delay = 0;
    errors = 0;
    check_sustained = 1'b0;
    insert_percent = 0;
    ready_percent = 100;
    lead = RELEASE_LEAD_RESET;
    out_history = new[MAX_CYCLES];
    stall_history = new[MAX_CYCLES];
    coarse_out_history = new[MAX_CYCLES];
    coarse_out_total = 0;
    coarse_total = 0;
    closest_cascade = -(64'sd1 << 40);
    ticks_per_cycle = TICKS_PER_CYCLE;
    absolute_now = ABSOLUTE_BASE;
    ins.valid = 1'b0;
    ins.data = '0;
    released.ready = 1'b0;
    tm.now = '0;
    now_load = 1'b0;
    clear_model();
    if (!$value$plusargs("test=%s", test)) begin
      test = "wheel";
    end

    lead_changes = 0;
    lead_lowered = 0;
    reset_dut(TIME_W'(NEAR_WRAP));
    if (test == "wheel_lead") begin
      random_traffic(5000, 80, 75);
      phase_lead_changes(150_000);
      lead = RELEASE_LEAD_RESET;
      model_lead_change(tm.now);
      reset_dut(TIME_W'(NEAR_WRAP));
      random_traffic(5000, 80, 75);
      wait_drained("after lead changes");
    end else if (test == "wheel_lead_spike") begin
      phase_lead_spikes("lead spikes, dense level 0", 80, 16, 0, 1'b1);
      phase_lead_spikes("lead spikes, sparse level 0", 120, 3, 400, 1'b0);
    end else if (test == "wheel_coarse") begin
      phase_coarse_spread();
      phase_cascade_order();
      phase_cascade_crowd();
      phase_index_wrap();
      reset_dut(TIME_W'(NEAR_WRAP));
      phase_mixed_random(100_000);
    end else begin
      phase_slot_order();
      phase_late();
      phase_level_edge();
      phase_crowd((NODES < 3000) ? NODES : 3000, 100);
      phase_crowd(NODES / 2, 50);
      phase_sustained(5000);
      random_traffic(40_000, 80, 75);
      wait_drained("random near wrap");
      phase_reset_in_traffic();
      lead = LEAD_W'(5 * TICKS_PER_CYCLE);
      reset_dut(TIME_W'(NEAR_WRAP));
      random_traffic(20_000, 70, 90);
      wait_drained("random, short lead");
    end

    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test, errors);
      $fatal(1);
    end
    $display("PASS %s: %0d entries, %0d late on arrival, longest delay %0d cycles", test,
             inserts_total, late_inserts, max_delay);
    $display("  worst delay beyond the entries and stalls ahead of it: %0d of %0d cycles",
             max_excess, RELEASE_BOUND);
    $display("  sustained phase: %0d inserts in %0d cycles", sustained_inserts, sustained_cycles);
    $display("  %0d entries went past level 0, closest to their bound: %0d cycles", coarse_total,
             closest_cascade);
    $finish;
  end

endmodule

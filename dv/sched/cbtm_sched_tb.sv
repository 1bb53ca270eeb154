// Unit testbench of the scheduler against a per-class sorted reference queue.
module cbtm_sched_tb;
  import cbtm_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int STALE_LIMIT = 3;  // steps a held entry may trail a better one, this one included
  localparam int SERVE_LIMIT = 3;  // cycles from a pause to another class served
  localparam time_t NOW_START = time_t'(48'hFFFF_FFF0_0000);  // wraps early in the run
  localparam time_t TIE_START = time_t'(48'hFFFF_FFF8_0000);  // wraps before now does

  // DUT
  logic clk;
  logic rst_n;

  cbtm_sched_entry_if ins ();
  cbtm_sched_entry_if picked ();
  cbtm_time_if tm ();

  cbtm_sched dut (
      .clk   (clk),
      .rst_n (rst_n),
      .ins   (ins),
      .picked(picked),
      .tm    (tm)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // REFERENCE MODEL
  typedef struct {
    sched_entry_t item;
    longint seq;
  } record_t;

  record_t model[NUM_CLASSES][$];
  longint insert_seq;

  // Entries of one class leave by signed due-date difference, then by signed
  // tie-stamp difference. The sequence number is kept for the report only.
  function automatic bit ranks_before(record_t a, record_t b);
    logic signed [TIME_W-1:0] diff;
    diff = time_diff(a.item.entry.due, b.item.entry.due);
    if (diff != 0) return diff < 0;
    diff = time_diff(a.item.tie, b.item.tie);
    return diff < 0;
  endfunction

  function automatic void model_insert(sched_entry_t item);
    record_t r;
    r.item = item;
    r.seq  = insert_seq++;
    model_place(r);
  endfunction

  // A returned entry goes back with its original tie stamp.
  function automatic void model_place(record_t r);
    int lo;
    int hi;
    int c;
    c  = int'(r.item.entry.cls);
    lo = 0;
    hi = model[c].size();
    while (lo < hi) begin
      int mid;
      mid = (lo + hi) / 2;
      if (ranks_before(r, model[c][mid])) hi = mid;
      else lo = mid + 1;
    end
    model[c].insert(lo, r);
  endfunction

  function automatic int model_pick(logic [NUM_CLASSES-1:0] paused);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!paused[c] && model[c].size() != 0) return c;
    end
    return -1;
  endfunction

  // Something the held entry must make way for
  function automatic bit model_beats(record_t held, logic [NUM_CLASSES-1:0] paused);
    int c;
    int best;
    c = int'(held.item.entry.cls);
    if (paused[c]) return 1'b1;
    best = model_pick(paused);
    if (best >= 0 && best < c) return 1'b1;
    return model[c].size() != 0 && ranks_before(model[c][0], held);
  endfunction

  function automatic int model_total();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CLASSES; c++) n += model[c].size();
    return n;
  endfunction

  // QUEUE POOL
  // Queues not in the scheduler, so the one-entry rule holds
  queue_t free_queues[$];
  bit in_sched[NUM_QUEUES];

  // STIMULUS KNOBS
  int insert_percent;
  int ready_percent;
  int class_force;  // -1 for random classes
  int due_mode;  // 0 random window, 1 four values, 2 one value, 3 falling
  time_t due_base;
  logic [NUM_CLASSES-1:0] pause_mask;
  int pause_toggle_percent;
  bit ready_honours_pause;  // ready low for a paused class, as dispatch does

  // CHECK STATE
  longint cycle;
  longint errors;
  bit slot_free_prev;
  int expected_prev;
  sched_entry_t expected_entry_prev;
  int load_class[longint];  // class loaded at a cycle
  bit presented_valid;
  record_t slot_record;  // entry in the output slot, out of the model
  bit held_prev;
  queue_t held_queue_prev;
  logic [NUM_CLASSES-1:0] pause_prev;
  int stale_steps;
  sched_entry_t offer;
  bit offer_pending;
  bit blocked_prev;
  queue_t inserted_queue;
  queue_t taken_queue;
  int taken_class;

  // STATISTICS
  longint stat_inserts;
  longint stat_handshakes;
  longint stat_loads;
  longint stat_bubbles;
  longint stat_replaces;
  longint stat_back_to_back;
  longint stat_ties;
  longint stat_returns;
  longint stat_swaps;
  longint stat_empties;
  longint stat_blocked;
  longint phase_cycles;
  longint phase_loads;
  longint phase_handshakes;
  longint phase_inserts;
  int last_insert_class;
  time_t last_insert_due;
  bit last_insert_valid;

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  function automatic time_t now_at(longint k);
    return NOW_START + time_t'(k) * time_t'(TICKS_PER_CYCLE);
  endfunction

  function automatic time_t tie_at(longint k);
    return TIE_START + time_t'(k) * time_t'(TICKS_PER_CYCLE);
  endfunction

  function automatic held_desc_t random_desc();
    held_desc_t d;
    d.valid        = 1'($urandom);
    d.rsp.queue    = queue_t'($urandom);
    d.rsp.handle   = handle_t'($urandom);
    d.rsp.len      = len_t'($urandom);
    d.rsp.last     = 1'($urandom);
    d.rsp.next_len = len_t'($urandom);
    return d;
  endfunction

  function automatic entry_t random_entry(queue_t queue, int cls, time_t now);
    entry_t e;
    e.queue = queue;
    e.cls = class_t'(cls);
    e.group = group_t'($urandom);
    e.gen = gen_t'($urandom);
    e.wire_len = len_t'($urandom);
    e.eligible = time_t'({$urandom, $urandom});
    e.prod_sustain = product_t'({$urandom, $urandom});
    e.prod_peak = product_t'({$urandom, $urandom});
    case (due_mode)
      1: e.due = due_base + time_t'(($urandom % 4) * 1000);
      2: e.due = due_base;
      3: e.due = due_base - time_t'(cycle) * time_t'(1000);
      default: e.due = now - time_t'(1 << 20) + time_t'($urandom % (1 << 24));
    endcase
    return e;
  endfunction

  // ONE CYCLE
  // Runs at the falling edge: samples registered outputs of this cycle and
  // drives this cycle's inputs.
  task automatic step();
    bit valid;
    sched_entry_t full;
    entry_t data;
    bit ready;
    int expected;
    bit do_insert;
    bit returned;
    record_t returned_record;
    bit beaten;

    valid = picked.valid;
    full = picked.data;
    data = full.entry;

    // Slot reload decided in the previous cycle, after a handshake, into
    // an empty slot, or in place of an entry given back to its heap
    returned = held_prev && !(valid && data.queue == held_queue_prev);
    returned_record = slot_record;
    if (returned) begin
      stat_returns++;
      model_place(slot_record);
      if (valid) begin
        if (!pause_prev[slot_record.item.entry.cls]
            && int'(data.cls) == int'(slot_record.item.entry.cls)) begin
          stat_swaps++;
        end
      end else begin
        stat_empties++;
        if (!pause_prev[slot_record.item.entry.cls]) begin
          fail($sformatf(
               "cycle %0d: queue %0d given back and the slot left empty while unpaused",
               cycle,
               slot_record.item.entry.queue
               ));
        end
      end
    end
    if (slot_free_prev || returned) begin
      if (valid) begin
        int c;
        stat_loads++;
        phase_loads++;
        if (expected_prev < 0) begin
          fail($sformatf("cycle %0d: entry presented while no class was eligible", cycle));
        end else if (full !== expected_entry_prev) begin
          fail($sformatf(
               "cycle %0d: presented queue %0d class %0d due %h tie %h, expected queue %0d class %0d due %h tie %h",
               cycle,
               data.queue,
               data.cls,
               data.due,
               full.tie,
               expected_entry_prev.entry.queue,
               expected_entry_prev.entry.cls,
               expected_entry_prev.entry.due,
               expected_entry_prev.tie
               ));
        end
        c = expected_prev < 0 ? int'(data.cls) : expected_prev;
        // The insert of the previous cycle can have moved ahead of the pick
        if (expected_prev >= 0) begin
          for (int i = 0; i < model[c].size(); i++) begin
            if (model[c][i].item.entry.queue == expected_entry_prev.entry.queue) begin
              slot_record = model[c][i];
              model[c].delete(i);
              break;
            end
          end
        end
        load_class[cycle-1] = c;
        if (load_class.exists(cycle - 2) && load_class[cycle-2] == c) stat_back_to_back++;
        if (last_insert_valid && last_insert_class == c) stat_replaces++;
      end else if (expected_prev >= 0) begin
        stat_bubbles++;
        fail($sformatf(
             "cycle %0d: class %0d was eligible but nothing was loaded", cycle, expected_prev));
      end
    end
    if (load_class.exists(cycle - 4)) load_class.delete(cycle - 4);

    // An entry is given back only for a paused class or a better one
    if (returned && valid && !pause_prev[returned_record.item.entry.cls]) begin
      if (!(int'(data.cls) < int'(returned_record.item.entry.cls) ||
            (data.cls == returned_record.item.entry.cls && ranks_before(
              slot_record, returned_record
          )))) begin
        fail($sformatf(
             "cycle %0d: queue %0d given back for queue %0d, which is not better",
             cycle,
             returned_record.item.entry.queue,
             data.queue
             ));
      end
    end

    // Pause changes
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if ($urandom_range(99) < pause_toggle_percent) pause_mask[c] = !pause_mask[c];
    end
    tm.class_paused = pause_mask;
    tm.now = now_at(cycle);

    // Output ready
    ready = $urandom_range(99) < ready_percent;
    if (ready_honours_pause && valid && pause_mask[data.cls]) ready = 1'b0;
    picked.ready = ready;

    // What the slot must take if it reloads in this cycle
    expected = model_pick(pause_mask);
    expected_prev = expected;
    if (expected >= 0) expected_entry_prev = model[expected][0].item;
    beaten = valid && model_beats(slot_record, pause_mask);

    // Insert. An offer that was not taken is held until it is, as a stream
    // source must.
    if (!offer_pending) begin
      do_insert = free_queues.size() != 0 && $urandom_range(99) < insert_percent;
      if (do_insert) begin
        int c;
        int pick;
        queue_t q;
        c = class_force >= 0 ? class_force : int'($urandom_range(NUM_CLASSES - 1));
        pick = int'($urandom_range(free_queues.size() - 1));
        q = free_queues[pick];
        free_queues.delete(pick);
        offer = '{entry: random_entry(q, c, tm.now), tie: tie_at(cycle), charge: '0, desc: random_desc()};
        offer_pending = 1'b1;
      end
    end
    last_insert_valid = 1'b0;
    ins.valid = offer_pending;
    if (offer_pending) begin
      ins.data = offer;
      if (ins.ready) begin
        int c;
        c = int'(offer.entry.cls);
        offer_pending = 1'b0;
        in_sched[offer.entry.queue] = 1'b1;
        model_insert(offer);
        stat_inserts++;
        phase_inserts++;
        last_insert_valid = 1'b1;
        last_insert_class = c;
        inserted_queue = offer.entry.queue;
        if (c == class_force && last_insert_due == offer.entry.due) stat_ties++;
        last_insert_due = offer.entry.due;
      end
    end else begin
      ins.data = '{entry: random_entry('0, 0, tm.now), tie: tie_at(cycle), charge: '0, desc: random_desc()};
    end

    // ins.ready may fall for one cycle after an arrival into the class of a
    // held entry, never for two.
    if (!ins.ready) begin
      stat_blocked++;
      if (blocked_prev) begin
        fail($sformatf("cycle %0d: ins.ready low for two cycles", cycle));
      end
    end
    blocked_prev = !ins.ready;

    // A held entry must make way within a few steps, whatever arrives. The
    // model here already holds the inserts of earlier steps only, which is
    // the view of the heap roots in this cycle.
    if (valid && !ready) begin
      if (!held_prev || data.queue != held_queue_prev) stale_steps = 0;
      if (beaten) begin
        stale_steps++;
      end
      if (stale_steps > STALE_LIMIT) begin
        fail($sformatf(
             "cycle %0d: queue %0d held %0d steps behind a better entry",
             cycle,
             data.queue,
             stale_steps
             ));
      end
    end
    held_prev = valid && !ready;
    held_queue_prev = data.queue;
    pause_prev = pause_mask;

    // Handshake of this cycle
    if (valid && ready) begin
      stat_handshakes++;
      phase_handshakes++;
      taken_queue = data.queue;
      taken_class = int'(data.cls);
      if (!in_sched[data.queue]) begin
        fail($sformatf("cycle %0d: queue %0d handed out but not in the scheduler", cycle, data.queue
             ));
      end
      in_sched[data.queue] = 1'b0;
      free_queues.push_back(data.queue);
    end
    slot_free_prev = !valid || ready;

    cycle++;
    phase_cycles++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL sched: watchdog after %0d cycles", cycle);
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      step();
    end
  endtask

  task automatic drain(int limit);
    int spent;
    spent = 0;
    while ((model_total() != 0 || picked.valid || offer_pending) && spent < limit) begin
      @(negedge clk);
      step();
      spent++;
    end
    if (model_total() != 0) begin
      fail($sformatf("drain did not finish, %0d entries left", model_total()));
    end
  endtask

  task automatic begin_phase();
    phase_cycles = 0;
    phase_loads = 0;
    phase_handshakes = 0;
    phase_inserts = 0;
  endtask

  task automatic report_phase(string name);
    $display("%-28s cycles %7d  inserts %6d (%.3f/cycle)  taken %6d (%.3f/cycle)  loads %6d", name,
             phase_cycles, phase_inserts, real'(phase_inserts) / real'(phase_cycles),
             phase_handshakes, real'(phase_handshakes) / real'(phase_cycles), phase_loads);
  endtask

  task automatic quiet();
    insert_percent = 0;
    pause_toggle_percent = 0;
    pause_mask = '0;
    ready_honours_pause = 1'b0;
  endtask

  // Insert exactly one entry of a class in the next cycle
  task automatic insert_one(int cls);
    insert_percent = 100;
    class_force = cls;
    run(1);
    insert_percent = 0;
  endtask

  // Fill classes 0 to 3 with ready low, so the slot holds class 0's best
  task automatic fill_four_classes(int per_class);
    quiet();
    ready_percent = 0;
    due_mode = 0;
    for (int c = 0; c < 4; c++) begin
      class_force = c;
      insert_percent = 100;
      run(per_class);
    end
    insert_percent = 0;
    run(8);
  endtask

  // Give ready one cycle and check which entry goes first
  task automatic expect_first(string name, queue_t queue);
    longint handshakes_before;
    handshakes_before = stat_handshakes;
    ready_percent = 100;
    run(1);
    if (stat_handshakes != handshakes_before + 1) begin
      fail($sformatf("%s: nothing taken when ready rose", name));
    end else if (taken_queue != queue) begin
      fail($sformatf("%s: queue %0d taken first, expected queue %0d", name, taken_queue, queue));
    end else begin
      $display("%-28s queue %0d taken first", name, queue);
    end
  endtask

  // Fill one class while it is paused, then drain it with ready held high
  task automatic fill_and_drain(string name, int cls, int count, int mode);
    quiet();
    ready_percent = 100;
    class_force = cls;
    due_mode = mode;
    pause_mask = '1;
    insert_percent = 100;
    due_base = now_at(cycle);
    begin_phase();
    run(count);
    insert_percent = 0;
    report_phase({name, " fill"});
    pause_mask = '0;
    begin_phase();
    drain(count * 3 + 100);
    report_phase({name, " drain"});
  endtask

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle = 0;
    errors = 0;
    insert_seq = 0;
    slot_free_prev = 1'b1;
    expected_prev = -1;
    held_prev = 1'b0;
    held_queue_prev = '0;
    pause_prev = '0;
    stale_steps = 0;
    ready_honours_pause = 1'b0;
    stat_returns = 0;
    stat_swaps = 0;
    stat_empties = 0;
    stat_blocked = 0;
    offer_pending = 1'b0;
    blocked_prev = 1'b0;
    last_insert_valid = 1'b0;
    last_insert_due = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      free_queues.push_back(queue_t'(q));
      in_sched[q] = 1'b0;
    end

    ins.valid = 1'b0;
    ins.data = '0;
    picked.ready = 1'b0;
    tm.now = NOW_START;
    tm.class_paused = '0;
    tm.stop = 1'b0;
    quiet();
    ready_percent = 100;
    class_force = -1;
    due_mode = 0;

    // Reset, with an insert offered throughout that must not be taken
    rst_n = 1'b0;
    ins.valid = 1'b1;
    repeat (5) begin
      @(negedge clk);
      if (ins.ready) begin
        fail($sformatf("ins.ready high during reset"));
      end
    end
    @(negedge clk);
    ins.valid = 1'b0;
    rst_n = 1'b1;

    // First cycle after reset takes an insert
    insert_percent = 100;
    class_force = 0;
    run(1);
    quiet();
    drain(20);

    // Rate of back-to-back extracts from one class, against one per cycle
    if ($test$plusargs("rate")) begin
      int count;
      count = NUM_QUEUES < 1000 ? NUM_QUEUES : 1000;
      fill_and_drain("one class rate", 0, count, 0);
      if (phase_handshakes * (count + 4) < longint'(count) * phase_cycles) begin
        fail($sformatf(
             "one class drained %0d entries in %0d cycles, one per cycle required",
             phase_handshakes,
             phase_cycles
             ));
      end
      if (errors == 0) begin
        $display("PASS sched rate: %0d cycles", cycle);
        $finish;
      end else begin
        $fatal(1, "FAIL sched rate: %0d errors", errors);
      end
    end

    fill_and_drain("ordering", 0, 300, 0);
    fill_and_drain("fifo ties", NUM_CLASSES - 1, 300, 1);
    fill_and_drain("equal due dates", 1, 200, 2);

    // Replace: inserts into a class while it is extracted back to back
    quiet();
    class_force = 2;
    due_mode = 0;
    insert_percent = 100;
    ready_percent = 100;
    begin_phase();
    run(3000);
    report_phase("replace one class");
    insert_percent = 0;
    drain(10000);

    // Strict priority across classes
    quiet();
    class_force = -1;
    due_mode = 0;
    pause_mask = '1;
    insert_percent = 100;
    run(2000);
    insert_percent = 0;
    pause_mask = '0;
    begin_phase();
    drain(10000);
    report_phase("priority drain");

    // Pauses toggled under traffic
    quiet();
    class_force = -1;
    insert_percent = 60;
    ready_percent = 90;
    pause_toggle_percent = 3;
    begin_phase();
    run(10000);
    report_phase("pause toggles");
    quiet();
    drain(20000);

    // Random traffic at one insert per cycle
    class_force = -1;
    due_mode = 0;
    insert_percent = 100;
    ready_percent = 80;
    pause_toggle_percent = 0;
    begin_phase();
    run(20000);
    report_phase("random");
    quiet();
    ready_percent = 70;
    drain(40000);

    // Half a class deep, then mixed inserts and extracts on that class, so
    // back-to-back extracts, inserts and replaces meet at every level
    for (int mode = 0; mode < 2; mode++) begin
      quiet();
      class_force = NUM_CLASSES / 2;
      due_mode = mode;
      due_base = now_at(cycle);
      pause_mask = '1;
      insert_percent = 100;
      ready_percent = 100;
      run(NUM_QUEUES / 2);
      pause_mask = '0;
      begin_phase();
      insert_percent = 50;
      ready_percent  = 50;
      run(4000);
      insert_percent = 100;
      ready_percent  = 100;
      run(4000);
      insert_percent = 70;
      ready_percent  = 90;
      run(4000);
      insert_percent = 90;
      ready_percent  = 70;
      run(4000);
      report_phase(mode == 0 ? "deep mixed one class" : "deep mixed four due dates");
      quiet();
      drain(NUM_QUEUES * 3 + 100);
    end

    // Pause of the class in the slot, with ready held low for it as
    // dispatch does: another class must be served within a few cycles
    begin
      int waited;
      longint handshakes_before;
      fill_four_classes(20);
      if (!picked.valid || picked.data.entry.cls != '0) begin
        fail("pause in slot: class 0 entry not in the slot");
      end
      ready_honours_pause = 1'b1;
      ready_percent = 100;
      pause_mask[0] = 1'b1;
      handshakes_before = stat_handshakes;
      waited = 0;
      while (stat_handshakes == handshakes_before && waited < 100) begin
        run(1);
        waited++;
      end
      if (stat_handshakes == handshakes_before) begin
        fail("pause in slot: no class served while class 0 was paused");
      end else if (taken_class == 0) begin
        fail("pause in slot: a class 0 entry was taken while paused");
      end else if (waited > SERVE_LIMIT) begin
        fail($sformatf(
             "pause in slot: class %0d served after %0d cycles, limit %0d",
             taken_class,
             waited,
             SERVE_LIMIT
             ));
      end else begin
        $display("%-28s class %0d served %0d cycles after the pause", "pause in slot", taken_class,
                 waited);
      end
      run(20);
      quiet();
      ready_percent = 100;
      drain(1000);
    end

    // The same with an insert into the paused class in every cycle, which
    // must not keep the paused entry in the slot
    begin
      int waited;
      longint handshakes_before;
      longint blocked_before;
      fill_four_classes(20);
      if (!picked.valid || picked.data.entry.cls != '0) begin
        fail("paused slot under inserts: class 0 entry not in the slot");
      end
      ready_honours_pause = 1'b1;
      ready_percent = 100;
      class_force = 0;
      insert_percent = 100;
      pause_mask[0] = 1'b1;
      handshakes_before = stat_handshakes;
      blocked_before = stat_blocked;
      waited = 0;
      while (stat_handshakes == handshakes_before && waited < 100) begin
        run(1);
        waited++;
      end
      if (stat_handshakes == handshakes_before) begin
        fail("paused slot under inserts: no class served while class 0 was paused");
      end else if (taken_class == 0) begin
        fail("paused slot under inserts: a class 0 entry was taken while paused");
      end else if (waited > SERVE_LIMIT) begin
        fail($sformatf(
             "paused slot under inserts: class %0d served after %0d cycles, limit %0d",
             taken_class,
             waited,
             SERVE_LIMIT
             ));
      end else begin
        $display("%-28s class %0d served %0d cycles after the pause, ins.ready low %0d cycles",
                 "paused slot under inserts", taken_class, waited, stat_blocked - blocked_before);
      end
      begin_phase();
      run(200);
      report_phase("paused slot under inserts");
      quiet();
      ready_percent = 100;
      drain(2000);
    end

    // Every insert beats the held entry of its class, so the slot has to
    // give way in cycle after cycle
    quiet();
    ready_percent = 0;
    due_mode = 1;
    due_base = now_at(cycle);
    class_force = 3;
    insert_percent = 100;
    run(20);
    due_mode = 3;
    due_base = due_base - time_t'(5000);
    begin_phase();
    run(300);
    report_phase("falling keys while held");
    insert_percent = 0;
    due_mode = 0;
    run(8);
    expect_first("falling keys while held", inserted_queue);
    quiet();
    ready_percent = 100;
    drain(2000);

    // Better entries arriving while ready is low for many cycles
    quiet();
    ready_percent = 0;
    due_mode = 0;
    class_force = 3;
    insert_percent = 100;
    run(20);
    insert_percent = 0;
    run(8);
    insert_one(1);
    ready_percent = 0;
    class_force   = -1;
    run(200);
    expect_first("better class while held", inserted_queue);
    quiet();
    ready_percent = 100;
    drain(1000);

    quiet();
    ready_percent = 0;
    due_mode = 1;
    due_base = now_at(cycle);
    class_force = 3;
    insert_percent = 100;
    run(20);
    insert_percent = 0;
    run(8);
    due_mode = 2;
    due_base = due_base - time_t'(5000);
    insert_one(3);
    class_force = -1;
    due_mode = 0;
    run(200);
    expect_first("smaller key while held", inserted_queue);
    quiet();
    ready_percent = 100;
    drain(1000);

    // Pauses toggled under traffic, with ready low for paused classes
    quiet();
    class_force = -1;
    due_mode = 0;
    insert_percent = 70;
    ready_percent = 40;
    pause_toggle_percent = 3;
    ready_honours_pause = 1'b1;
    begin_phase();
    run(10000);
    report_phase("pause toggles, held slot");
    quiet();
    ready_percent = 100;
    drain(20000);

    // A full class, drained in order
    fill_and_drain("full class", 0, NUM_QUEUES, 0);

    $display(
        "inserts %0d  extracts %0d  same-class back-to-back %0d  replaces %0d  bubbles %0d  ties %0d",
        stat_inserts, stat_handshakes, stat_back_to_back, stat_replaces, stat_bubbles, stat_ties);
    $display(
        "returns %0d  same-class swaps %0d  returns leaving the slot empty %0d  insert stalls %0d",
        stat_returns, stat_swaps, stat_empties, stat_blocked);
    if (stat_back_to_back == 0 || stat_replaces == 0 || stat_ties == 0 || stat_returns == 0
        || stat_swaps == 0 || stat_empties == 0 || stat_blocked == 0) begin
      fail($sformatf("a directed case was not reached"));
    end
    if (errors == 0) begin
      $display("PASS sched: %0d cycles", cycle);
      $finish;
    end else begin
      $fatal(1, "FAIL sched: %0d errors", errors);
    end
  end

endmodule

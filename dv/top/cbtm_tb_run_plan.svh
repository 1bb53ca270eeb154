// SAME-QUEUE RUNS: BURSTS, SLOT COUNT, DESCRIPTOR LIMITS AND DUE DATES

// presentations of every queue within the turnaround of its handshake before
longint unsigned plan_close[NQ];
longint unsigned plan_consecutive[NQ];

// TUSER D of the last presentation of each queue, for the tie count
logic [47:0] plan_last_due[NQ];
bit plan_due_seen[NQ];
int plan_tie_first = -1;
int plan_tie_second = -1;
longint unsigned plan_ties = 0;

function automatic void plan_presented(int q);
  int other;
  if (dep_count[q] != 0) begin
    longint unsigned gap = cycle - last_hs_cycle[q];
    if (gap < RUN_TURNAROUND) plan_close[q]++;
    if (gap == 1) plan_consecutive[q]++;
  end
  other = q == plan_tie_first ? plan_tie_second : q == plan_tie_second ? plan_tie_first : -1;
  if (other >= 0 && plan_due_seen[other] && present_due == plan_last_due[other]) plan_ties++;
  plan_last_due[q] = present_due;
  plan_due_seen[q] = 1;
endfunction

function automatic void plan_clear_counts(int queues[$]);
  foreach (queues[i]) begin
    plan_close[queues[i]] = 0;
    plan_consecutive[queues[i]] = 0;
  end
endfunction

// RATE WINDOWS OF SEVERAL QUEUES
// All windows open together, and each queue's window closes at its own
// number of packets. Every queue must stay backlogged until the last one
// ends, so that the others keep their share of the link.
task automatic plan_rates(int queues[$], longint unsigned sustains[$], int packets[$],
                          longint unsigned limit_cycles, string name);
  longint unsigned start = cycle;
  bit done;
  foreach (queues[i]) begin
    rate_on[queues[i]] = 1;
    rate_count[queues[i]] = 0;
    rate_bytes[queues[i]] = 0;
  end
  plan_clear_counts(queues);
  do begin
    @(posedge clk);
    done = 1;
    foreach (queues[i]) begin
      if (rate_count[queues[i]] < longint'(packets[i] + 1)) done = 0;
      else rate_on[queues[i]] = 0;
    end
  end while (!done && cycle - start < limit_cycles);
  foreach (queues[i]) rate_on[queues[i]] = 0;

  foreach (queues[i]) begin
    int q = queues[i];
    int measured = rate_count[q] > 0 ? int'(rate_count[q]) - 1 : 0;
    real delivered, expected, error_pct;
    string label = $sformatf("%s_queue%0d", name, q);
    if (measured < packets[i])
      tb_error($sformatf("%s: %0d of %0d packets of queue %0d departed within %0d cycles", name, measured,
                         packets[i], q, limit_cycles));
    if (measured < 1 || rate_last_abs[q] <= rate_first_abs[q]) begin
      tb_error($sformatf("%s: no departure interval of queue %0d measured", name, q));
      continue;
    end
    delivered = real'(rate_bytes[q]) / real'(rate_last_abs[q] - rate_first_abs[q]);
    expected = 65536.0 / real'(sustains[i]);
    error_pct = 100.0 * (delivered - expected) / expected;
    $display("MEASURE %s packets %0d over %0d cycles error %0.6f %% presentations within %0d cycles of the handshake before %0d, in the next cycle %0d",
             label, measured, cycle - start, error_pct, RUN_TURNAROUND, plan_close[q], plan_consecutive[q]);
    report({label, "_rate_error"}, error_pct < 0.0 ? -error_pct : error_pct, "%", "<=", 0.01);
  end
endtask

task automatic plan_feed_list(int queues[$], int depth, longint unsigned stop_at);
  while (cycle < stop_at && !feed_stop) begin
    @(negedge clk);
    if (enq_list.size() < 4) begin
      for (int tries = 0; tries < 16; tries++) begin
        int q = queues[$urandom_range(queues.size() - 1)];
        if (!queue_busy[q] && outstanding[q] + in_list[q] < depth) begin
          push_desc(q, 64);
          break;
        end
      end
    end
  end
endtask

// BURST AT THE PEAK RATE
// One queue with I_s = 128.0, I_p = 64.0 and B = 8,400 bytes (tau =
// 1,075,200 ticks) gets a backlog of 400 frames of 64 bytes, loaded under a
// global stop, and is then kept backlogged up to 10,250 frames. From a full
// bucket the first 201 frames may leave at the peak interval, which is the
// line rate, and the rest at the sustained one. Frames 2 to 150 are judged
// against the peak rate and the 10,000 frames from frame 250 against the
// sustained rate. The model checks E and D of every frame and the policer
// every departure. The second backlog follows at once, so its bucket holds a
// few frames at most, and the third after an idle gap that refills the
// bucket.
localparam int BURST_QUEUE = 20;
localparam int BURST_FRAMES = 400;
localparam int BURST_TOTAL = 10250;
localparam int BURST_SUSTAINED_FIRST = 250;
localparam int BURST_BYTES = 8400;

int burst_round = 0;  // a feeder stops once its backlog is over

task automatic burst_window(int first, int last, longint unsigned interval, string name);
  longint unsigned bytes = 0;
  longint signed span;
  real delivered, expected, error_pct;
  if (trace_log.size() < last) begin
    tb_error($sformatf("%s: %0d departures traced, %0d needed", name, trace_log.size(), last));
    return;
  end
  for (int i = first; i < last; i++) bytes += longint'(trace_log[i - 1].wire_bytes);
  span = trace_log[last - 1].time_a - trace_log[first - 1].time_a;
  if (span <= 0) begin
    tb_error($sformatf("%s: departures %0d and %0d leave no interval", name, first, last));
    return;
  end
  delivered = real'(bytes) / real'(span);
  expected = 65536.0 / real'(interval);
  error_pct = 100.0 * (delivered - expected) / expected;
  $display("MEASURE %s frames %0d to %0d over %0d ticks error %0.6f %%", name, first, last, span, error_pct);
  report({name, "_rate_error"}, error_pct < 0.0 ? -error_pct : error_pct, "%", "<=", 0.01);
endtask

task automatic burst_backlog(bit stopped, string name);
  int late = 0;
  int queues[$];
  queues.push_back(BURST_QUEUE);
  trace_log.delete();
  traced[BURST_QUEUE] = 1;
  plan_clear_counts(queues);
  if (stopped) begin
    @(negedge clk);
    global_stop <= 1'b1;
  end
  for (int i = 0; i < BURST_FRAMES; i++) push_desc(BURST_QUEUE, 64);
  if (stopped) begin
    wait_enqueues_done();
    wait_cycles(PAUSE_REACTION + 20);
    @(negedge clk);
    global_stop <= 1'b0;
  end
  burst_round++;
  fork
    begin
      int round = burst_round;
      int pushed = BURST_FRAMES;
      while (pushed < BURST_TOTAL && !feed_stop && round == burst_round) begin
        @(negedge clk);
        if (outstanding[BURST_QUEUE] + in_list[BURST_QUEUE] < 64) begin
          push_desc(BURST_QUEUE, 64);
          pushed++;
        end
      end
    end
  join_none
  wait_queue_empty(BURST_QUEUE, int'(run_window_limit(BURST_TOTAL, interval_for_mbps(100000.0))));
  burst_round++;
  wait_queue_empty(BURST_QUEUE, 20000);
  traced[BURST_QUEUE] = 0;
  foreach (trace_log[i]) if (trace_log[i].time_a > trace_log[i].eligible) late++;
  $display("MEASURE %s departures %0d, after their own E %0d, presented within %0d cycles of the handshake before %0d, in the next cycle %0d",
           name, trace_log.size(), late, RUN_TURNAROUND, plan_close[BURST_QUEUE], plan_consecutive[BURST_QUEUE]);
  if (stopped) burst_window(2, 150, RATE_FASTEST, {name, "_peak"});
  burst_window(BURST_SUSTAINED_FIRST, BURST_SUSTAINED_FIRST + RUN_WINDOW, interval_for_mbps(100000.0),
               {name, "_sustained"});
  if (stopped && plan_consecutive[BURST_QUEUE] == 0)
    tb_error($sformatf("%s: no two frames of queue %0d presented in consecutive cycles at the peak rate", name,
                       BURST_QUEUE));
endtask

task automatic test_run_burst();
  bring_up();
  commit_queue(BURST_QUEUE, interval_for_mbps(100000.0), RATE_FASTEST, BURST_BYTES, 0, 0, 1'b1, 512);
  wait_writes();
  burst_backlog(1'b1, "run_burst_first");
  burst_backlog(1'b0, "run_burst_second");
  wait_cycles(1000);
  burst_backlog(1'b1, "run_burst_third");
  end_of_test();
endtask

// SLOT COUNT
// Fourteen class-0 queues of 14 Gb/s, each above the 13.44 Gb/s that one
// frame of 64 bytes per turnaround gives, then five class-0 queues of
// 25 Gb/s beside four class-3 queues of 15 Gb/s. Class 3 is then paused for
// 8 ms, during which a class-2 queue of 50 Gb/s and a class-1 queue with a
// 200 Gb/s peak, 1 Gb/s sustained and a burst of 100 frames are loaded.
// Every queue is judged by its rate, and the class-3 queues again after
// the pause.
localparam int SLOTS_NARROW_FIRST = 32;
localparam int SLOTS_NARROW = 14;
localparam int SLOTS_WIDE_FIRST = 48;
localparam int SLOTS_WIDE = 5;
localparam int SLOTS_LOW_FIRST = 56;
localparam int SLOTS_LOW = 4;
localparam int SLOTS_MIDDLE = 60;
localparam int SLOTS_BURSTY = 61;
localparam int SLOTS_PAUSE_CYCLES = 2560000;  // 8 ms, long enough for 10,000 packets at 1 Gb/s

function automatic void slots_list(int first, int count, longint unsigned sustain, int packets, ref int queues[$],
                                   ref longint unsigned sustains[$], ref int counts[$]);
  for (int q = first; q < first + count; q++) begin
    queues.push_back(q);
    sustains.push_back(sustain);
    counts.push_back(packets);
  end
endfunction

task automatic test_run_slots();
  longint unsigned narrow = interval_for_mbps(14000.0);
  longint unsigned wide = interval_for_mbps(25000.0);
  longint unsigned low = interval_for_mbps(15000.0);
  longint unsigned middle = interval_for_mbps(50000.0);
  longint unsigned slow = interval_for_mbps(1000.0);
  longint unsigned pause_end;
  int queues[$];
  longint unsigned sustains[$];
  int counts[$];
  int feed_queues[$];
  bring_up();
  for (int q = SLOTS_NARROW_FIRST; q < SLOTS_NARROW_FIRST + SLOTS_NARROW; q++)
    commit_queue(q, narrow, RATE_FASTEST, wire_of(64), 0, 0, 1'b1, 32);
  for (int q = SLOTS_WIDE_FIRST; q < SLOTS_WIDE_FIRST + SLOTS_WIDE; q++)
    commit_queue(q, wide, RATE_FASTEST, wire_of(64), 0, 0, 1'b1, 32);
  for (int q = SLOTS_LOW_FIRST; q < SLOTS_LOW_FIRST + SLOTS_LOW; q++)
    commit_queue(q, low, RATE_FASTEST, wire_of(64), 3, 0, 1'b1, 32);
  commit_queue(SLOTS_MIDDLE, middle, RATE_FASTEST, wire_of(64), 2, 0, 1'b1, 32);
  commit_queue(SLOTS_BURSTY, slow, RATE_FASTEST, 100 * wire_of(64), 1, 0, 1'b1, 32);
  wait_writes();

  // fourteen narrow queues at 196 Gb/s
  for (int q = SLOTS_NARROW_FIRST; q < SLOTS_NARROW_FIRST + SLOTS_NARROW; q++) feed_queues.push_back(q);
  feed_stop = 0;
  fork
    plan_feed_list(feed_queues, 24, cycle + 400000);
  join_none
  wait_cycles(2000);
  slots_list(SLOTS_NARROW_FIRST, SLOTS_NARROW, narrow, 10000, queues, sustains, counts);
  plan_rates(queues, sustains, counts, 180000, "run_slots_narrow");
  feed_stop = 1;
  for (int q = SLOTS_NARROW_FIRST; q < SLOTS_NARROW_FIRST + SLOTS_NARROW; q++) wait_queue_empty(q, 20000);

  // five wide queues of class 0 beside four of class 3
  feed_queues.delete();
  for (int q = SLOTS_WIDE_FIRST; q < SLOTS_WIDE_FIRST + SLOTS_WIDE; q++) feed_queues.push_back(q);
  for (int q = SLOTS_LOW_FIRST; q < SLOTS_LOW_FIRST + SLOTS_LOW; q++) feed_queues.push_back(q);
  feed_stop = 0;
  fork
    plan_feed_list(feed_queues, 24, cycle + 4000000);
  join_none
  wait_cycles(2000);
  queues.delete();
  sustains.delete();
  counts.delete();
  slots_list(SLOTS_WIDE_FIRST, SLOTS_WIDE, wide, 10000, queues, sustains, counts);
  slots_list(SLOTS_LOW_FIRST, SLOTS_LOW, low, RUN_WINDOW, queues, sustains, counts);
  plan_rates(queues, sustains, counts, run_window_limit(RUN_WINDOW, low), "run_slots_before");

  // class 3 paused for 8 ms, with a class-2 and a class-1 queue loaded
  set_class_pause(3, 1'b1);
  pause_end = cycle + SLOTS_PAUSE_CYCLES;
  wait_cycles(PAUSE_REACTION + 4);
  fork
    feed_backlog(SLOTS_MIDDLE, 1, 24, 64, pause_end - 20000);
    feed_backlog(SLOTS_BURSTY, 1, 8, 64, pause_end - 20000);
  join_none
  wait_departures(SLOTS_BURSTY, 250, 60000, "run_slots");
  queues.delete();
  sustains.delete();
  counts.delete();
  slots_list(SLOTS_WIDE_FIRST, SLOTS_WIDE, wide, 10000, queues, sustains, counts);
  slots_list(SLOTS_MIDDLE, 1, middle, 10000, queues, sustains, counts);
  slots_list(SLOTS_BURSTY, 1, slow, RUN_WINDOW, queues, sustains, counts);
  plan_rates(queues, sustains, counts, pause_end - 22000 - cycle, "run_slots_paused");
  while (cycle < pause_end) @(posedge clk);
  set_class_pause(3, 1'b0);
  wait_queue_empty(SLOTS_MIDDLE, 20000);
  wait_queue_empty(SLOTS_BURSTY, 20000);

  // class 3 after the pause
  wait_cycles(1000);
  queues.delete();
  sustains.delete();
  counts.delete();
  slots_list(SLOTS_LOW_FIRST, SLOTS_LOW, low, RUN_WINDOW, queues, sustains, counts);
  plan_rates(queues, sustains, counts, run_window_limit(RUN_WINDOW, low), "run_slots_after");
  end_of_test();
endtask

// DESCRIPTOR LIMITS OF RUN QUEUES
// Four class-3 queues of 30 Gb/s with QUEUE_LIMIT 4 are offered one
// descriptor beyond their limit all the time, and class 3 is paused in
// rounds. Every accept and reject is judged by the model. In each pause,
// with the enqueue stream quiet, DESC_IN_USE must equal the descriptors
// outstanding at the ports, and two more descriptors per queue must be
// rejected. The same is then done with QUEUE_LIMIT 8 under a SHARED_LIMIT
// of 10.
localparam int LIMITS_FIRST = 64;
localparam int LIMITS_QUEUES = 4;
localparam int LIMITS_ROUNDS = 5;
localparam int LIMITS_SHARED = 10;

task automatic limits_pause_round(int round, int queue_limit, int shared_limit, string name);
  longint unsigned rejected_before;
  logic [31:0] data;
  logic [1:0] resp;
  int offered;
  set_class_pause(3, 1'b1);
  wait_cycles(PAUSE_REACTION + 8);
  feed_stop = 1;
  wait_enqueues_done();
  wait_cycles(8);
  reg_read(REG_DESC_IN_USE, data, resp);
  if (resp !== RESP_OKAY || int'(data) != outstanding_total())
    tb_error($sformatf("%s round %0d: DESC_IN_USE reads %0d resp %0d in a pause, %0d outstanding", name, round, data,
                       resp, outstanding_total()));
  if (shared_limit > 0 && int'(data) > shared_limit)
    tb_error($sformatf("%s round %0d: DESC_IN_USE reads %0d above SHARED_LIMIT %0d", name, round, data, shared_limit));

  // fill to the limit, then two beyond it per queue
  for (int q = LIMITS_FIRST; q < LIMITS_FIRST + LIMITS_QUEUES; q++)
    for (int i = outstanding[q]; i < queue_limit; i++) push_desc(q, 64);
  wait_enqueues_done();
  offered = 0;
  rejected_before = total_rejected;
  for (int q = LIMITS_FIRST; q < LIMITS_FIRST + LIMITS_QUEUES; q++) begin
    push_desc(q, 64);
    push_desc(q, 64);
    offered += 2;
  end
  wait_enqueues_done();
  while (m_axis_rej_tvalid) @(posedge clk);
  wait_cycles(8);
  if (total_rejected - rejected_before != longint'(offered))
    tb_error($sformatf("%s round %0d: %0d of %0d descriptors beyond the limits rejected in a pause", name, round,
                       total_rejected - rejected_before, offered));
  reg_read(REG_DESC_IN_USE, data, resp);
  $display("INFO %s round %0d: DESC_IN_USE %0d, outstanding %0d, rejects in the pause %0d of %0d", name, round, data,
           outstanding_total(), total_rejected - rejected_before, offered);
  if (resp !== RESP_OKAY || int'(data) != outstanding_total())
    tb_error($sformatf("%s round %0d: DESC_IN_USE reads %0d resp %0d after the rejects, %0d outstanding", name,
                       round, data, resp, outstanding_total()));
  set_class_pause(3, 1'b0);
endtask

task automatic test_run_limits();
  longint unsigned rate = interval_for_mbps(30000.0);
  int queues[$];
  longint unsigned sustains[$];
  int counts[$];
  bring_up();
  for (int q = LIMITS_FIRST; q < LIMITS_FIRST + LIMITS_QUEUES; q++) begin
    commit_queue(q, rate, RATE_FASTEST, wire_of(64), 3, 0, 1'b1, 4);
    queues.push_back(q);
    sustains.push_back(rate);
    counts.push_back(RUN_WINDOW);
  end
  wait_writes();

  // depth limit
  for (int round = 0; round < LIMITS_ROUNDS; round++) begin
    feed_stop = 0;
    fork
      plan_feed_list(queues, 5, cycle + 200000);
    join_none
    wait_cycles(500);
    plan_rates(queues, sustains, counts, run_window_limit(RUN_WINDOW, rate), $sformatf("run_limits_depth_%0d", round));
    limits_pause_round(round, 4, 0, "run_limits_depth");
  end
  wait_cycles(2000);

  // shared limit
  push_write(REG_SHARED_LIMIT, 32'(LIMITS_SHARED));
  for (int q = LIMITS_FIRST; q < LIMITS_FIRST + LIMITS_QUEUES; q++)
    commit_queue(q, rate, RATE_FASTEST, wire_of(64), 3, 0, 1'b1, 8);
  wait_writes();
  for (int round = 0; round < LIMITS_ROUNDS; round++) begin
    feed_stop = 0;
    fork
      plan_feed_list(queues, 9, cycle + 200000);
    join_none
    wait_cycles(3000 + int'($urandom_range(2000)));
    limits_pause_round(round, 8, LIMITS_SHARED, "run_limits_shared");
  end
  $display("MEASURE run_limits_rejects depth %0d shared %0d", cbtm_model_rejects(4), cbtm_model_rejects(5));
  if (cbtm_model_rejects(4) == 0 || cbtm_model_rejects(5) == 0)
    tb_error("run_limits: no depth or no shared reject, so the limits were not reached");
  push_write(REG_SHARED_LIMIT, 32'(ND));
  end_of_test();
endtask

// DUE DATES OF RUN PACKETS
// Queue F (200 Gb/s, tau = 0) runs in group G (100 Gb/s, tau = 0), and
// queue Y of class 0 in no group gets single frames whose D lies 20,000
// ticks after their E. TREADY is held for 200 cycles on a command of F
// three times. Two class-1 queues with the same 40 Gb/s contract (tau = 0)
// then run beside F and are judged by their rates. The model judges the
// order and the reported D of every command against its bounds.
localparam int DUE_F = 80;
localparam int DUE_Y = 81;
localparam int DUE_PAIR_FIRST = 82;
localparam int DUE_GROUP = 3;
localparam int DUE_HOLD_CYCLES = 200;

task automatic due_hold_once(int q);
  longint unsigned start = cycle;
  longint unsigned departed;
  while (!(m_axis_disp_tvalid && int'(m_axis_disp_tdata[63:48]) == q) && cycle - start < 2000) @(posedge clk);
  if (!(m_axis_disp_tvalid && int'(m_axis_disp_tdata[63:48]) == q)) begin
    tb_error($sformatf("run_due_date: no command of queue %0d presented within 2000 cycles", q));
    return;
  end
  @(negedge clk);
  departed = total_departed;
  disp_hold_cycles = DUE_HOLD_CYCLES;
  disp_hold_mode = 1;
  while (total_departed == departed) @(posedge clk);
  @(negedge clk);
  disp_hold_mode = 0;
endtask

task automatic test_run_due_date();
  // Y has I_p = 64.0 and an I_s whose product for one frame exceeds the
  // peak product by 20,000 ticks
  longint unsigned y_sustain = ((64'd5376 + 64'd20000) << 16) / 64'(wire_of(64));
  longint unsigned pair = interval_for_mbps(40000.0);
  longint unsigned stop_at;
  int queues[$];
  longint unsigned sustains[$];
  int counts[$];
  bring_up();
  commit_group(DUE_GROUP, interval_for_mbps(100000.0), RATE_FASTEST, 0, 1'b1);
  commit_queue(DUE_F, RATE_FASTEST, RATE_FASTEST, 0, 0, DUE_GROUP, 1'b1, 32);
  commit_queue(DUE_Y, y_sustain, RATE_FASTEST, 2 * wire_of(64), 0, 0, 1'b1, 8);
  commit_queue(DUE_PAIR_FIRST, pair, pair, 0, 1, 0, 1'b1, 32);
  commit_queue(DUE_PAIR_FIRST + 1, pair, pair, 0, 1, 0, 1'b1, 32);
  wait_writes();
  plan_tie_first = DUE_PAIR_FIRST;
  plan_tie_second = DUE_PAIR_FIRST + 1;
  plan_ties = 0;
  stop_at = cycle + 100000;
  feed_stop = 0;
  fork
    feed_backlog(DUE_F, 1, 24, 64, stop_at);
    begin
      while (cycle < stop_at - 4000 && !feed_stop) begin
        wait_cycles(100 + int'($urandom_range(300)));
        if (outstanding[DUE_Y] + in_list[DUE_Y] == 0) push_desc(DUE_Y, 64);
      end
    end
  join_none
  wait_cycles(4000);
  for (int i = 0; i < 3; i++) begin
    wait_cycles(500 + int'($urandom_range(500)));
    due_hold_once(DUE_F);
  end

  // the two class-1 queues beside F
  fork
    feed_backlog(DUE_PAIR_FIRST, 2, 24, 64, stop_at);
  join_none
  wait_cycles(2000);
  for (int q = DUE_PAIR_FIRST; q < DUE_PAIR_FIRST + 2; q++) begin
    queues.push_back(q);
    sustains.push_back(pair);
    counts.push_back(RUN_WINDOW);
  end
  plan_rates(queues, sustains, counts, run_window_limit(RUN_WINDOW, pair), "run_due_date_pair");
  due_hold_once(DUE_PAIR_FIRST);
  while (cycle < stop_at) @(posedge clk);
  $display("MEASURE run_due_date presentations of queue %0d with the TUSER D of the last one of queue %0d: %0d",
           DUE_PAIR_FIRST + 1, DUE_PAIR_FIRST, plan_ties);
  $display("MEASURE run_due_date departures of queue %0d %0d, of queue %0d %0d, order checks %0d", DUE_F,
           dep_count[DUE_F], DUE_Y, dep_count[DUE_Y], cbtm_model_order_checks());
  if (dep_count[DUE_Y] == 0) tb_error($sformatf("run_due_date: queue %0d sent nothing", DUE_Y));
  plan_tie_first = -1;
  plan_tie_second = -1;
  end_of_test();
endtask

task automatic run_plan_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_run_burst": test_run_burst();
    "top_run_slots": test_run_slots();
    "top_run_limits": test_run_limits();
    "top_run_due_date": test_run_due_date();
    default: found = 1'b0;
  endcase
endtask

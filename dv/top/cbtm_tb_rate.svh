// RATE ACCURACY

localparam int RATE_WINDOW = 10000;  // packets per measurement
localparam int RATE_WARMUP = 4;  // departures left out while the bucket empties
localparam longint unsigned RATE_UNBOUNDED = 64'd1 << 40;
localparam longint unsigned RATE_BOUNDED = 150000;  // cycles of a cut window

function automatic real rate_cycles_per_packet(int len, longint unsigned sustain);
  return real'(wire_of(len)) * real'(sustain) / 65536.0 / real'(TICKS_PER_CYCLE);
endfunction

// One backlogged queue alone on the link, at a sustained rate in Mb/s with
// twice that peak (at most the line rate) and one frame of burst. The window
// is cut to what fits in cycle_budget, and the feeder sends exactly the
// packets measured, so the queue is empty when the window closes.
task automatic rate_case(int q, real mbps, int len, longint unsigned cycle_budget, string name);
  longint unsigned sustain = interval_for_mbps(mbps);
  longint unsigned peak = interval_for_mbps(2.0 * mbps);
  real per_packet = rate_cycles_per_packet(len, sustain);
  int packets = RATE_WINDOW;
  int total;
  longint unsigned limit;
  longint unsigned start;
  real delivered, expected, error_pct;
  int measured;

  if (real'(cycle_budget) / per_packet < real'(RATE_WINDOW + RATE_WARMUP + 1))
    packets = int'(real'(cycle_budget) / per_packet) - RATE_WARMUP - 1;
  if (packets < 2) packets = 2;
  total = RATE_WARMUP + packets + 1;

  // A capped queue leaves one packet per turnaround, so the limit allows
  // 24 cycles per packet before the window counts as stuck.
  limit = longint'(1.25 * per_packet * real'(total)) + 24 * longint'(total) + 20000;

  commit_queue(q, sustain, peak, wire_of(len), 0, 0, 1'b1, 16);
  wait_writes();
  fork
    begin
      int pushed = 0;
      while (pushed < total && !feed_stop) begin
        @(negedge clk);
        if (outstanding[q] + in_list[q] < 8) begin
          push_desc(q, len);
          pushed++;
        end
      end
    end
  join_none

  // warm-up
  start = cycle;
  while (dep_count[q] < RATE_WARMUP && cycle - start < limit) @(posedge clk);
  rate_on[q] = 1;
  rate_count[q] = 0;
  rate_bytes[q] = 0;

  // window
  while (rate_count[q] < longint'(packets + 1) && cycle - start < limit) @(posedge clk);
  rate_on[q] = 0;
  measured = rate_count[q] > 0 ? int'(rate_count[q]) - 1 : 0;
  if (measured < packets) begin
    tb_error($sformatf("%s: %0d of %0d packets measured within %0d cycles", name, measured, packets, limit));
    feed_stop = 1;
  end
  wait_queue_empty(q, int'(limit));
  feed_stop = 0;

  if (measured < 1 || rate_last_abs[q] <= rate_first_abs[q]) begin
    tb_error($sformatf("%s: no departure interval measured", name));
    return;
  end
  delivered = real'(rate_bytes[q]) / real'(rate_last_abs[q] - rate_first_abs[q]);
  expected = 65536.0 / real'(sustain);
  error_pct = 100.0 * (delivered - expected) / expected;
  $display("MEASURE %s packets %0d of %0d wire bytes %0d ticks %0d delivered %0.9f expected %0.9f bytes per tick error %0.6f %%",
           name, measured, RATE_WINDOW, rate_bytes[q], rate_last_abs[q] - rate_first_abs[q], delivered, expected,
           error_pct);
  report({name, "_rate_error"}, error_pct < 0.0 ? -error_pct : error_pct, "%", "<=", 0.01);
endtask

// Cases of one test run one after another, each on a queue of its own, so
// every queue has the link to itself.
task automatic rate_run(int q, real mbps, int len, longint unsigned cycle_budget = RATE_UNBOUNDED);
  rate_case(q, mbps, len, cycle_budget, $sformatf("rate_%0dg_%0db", int'(mbps / 1000.0), len));
endtask

// S2: FAST QUEUE AMONG 1,000 SLOW QUEUES OF ITS CLASS
// Queues 0 to 999 run at 100 Mb/s with I_p = I_s and queue 1,000 at 100 Gb/s,
// all with 64-byte frames in class 0, so the configured rates sum to the
// line rate. Every queue is preloaded under global_stop, so the first packet
// of each queue departs late.
task automatic test_rate_s2();
  localparam int SLOW_QUEUES = 1000;
  localparam int FAST = 1000;
  longint unsigned slow = interval_for_mbps(100.0);
  longint unsigned fast = interval_for_mbps(100000.0);
  longint unsigned stop_at;
  longint unsigned start;
  int packets = RATE_WINDOW;
  real delivered, expected, error_pct;
  int measured;
  bring_up();
  for (int q = 0; q < SLOW_QUEUES; q++) begin
    commit_queue(q, slow, slow, wire_of(64), 0, 0, 1'b1, 4);
    while (wr_pending.size() > 32) @(posedge clk);
  end
  commit_queue(FAST, fast, RATE_FASTEST, wire_of(64), 0, 0, 1'b1, 16);
  wait_writes();

  // preload while picks are stopped
  @(negedge clk);
  global_stop <= 1'b1;
  for (int d = 0; d < 2; d++)
    for (int q = 0; q < SLOW_QUEUES; q++) begin
      push_desc(q, 64);
      while (enq_list.size() > 64) @(posedge clk);
    end
  for (int d = 0; d < 8; d++) push_desc(FAST, 64);
  while (enq_list.size() > 0 || s_axis_enq_tvalid) @(posedge clk);
  @(negedge clk);
  global_stop <= 1'b0;

  stop_at = cycle + 400000;
  fork
    feed_backlog(0, SLOW_QUEUES, 3, 64, stop_at);
    feed_backlog(FAST, 1, 8, 64, stop_at);
  join_none

  // Three slow intervals pass before the window opens, so the first packets
  // of the slow queues have left.
  wait_cycles(6500);
  rate_on[FAST] = 1;
  rate_count[FAST] = 0;
  rate_bytes[FAST] = 0;
  start = cycle;
  while (rate_count[FAST] < longint'(packets + 1) && cycle < stop_at) @(posedge clk);
  rate_on[FAST] = 0;
  measured = rate_count[FAST] > 0 ? int'(rate_count[FAST]) - 1 : 0;
  feed_stop = 1;
  if (measured < packets)
    tb_error($sformatf("rate_s2: %0d of %0d packets of the fast queue measured", measured, packets));
  if (measured < 1) tb_error("rate_s2: no departure interval of the fast queue measured");
  else begin
    delivered = real'(rate_bytes[FAST]) / real'(rate_last_abs[FAST] - rate_first_abs[FAST]);
    expected = 65536.0 / real'(fast);
    error_pct = 100.0 * (delivered - expected) / expected;
    $display("MEASURE rate_s2_100g_64b packets %0d of %0d over %0d cycles delivered %0.9f expected %0.9f bytes per tick error %0.6f %%",
             measured, RATE_WINDOW, cycle - start, delivered, expected, error_pct);
    report("rate_s2_100g_64b_rate_error", error_pct < 0.0 ? -error_pct : error_pct, "%", "<=", 0.01);
  end
  end_of_test();
endtask

// SLOW JUMBO-FRAME QUEUE ACROSS THE COARSEST WHEEL LEVEL
// Queue 60 runs at 1 Mb/s with I_p = I_s and B = 0. Its bucket is full after
// reset, so its first jumbo frame leaves at A, and the entry of the second
// is formed at that departure with E lying 9,236 * 12,800,000 ticks (23.6
// million cycles) ahead, beyond the 2^35 ticks that wheel levels 0 and 1
// reach. In the wrap build that E also lies past the wrap of the time base.
task automatic test_rate_slow_jumbo();
  localparam int Q = 60;
  longint unsigned wrap_cycle = ((64'd1 << 48) - {16'd0, NOW_AT_RESET}) / TICKS_PER_CYCLE;
  longint signed product = 64'sd9236 * 12800000;
  longint unsigned first_enqueue;
  longint unsigned interval_of_gen[int];
  bring_up();
  watchdog_cycles = 24000000;
  commit_queue(Q, RATE_SLOWEST, RATE_SLOWEST, 0, 0, 0, 1'b1, 4);
  wait_writes();
  traced[Q] = 1;
  trace_log.delete();

  push_desc(Q, 9216);
  while (outstanding[Q] == 0) @(posedge clk);
  first_enqueue = enq_cycle_of_queue[Q];
  push_desc(Q, 9216);
  wait_departures(Q, 1, 2000, "slow_jumbo");
  if (last_hs_cycle[Q] >= wrap_cycle) tb_error("slow_jumbo: the first frame left after the wrap");
  $display("INFO slow_jumbo first departure in cycle %0d, wrap in cycle %0d", last_hs_cycle[Q], wrap_cycle);

  wait_departures(Q, 2, 23700000, "slow_jumbo");
  $display("INFO slow_jumbo second departure in cycle %0d", last_hs_cycle[Q]);
  if (trace_log.size() != 2) tb_error($sformatf("slow_jumbo: %0d departures traced", trace_log.size()));
  else begin
    longint signed arrival = longint'(first_enqueue * TICKS_PER_CYCLE + ARRIVAL_OFFSET);
    longint signed lead = trace_log[1].eligible - trace_log[0].time_a;
    if (trace_log[0].eligible != arrival)
      tb_error($sformatf("slow_jumbo: first E %0d ticks from the arrival time", trace_log[0].eligible - arrival));
    foreach (trace_log[i])
      if (trace_log[i].time_a != trace_log[i].eligible)
        tb_error($sformatf("slow_jumbo: departure of cycle %0d at %0d ticks from its E", trace_log[i].cycle,
                           trace_log[i].time_a - trace_log[i].eligible));
    if (lead <= (64'sd1 <<< 35))
      tb_error($sformatf("slow_jumbo: second E only %0d ticks after the first departure", lead));
    if (trace_log[1].cycle < wrap_cycle) tb_error("slow_jumbo: the second frame left before the wrap");
    $display("MEASURE slow_jumbo packets 2 second E %0d ticks after the first departure, %0d expected",
             lead, product);
  end
  interval_of_gen[cbtm_model_queue_gen(Q)] = RATE_SLOWEST;
  check_gaps(Q, interval_of_gen, "slow_jumbo");
  traced[Q] = 0;
  watchdog_cycles = 200000;
  end_of_test();
  if (cbtm_model_late() != 0) tb_error($sformatf("slow_jumbo: %0d late departures", cbtm_model_late()));
endtask

task automatic run_rate_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_rate_fast_short": begin
      bring_up();
      rate_run(100, 200000.0, 64);
      rate_run(101, 200000.0, 256);
      rate_run(102, 100000.0, 64);
      rate_run(103, 100000.0, 256);
      rate_run(104, 50000.0, 64);
      rate_run(105, 50000.0, 256);
      end_of_test();
    end
    "top_rate_fast_long": begin
      bring_up();
      rate_run(110, 200000.0, 1500);
      rate_run(111, 200000.0, 9216, RATE_BOUNDED);
      rate_run(112, 100000.0, 1500);
      rate_run(113, 100000.0, 9216, RATE_BOUNDED);
      rate_run(114, 50000.0, 1500, RATE_BOUNDED);
      rate_run(115, 50000.0, 9216, RATE_BOUNDED);
      end_of_test();
    end
    "top_rate_10g": begin
      bring_up();
      rate_run(120, 10000.0, 64);
      rate_run(121, 10000.0, 256);
      rate_run(122, 10000.0, 1500, RATE_BOUNDED);
      rate_run(123, 10000.0, 9216, RATE_BOUNDED);
      end_of_test();
    end
    "top_rate_1g": begin
      bring_up();
      rate_run(130, 1000.0, 64, RATE_BOUNDED);
      rate_run(131, 1000.0, 256, RATE_BOUNDED);
      rate_run(132, 1000.0, 1500, RATE_BOUNDED);
      rate_run(133, 1000.0, 9216, RATE_BOUNDED);
      end_of_test();
    end
    "top_rate_r2": begin
      bring_up();
      rate_case(7, 200000.0, 256, RATE_UNBOUNDED, "rate_r2_200g_256b");
      end_of_test();
    end
    "top_rate_s2": test_rate_s2();
    "top_rate_slow_jumbo": test_rate_slow_jumbo();
    default: found = 1'b0;
  endcase
endtask

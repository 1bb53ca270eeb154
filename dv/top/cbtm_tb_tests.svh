// TEST PROGRAMS

task automatic bring_up();
  apply_reset();
  wait_ready();
  check_build();
endtask

// Rates in Mb/s, bursts in bytes, one commit per queue
task automatic setup_queue(int q, real sustain_mbps, real peak_mbps, int unsigned burst, int cls, int group = 0,
                           int unsigned limit = 64);
  longint unsigned sustain = interval_for_mbps(sustain_mbps);
  longint unsigned peak = interval_for_mbps(peak_mbps);
  if (peak > sustain) peak = sustain;
  commit_queue(q, sustain, peak, burst, cls, group, 1'b1, limit);
endtask

task automatic setup_range(int first, int count, longint unsigned sustain, longint unsigned peak,
                           int unsigned burst, int cls_mode, int unsigned limit);
  for (int q = first; q < first + count; q++) begin
    int cls = cls_mode < 0 ? int'($urandom_range(NC - 1)) : cls_mode;
    commit_queue(q, sustain, peak, burst, cls, 0, 1'b1, limit);
    while (wr_pending.size() > 32) @(posedge clk);
  end
  wait_writes();
endtask

task automatic random_pauses(longint unsigned stop_at, int gap_max, int hold_max, bit with_stop);
  while (cycle < stop_at && !feed_stop) begin
    int p = $urandom_range(7);
    wait_cycles(1 + $urandom_range(gap_max));
    @(negedge clk);
    if (with_stop && $urandom_range(9) == 0) begin
      global_stop <= 1'b1;
      wait_cycles(20 + $urandom_range(hold_max));
      @(negedge clk);
      global_stop <= 1'b0;
    end else begin
      pfc_pause[p] <= 1'b1;
      wait_cycles(20 + $urandom_range(hold_max));
      @(negedge clk);
      pfc_pause[p] <= 1'b0;
    end
  end
endtask

task automatic set_backpressure(int disp_pct, int rej_pct);
  disp_ready_pct = disp_pct;
  rej_ready_pct = rej_pct;
endtask

task automatic release_all();
  @(negedge clk);
  pfc_pause <= '0;
  global_stop <= 1'b0;
  disp_hold_mode = 0;
  set_backpressure(100, 100);
endtask

task automatic end_of_test(int drain_cycles = 400000);
  feed_stop = 1;
  release_all();
  drain(drain_cycles);
  check_irq_status();
  check_all_counters();
  feed_stop = 0;
endtask

// A few descriptors that must be rejected for queue, state or length
task automatic push_bad_descriptors(int disabled_queue, int enabled_queue);
  push_desc(NQ + int'($urandom_range(1000)), 64);
  push_desc(16'hFFFF, 128);
  push_desc(disabled_queue, 256);
  push_desc(enabled_queue, 63);
  push_desc(enabled_queue, 9217);
  push_desc(enabled_queue, 0);
endtask

// SMOKE
task automatic test_smoke();
  bring_up();
  for (int q = 0; q < 16; q++) setup_queue(q, 5000.0 + 2000.0 * q, 200000.0, 20000, q % NC);
  wait_writes();
  fork
    feed_backlog(0, 16, 4, 1, cycle + 20000);
  join_none
  wait_cycles(20000);
  end_of_test();
endtask

// RANDOM TRAFFIC
// Limits lie between 6 and 12. A feed depth of 6 keeps rejects to the bad
// descriptors and commits, while a depth of 12 with a shared limit below
// the backlog makes most descriptors fail for reasons 4 and 5.
task automatic test_random(int queues, int run_cycles, bit with_groups, int depth = 6, int shared_limit = ND);
  longint unsigned stop_at;
  int first_group_queue = queues / 2;
  real reject_share;
  bring_up();
  push_write(REG_OVERHEAD, 32'd4);
  push_write(REG_SHARED_LIMIT, 32'(shared_limit));
  wait_writes();
  if (with_groups) begin
    for (int g = 1; g < 5; g++) commit_group(g, interval_for_mbps(20000.0 * g), interval_for_mbps(100000.0), 30000, 1'b1);
    commit_group(5, interval_for_mbps(1.0), interval_for_mbps(1.0), 100, 1'b0);
    wait_writes();
  end
  for (int q = 0; q < queues - 1; q++) begin
    real rate = 1000.0 * (1 + $urandom_range(199));
    real peak = $urandom_range(1) ? rate : 200000.0;
    int group = (with_groups && q >= first_group_queue && q % 3 == 0) ? 1 + q % 5 : 0;
    if (q == 1) begin
      commit_queue(q, RATE_SLOWEST, RATE_FASTEST, 1 << 24, 1 % NC, 0, 1'b1, 8);
      continue;
    end
    if (q == 2) begin
      commit_queue(q, RATE_FASTEST, RATE_FASTEST, 0, 2 % NC, 0, 1'b1, 8);
      continue;
    end
    setup_queue(q, rate, peak, $urandom_range(1) ? 0 : $urandom_range(40000), int'($urandom_range(NC - 1)), group,
                6 + $urandom_range(6));
    while (wr_pending.size() > 32) @(posedge clk);
  end
  wait_writes();
  set_backpressure(75, 60);
  stop_at = cycle + longint'(run_cycles);
  fork
    feed_backlog(0, queues - 1, depth, 1, stop_at);
    random_pauses(stop_at, 400, 200, 1'b1);
  join_none

  // commits on busy queues, a refused one, bad descriptors
  for (int i = 0; i < 12 && cycle < stop_at; i++) begin
    int q = 3 + $urandom_range(queues - 5);
    wait_cycles(run_cycles / 14);
    setup_queue(q, 500.0 + 1000.0 * $urandom_range(50), 200000.0, $urandom_range(20000), int'($urandom_range(NC - 1)),
                0, 6 + $urandom_range(6));
    if (i == 5) commit_queue(q, RATE_FASTEST, RATE_FASTEST + 1, 0, 0, 0, 1'b1, 8);
    if (i % 4 == 0) push_bad_descriptors(queues - 1, q);
  end
  while (cycle < stop_at) @(posedge clk);

  // The offered backlog can need over 400,000 cycles of line time after the
  // feed stops, and a slow queue's contract adds its own tail. A stall is
  // caught by the progress watchdog, not by this bound.
  end_of_test(1_000_000);
  reject_share = 100.0 * real'(total_rejected) / real'(total_sent);
  $display("MEASURE random_rejects %0d of %0d descriptors (%0.2f %%), by reason %0d %0d %0d %0d %0d", total_rejected,
           total_sent, reject_share, cbtm_model_rejects(1), cbtm_model_rejects(2), cbtm_model_rejects(3),
           cbtm_model_rejects(4), cbtm_model_rejects(5));
  if (depth <= 6 && reject_share >= 10.0)
    tb_error($sformatf("random: %0.2f %% of descriptors rejected, so shaping is barely exercised", reject_share));
  if (depth > 6 && (cbtm_model_rejects(4) == 0 || cbtm_model_rejects(5) == 0 || reject_share < 50.0))
    tb_error("random: the reject-heavy run did not fill queues and the shared pool");
endtask

// EVERY REJECT REASON, REJECT STREAM STALLED
task automatic test_rejects();
  int stalled_cycles = 0;
  bring_up();
  for (int q = 0; q < 4; q++) setup_queue(q, 100000.0, 200000.0, 100000, q % NC, 0, 4);
  push_write(REG_SHARED_LIMIT, 32'd10);
  wait_writes();

  // no pick from here on, so the depth counts are exact
  @(negedge clk);
  global_stop <= 1'b1;
  wait_cycles(20);
  set_backpressure(100, 0);
  push_desc(NQ + 3, 64);
  push_desc(5, 64);
  push_desc(0, 63);
  push_desc(0, 9217);
  for (int i = 0; i < 5; i++) push_desc(0, 64 + 100 * i);
  for (int i = 0; i < 4; i++) push_desc(1, 1500);
  for (int i = 0; i < 4; i++) push_desc(2, 9216);
  for (int i = 0; i < 4; i++) push_desc(3, 64);
  for (int i = 0; i < 40; i++) push_desc(4 + (i % 3), 64);

  // the stalled reject stream must hold back the enqueue stream
  repeat (400) begin
    @(posedge clk);
    if (s_axis_enq_tvalid && !s_axis_enq_tready) stalled_cycles++;
  end
  if (stalled_cycles == 0) tb_error("enqueue stream never backpressured while the reject stream was stalled");
  $display("INFO enqueue stalled for %0d of 400 cycles behind the reject stream", stalled_cycles);

  // drain the rejects while picks are still stopped
  set_backpressure(100, 50);
  while (enq_list.size() > 0 || s_axis_enq_tvalid) @(posedge clk);
  wait_cycles(200);
  if (cbtm_model_rejects(1) == 0 || cbtm_model_rejects(2) == 0 || cbtm_model_rejects(3) == 0 ||
      cbtm_model_rejects(4) == 0 || cbtm_model_rejects(5) == 0)
    tb_error($sformatf("reject reasons seen: %0d %0d %0d %0d %0d", cbtm_model_rejects(1), cbtm_model_rejects(2),
                       cbtm_model_rejects(3), cbtm_model_rejects(4), cbtm_model_rejects(5)));
  end_of_test();
endtask

// RESET IN MID-TRAFFIC
task automatic test_reset();
  bring_up();
  for (int q = 0; q < 32; q++) setup_queue(q, 4000.0 + 1000.0 * q, 200000.0, 10000, q % NC);
  wait_writes();
  set_backpressure(70, 70);
  fork
    feed_backlog(0, 32, 6, 1, cycle + 6000);
  join_none
  wait_cycles(3000 + $urandom_range(1000));

  // Reset while commands, rejects and descriptors are in flight. The enqueue
  // driver keeps its descriptor offered, and a write and a read are offered in
  // the first cycle after reset.
  feed_stop = 1;
  push_desc(7, 64);
  apply_reset(6, 0);
  push_write(REG_IRQ_ENABLE, 32'h2);
  rd_addr = REG_STATUS;
  rd_done = 0;
  rd_busy = 1;
  set_backpressure(100, 100);
  @(negedge clk);
  rst_n <= 1'b1;
  while (!rd_done) @(posedge clk);
  rd_busy = 0;
  if (rd_resp !== RESP_OKAY || rd_data[0] !== 1'b1)
    tb_error($sformatf("STATUS read offered in the first cycle after reset gave %08x resp %0d", rd_data, rd_resp));
  wait_writes();
  expect_read(REG_IRQ_ENABLE, 32'h2, "IRQ_ENABLE written in the first cycle after reset");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  expect_read(REG_DESC_IN_USE, 32'h0, "DESC_IN_USE after reset");
  feed_stop = 0;
  drain(2000);

  // the block works again
  for (int q = 0; q < 32; q++) setup_queue(q, 8000.0, 200000.0, 10000, q % NC);
  wait_writes();
  set_backpressure(80, 80);
  fork
    feed_backlog(0, 32, 4, 1, cycle + 6000);
  join_none
  wait_cycles(6000);
  end_of_test();
endtask

// R1: RATE ACCURACY
task automatic rate_phase(int q, longint unsigned sustain, longint unsigned peak, int unsigned burst, int len,
                          int packets, string name);
  real error_pct, delivered, expected;
  commit_queue(q, sustain, peak, burst, 0, 0, 1'b1, 16);
  wait_writes();
  rate_on[q] = 1;
  rate_count[q] = 0;
  rate_bytes[q] = 0;
  fork
    feed_backlog(q, 1, 6, len, 64'hFFFF_FFFF_FFFF_FFFF);
  join_none
  while (rate_count[q] < longint'(packets)) @(posedge clk);
  feed_stop = 1;
  drain(100000);
  feed_stop = 0;
  rate_on[q] = 0;
  delivered = real'(rate_bytes[q]) / real'(rate_last_abs[q] - rate_first_abs[q]);
  expected = 65536.0 / real'(sustain);
  error_pct = 100.0 * (delivered - expected) / expected;
  if (error_pct < 0) error_pct = -error_pct;
  $display("MEASURE %s_packets %0d delivered %0.6f expected %0.6f bytes per tick", name, rate_count[q], delivered,
           expected);
  report({name, "_rate_error"}, error_pct, "%", "<=", 0.01);
endtask

task automatic test_r1_rate(int packets_fast, int packets_slow);
  bring_up();
  rate_phase(10, 64'd128 << 16, 64'd128 << 16, 0, 64, packets_fast, "r1_100g_64b_ip_eq_is_b0");
  rate_phase(11, interval_for_mbps(63840.0), RATE_FASTEST, 0, 512, packets_slow, "r1_63g_512b_b0");
  rate_phase(12, interval_for_mbps(20000.0), interval_for_mbps(20000.0), 30000, 1500, packets_slow / 4,
             "r1_20g_1500b_ip_eq_is");
  rate_phase(13, (64'd3000 << 16) + 64'd16384, (64'd3000 << 16) + 64'd16384, 0, 64, packets_slow,
             "r1_4g_64b_ip_eq_is_b0");
  end_of_test();
endtask

// R4: ENQUEUE WHILE THE PREVIOUS PACKET IS IN FLIGHT
task automatic test_r4_inflight();
  bring_up();
  setup_queue(20, 200000.0, 200000.0, 100000, 0);
  setup_queue(21, 50000.0, 100000.0, 0, NC - 1);
  wait_writes();
  disp_hold_mode = 1;
  for (int round = 0; round < 4; round++) begin
    for (int hold = 0; hold <= 20; hold++) begin
      int q = round % 2 == 0 ? 20 : 21;
      longint unsigned seen = last_present_cycle[q];
      disp_hold_cycles = hold;
      push_desc(q, pick_len(1));
      while (last_present_cycle[q] == seen) @(posedge clk);
      if (round >= 2) wait_cycles(hold / 2);
      push_desc(q, pick_len(1));
      while (outstanding[q] > 0 || in_list[q] > 0 || s_axis_enq_tvalid) @(posedge clk);
      wait_cycles($urandom_range(40));
    end
  end
  end_of_test();
endtask

// R5: SPARSE PACKETS ON AN IDLE QUEUE ACROSS THE WRAP
task automatic test_r5_sparse();
  longint unsigned wrap_cycle = ((64'd1 << 48) - {16'd0, NOW_AT_RESET}) / TICKS_PER_CYCLE;
  bring_up();
  setup_queue(30, 10000.0, 10000.0, 20000, 0);
  setup_queue(31, 1000.0, 200000.0, 0, 1);
  setup_queue(32, 200000.0, 200000.0, 0, NC - 1);
  wait_writes();
  $display("INFO time base wraps at cycle %0d", wrap_cycle);
  for (int i = 0; i < 24; i++) begin
    push_desc(30, pick_len(1));
    push_desc(31, 64);
    if (i % 3 == 0) push_desc(32, 64);
    wait_cycles(400 + $urandom_range(800));
  end
  end_of_test();
  if (cycle < wrap_cycle) tb_error("the run ended before the time base wrapped");
  if (cbtm_model_late() != 0) tb_error($sformatf("%0d late departures of sparse queues", cbtm_model_late()));
endtask

// R6: EVERY PACKET FINDS ITS QUEUE EMPTY
task automatic test_r6_empty(int queues, int run_cycles);
  longint unsigned sustain = longint'(real'(queues) * 64.0 * 65536.0 / 1.1);
  int next = 0;
  longint unsigned stop_at;
  bring_up();
  setup_range(0, queues, sustain, sustain, 2 * 84, 0, 4);
  stop_at = cycle + longint'(run_cycles);
  fork
    begin
      while (cycle < stop_at) begin
        @(negedge clk);
        if (enq_list.size() < 2) begin
          for (int tries = 0; tries < 8; tries++) begin
            int q = next;
            next = (next + 1) % queues;
            if (outstanding[q] == 0 && in_list[q] == 0) begin
              push_desc(q, 64);
              break;
            end
          end
        end
      end
    end
  join_none
  wait_cycles(run_cycles / 2);
  start_measure();
  wait_cycles(run_cycles / 2 - 10);
  stop_measure("r6_empty_queues", 1, 1);
  end_of_test();
endtask

// R8 AND AGGREGATE THROUGHPUT: ALL QUEUES BACKLOGGED IN ONE CLASS
task automatic test_backlogged(int queues, int depth, int len_mode, int cls_mode, real load, int run_cycles,
                               string name, bit check_pps);
  longint unsigned sustain = longint'(real'(queues) * 64.0 * 65536.0 / load);
  longint unsigned stop_at;
  bring_up();
  setup_range(0, queues, sustain, RATE_FASTEST, 2 * 9236, cls_mode, depth + 2);

  // fill every queue while picks are stopped
  @(negedge clk);
  global_stop <= 1'b1;
  for (int d = 0; d < depth; d++)
    for (int q = 0; q < queues; q++) begin
      push_desc(q, pick_len(len_mode));
      while (enq_list.size() > 64) @(posedge clk);
    end
  while (enq_list.size() > 0 || s_axis_enq_tvalid) @(posedge clk);
  @(negedge clk);
  global_stop <= 1'b0;
  stop_at = cycle + longint'(run_cycles);
  fork
    feed_backlog(0, queues, depth, len_mode, stop_at);
  join_none
  wait_cycles(run_cycles / 4);
  start_measure();
  wait_cycles(run_cycles * 3 / 4 - 10);
  stop_measure(name, check_pps, 1);
  end_of_test();
endtask

// LATENCY OF AN IDLE ELIGIBLE QUEUE
task automatic test_latency();
  bring_up();
  setup_queue(40, 200000.0, 200000.0, 1000000, 0);
  setup_queue(41, 10000.0, 200000.0, 1000000, NC - 1);
  wait_writes();
  for (int i = 0; i < 60; i++) begin
    int q = i % 2 == 0 ? 40 : 41;
    latency_queue = q;
    push_desc(q, pick_len(1));
    while (outstanding[q] > 0 || in_list[q] > 0 || s_axis_enq_tvalid) @(posedge clk);
    wait_cycles(150 + $urandom_range(100));
  end
  latency_queue = -1;
  $display("MEASURE latency_samples %0d", latency_samples);
  report("enqueue_to_tvalid_latency", real'(latency_max), "cycles", "<=", 20.0);
  end_of_test();
endtask

// The same path for queues of an enabled group that is far within its rate,
// whose entries go through the admission pipeline of the group limiter, first
// alone and then with the packets of other queues of open groups in flight
task automatic test_latency_group();
  bring_up();
  commit_group(5, 64'd128 << 16, RATE_FASTEST, 2000, 1'b1);
  setup_queue(40, 200000.0, 200000.0, 1000000, 0, 5);
  setup_queue(41, 10000.0, 200000.0, 1000000, NC - 1, 5);
  wait_writes();
  for (int i = 0; i < 60; i++) begin
    int q = i % 2 == 0 ? 40 : 41;
    latency_queue = q;
    push_desc(q, pick_len(1));
    while (outstanding[q] > 0 || in_list[q] > 0 || s_axis_enq_tvalid) @(posedge clk);
    wait_cycles(150 + $urandom_range(100));
  end
  latency_queue = -1;
  $display("MEASURE latency_samples %0d", latency_samples);
  report("enqueue_to_tvalid_latency_enabled_group", real'(latency_max), "cycles", "<=", 20.0);
  latency_group_loaded();
  end_of_test();
endtask

// NORMAL-PATH TURNAROUND
// Eight queues of one class share the link by due date. A backlogged queue
// rarely has the best key when its packet departs, so its next packet goes
// around the feedback loop instead of a same-queue run.
task automatic test_turnaround();
  int sorted[$];
  bring_up();
  for (int q = 50; q < 58; q++) setup_queue(q, 25000.0, 25000.0, 0, 0);
  wait_writes();
  turn_queue = 50;
  fork
    feed_backlog(50, 8, 4, 64, cycle + 20000);
  join_none
  wait_cycles(20000);
  turn_queue = -1;
  sorted = turn_samples;
  sorted.sort();
  if (sorted.size() < 100) tb_error($sformatf("only %0d turnaround samples", sorted.size()));
  else begin
    $display("MEASURE turnaround_samples %0d min %0d max %0d", sorted.size(), sorted[0], sorted[sorted.size()-1]);
    report("normal_path_turnaround_median", real'(sorted[sorted.size()/2]), "cycles", "<=", 16.0);
  end

  // Every sample of a lone 200 Gb/s queue, in the highest and the lowest class
  feed_stop = 1;
  drain(20000);
  feed_stop = 0;
  lone_samples.delete();
  lone_turnaround(60, 0, 4000);
  lone_turnaround(61, NC - 1, 4000);
  sorted = lone_samples;
  sorted.sort();
  if (sorted.size() < 200) tb_error($sformatf("only %0d lone-queue turnaround samples", sorted.size()));
  else begin
    $display("MEASURE turnaround_lone_samples %0d min %0d median %0d max %0d", sorted.size(), sorted[0],
             sorted[sorted.size()/2], sorted[sorted.size()-1]);
    report("normal_path_turnaround_lone_largest", real'(sorted[sorted.size()-1]), "cycles", "<=", 16.0);
  end
  end_of_test();
endtask

// PAUSE AND STOP
task automatic test_pause();
  longint unsigned stop_at;
  bring_up();
  for (int q = 0; q < 64; q++) setup_queue(q, 10000.0, 200000.0, 20000, q % NC);
  wait_writes();
  set_backpressure(85, 100);
  stop_at = cycle + 60000;
  fork
    feed_backlog(0, 64, 6, 2, stop_at);
    random_pauses(stop_at, 300, 400, 1'b1);
  join_none

  // a remapped pause input
  wait_cycles(20000);
  feed_stop = 1;
  wait_cycles(500);
  @(negedge clk);
  pfc_pause <= '0;
  global_stop <= 1'b0;
  reg_write(REG_PAUSE_MAP, 32'h00_0000 | 32'(NC - 1) | (32'(NC - 1) << 21));
  feed_stop = 0;
  fork
    feed_backlog(0, 64, 6, 2, stop_at);
    random_pauses(stop_at, 300, 400, 1'b0);
  join_none
  while (cycle < stop_at) @(posedge clk);
  end_of_test();
endtask

// ADMITTED CONFIGURATION MEETS THE TIMELINESS TARGET
task automatic test_timely();
  bring_up();
  cbtm_model_adm_clear();
  for (int c = 0; c < 4; c++) begin
    setup_queue(60 + c, 20000.0, 20000.0, 0, c);
    cbtm_model_adm_add(1, c, interval_for_mbps(20000.0), interval_for_mbps(20000.0), 0, 84, 1538);
  end
  wait_writes();
  if (cbtm_model_adm_timely(0) == 0) tb_error("the configuration was meant to pass the admission test");
  $display("INFO admission: theorem 2 %0d, timeliness bound met %0d", cbtm_model_adm_admitted(),
           cbtm_model_adm_timely(0));
  fork
    feed_backlog(60, 4, 3, 2, cycle + 40000);
  join_none
  wait_cycles(40000);
  end_of_test();
  if (cbtm_model_late() != 0) tb_error($sformatf("%0d late departures under an admitted configuration",
                                                 cbtm_model_late()));
endtask

// DIRECTED CASE SUPPORT
task automatic feed_queue(int q, int depth, int len, int total);
  int pushed = 0;
  while (pushed < total && !feed_stop) begin
    @(negedge clk);
    if (!queue_busy[q] && outstanding[q] + in_list[q] < depth) begin
      push_desc(q, pick_len(len));
      pushed++;
    end
  end
endtask

task automatic wait_departures(int q, longint unsigned count, int limit_cycles, string what);
  longint unsigned start = cycle;
  while (dep_count[q] < count && cycle - start < longint'(limit_cycles)) @(posedge clk);
  if (dep_count[q] < count)
    tb_error($sformatf("%s: queue %0d made %0d of %0d departures in %0d cycles", what, q, dep_count[q], count,
                       limit_cycles));
endtask

task automatic wait_queue_empty(int q, int limit_cycles);
  longint unsigned start = cycle;
  while ((outstanding[q] > 0 || in_list[q] > 0) && cycle - start < longint'(limit_cycles)) @(posedge clk);
  if (outstanding[q] > 0 || in_list[q] > 0)
    tb_error($sformatf("queue %0d still holds %0d descriptors after %0d cycles", q, outstanding[q], limit_cycles));
endtask

task automatic expect_queue_status(int q, bit pending, int gen, string what);
  logic [31:0] data;
  logic [1:0] resp;
  reg_write(REG_QUEUE_SELECT, 32'(q));
  reg_read(REG_QUEUE_STATUS, data, resp);
  if (resp !== RESP_OKAY || data[0] !== pending || int'(data[15:8]) != (gen & 255))
    tb_error($sformatf("%s: QUEUE_STATUS of queue %0d reads %08x resp %0d, expected pending %0d generation %0d",
                       what, q, data, resp, pending, gen & 255));
endtask

// Watch for the first departure of q under a generation other than old_gen.
function automatic void watch_switch(int q, int old_gen, bit fixed_valid, logic [47:0] fixed_earliest,
                                     longint unsigned gap);
  switch_watch[q] = 1;
  switch_old_gen[q] = old_gen;
  switch_fixed_valid[q] = fixed_valid;
  switch_fixed_earliest[q] = fixed_earliest;
  switch_gap[q] = gap;
  switch_gap_valid[q] = 0;
  switch_old_departures[q] = 0;
  switch_done[q] = 0;
endfunction

task automatic expect_switch(int q, int new_gen, int max_old, int limit_cycles, string what);
  longint unsigned start = cycle;
  while (!switch_done[q] && cycle - start < longint'(limit_cycles)) @(posedge clk);
  if (!switch_done[q])
    tb_error($sformatf("%s: no departure of queue %0d under a new generation in %0d cycles", what, q, limit_cycles));
  else begin
    if (switch_new_gen[q] != (new_gen & 255))
      tb_error($sformatf("%s: queue %0d switched to generation %0d, expected %0d", what, q, switch_new_gen[q],
                         new_gen & 255));
    if (switch_old_departures[q] > max_old)
      tb_error($sformatf("%s: %0d departures of queue %0d under generation %0d after the commit, at most %0d expected",
                         what, switch_old_departures[q], q, switch_old_gen[q], max_old));
    $display("INFO %s: queue %0d generation %0d to %0d, %0d departures under the old one, first new at %012x",
             what, q, switch_old_gen[q], switch_new_gen[q], switch_old_departures[q], switch_dep_time[q]);
  end
endtask

// R9: DEBT CLAMP AFTER A SPENT 16 MIB BURST
// Each queue spends part of a 16 MiB burst at line rate. From 75 jumbo frames
// on, S + tau - tau' lies more than 2^43 ticks ahead, so an unclamped bucket
// point would read as behind and release a new burst.
task automatic spend_burst(int q, int frames);
  commit_queue(q, RATE_SLOWEST, RATE_FASTEST, 1 << 24, 0, 0, 1'b1, 16);
  wait_writes();
  fork
    feed_queue(q, 8, 9216, frames + 8);
  join_none
  wait_departures(q, longint'(frames), frames * 200 + 2000, "burst");
endtask

// The model's stored eligible time of q must lie beyond the watch window,
// and no packet of q may depart in it.
task automatic expect_held(int q, int push, string what);
  longint unsigned window = 20000;
  longint signed lead = time_diff(48'(cbtm_model_queue_eligible(q)), 48'(cbtm_model_now(cycle)));
  longint unsigned seen;
  if (lead < longint'(window * TICKS_PER_CYCLE) + 160000)
    tb_error($sformatf("%s: the model places the next packet of queue %0d only %0d ticks ahead", what, q, lead));
  for (int i = 0; i < push; i++) push_desc(q, 1500);
  seen = dep_count[q];
  wait_cycles(int'(window));
  if (dep_count[q] != seen)
    tb_error($sformatf("%s: queue %0d departed %0d times within %0d cycles of the clamp", what, q,
                       dep_count[q] - seen, window));
  if (outstanding[q] == 0) tb_error($sformatf("%s: queue %0d holds no descriptor to show the clamp", what, q));
  $display("INFO %s: next eligible time of queue %0d is %0d ticks ahead, %0d descriptors held for %0d cycles", what,
           q, lead, outstanding[q], window);
endtask

task automatic test_r9_debt_clamp(int frames);
  longint unsigned rise = 64'd128 << 16;
  longint unsigned issue;
  int gen;
  bring_up();

  // rate rise at constant B, backlogged, applied at the next departure
  spend_burst(6, frames);
  gen = cbtm_model_queue_gen(6);
  issue = cycle;
  watch_switch(6, gen, 1, 48'(cbtm_model_now(issue) + cbtm_model_debt(rise)), 0);
  commit_queue(6, rise, RATE_FASTEST, 1 << 24, 0, 0, 1'b1, 16);
  wait_writes();
  expect_switch(6, gen + 1, 1, 40000, "r9_rate_rise");
  wait_queue_empty(6, 20000);
  expect_queue_status(6, 0, gen + 1, "r9_rate_rise");

  // B cut to 9,216 at 1 Mb/s on the idle queue, then a rise to 100 Gb/s. The
  // cut raises the stored eligible time a 1 Mb/s debt limit (4.7 s) ahead and
  // the rise never lowers it, so the next packets must stay in the block.
  spend_burst(5, frames);
  wait_queue_empty(5, 20000);
  gen = cbtm_model_queue_gen(5);
  commit_queue(5, RATE_SLOWEST, RATE_FASTEST, 9216, 0, 0, 1'b1, 16);
  wait_writes();
  expect_queue_status(5, 0, gen + 1, "r9_burst_cut_idle");
  wait_cycles(1000);
  commit_queue(5, rise, RATE_FASTEST, 9216, 0, 0, 1'b1, 16);
  wait_writes();
  expect_queue_status(5, 0, gen + 2, "r9_burst_cut_idle");
  expect_held(5, 2, "r9_burst_cut_idle");

  // B cut to 9,216 at 1 Mb/s on the backlogged queue, applied at the next
  // departure
  spend_burst(4, frames);
  gen = cbtm_model_queue_gen(4);
  watch_switch(4, gen, 0, '0, 0);
  commit_queue(4, RATE_SLOWEST, RATE_FASTEST, 9216, 0, 0, 1'b1, 16);
  wait_writes();
  feed_stop = 1;
  wait_cycles(400);
  if (switch_old_departures[4] > 1)
    tb_error($sformatf("r9_burst_cut_backlogged: %0d departures under the old generation", switch_old_departures[4]));
  expect_queue_status(4, 0, gen + 1, "r9_burst_cut_backlogged");
  expect_held(4, 0, "r9_burst_cut_backlogged");

  // Queues 4 and 5 keep their descriptors, so a reset ends the test.
  while (outstanding_total() > outstanding[4] + outstanding[5] || enq_list.size() > 0 || s_axis_enq_tvalid)
    @(posedge clk);
  check_irq_status();
  check_all_counters();
  $display("INFO before the final reset: departed %0d, policer checked %0d, violations %0d, model errors %0d",
           total_departed, cbtm_policer_checked(), cbtm_policer_violations(), cbtm_model_errors());
  if (cbtm_policer_checked() != total_departed || cbtm_policer_violations() != 0)
    tb_error($sformatf("policer checked %0d of %0d departures with %0d violations", cbtm_policer_checked(),
                       total_departed, cbtm_policer_violations()));
  apply_reset();
  wait_ready();
  feed_stop = 0;
endtask

// R10: COMMIT WHILE THE QUEUE'S COMMAND IS STALLED AT THE OUTPUT
task automatic stalled_commit(int q, longint unsigned old_peak, longint unsigned sustain, longint unsigned peak,
                              int len, string what);
  int gen;
  longint unsigned start;
  logic [127:0] held_data;
  wait_departures(q, dep_count[q] + 2, 200000, what);
  start = cycle;
  while (!(m_axis_disp_tvalid && int'(m_axis_disp_tdata[63:48]) == q) && cycle - start < 200000)
    @(posedge clk);
  disp_hold_cycles = 1 << 30;
  @(posedge clk);
  if (!(m_axis_disp_tvalid && int'(m_axis_disp_tdata[63:48]) == q && !m_axis_disp_tready)) begin
    tb_error($sformatf("%s: queue %0d command not held at the output", what, q));
    disp_hold_cycles = 3;
    return;
  end
  held_data = m_axis_disp_tdata;
  gen = int'(m_axis_disp_tuser[103:96]);
  if (gen != cbtm_model_queue_gen(q))
    tb_error($sformatf("%s: stalled command carries generation %0d, expected %0d", what, gen,
                       cbtm_model_queue_gen(q)));
  watch_switch(q, gen, 0, '0, (64'(len + 20) * old_peak + 64'hFFFF) >> 16);
  commit_queue(q, sustain, peak, 0, 0, 0, 1'b1, 16);
  wait_writes();
  expect_queue_status(q, 1, gen, what);
  if (!(m_axis_disp_tvalid && m_axis_disp_tdata === held_data))
    tb_error($sformatf("%s: the stalled command changed during the commit", what));
  $display("INFO %s: command of queue %0d held %0d cycles across the commit", what, q, disp_valid_cycles);
  disp_hold_cycles = 3;
  expect_switch(q, gen + 1, 1, 200000, what);
  if (switch_old_departures[q] != 1)
    tb_error($sformatf("%s: the stalled packet was not the one charged under generation %0d", what, gen));
  expect_queue_status(q, 0, gen + 1, what);
endtask

task automatic test_r10_stalled_commit();
  longint unsigned slow = 64'd12800 << 16;
  longint unsigned fast = 64'd128 << 16;
  bring_up();
  commit_queue(8, slow, slow, 0, 0, 0, 1'b1, 16);
  setup_queue(9, 10000.0, 10000.0, 0, 1);
  wait_writes();
  disp_hold_mode = 1;
  disp_hold_cycles = 3;
  fork
    feed_queue(9, 3, 1500, 1 << 30);
  join_none
  fork
    feed_queue(8, 4, 1500, 22);
  join_none
  stalled_commit(8, slow, fast, fast, 1500, "r10_rise_1500b");
  stalled_commit(8, fast, slow, slow, 1500, "r10_cut_1500b");
  wait_queue_empty(8, 200000);
  fork
    feed_queue(8, 4, 9216, 14);
  join_none
  stalled_commit(8, slow, fast, fast, 9216, "r10_rise_jumbo");
  stalled_commit(8, fast, slow, slow, 9216, "r10_cut_jumbo");
  wait_queue_empty(8, 200000);
  end_of_test();
endtask

// S4: GROUP RATE CHANGE UNDER TRAFFIC
task automatic group_commit_switch(int g, longint unsigned sustain, int run_cycles, string what);
  int changes = group_gen_changes[g];
  int previous_gen = group_gen_last[g];
  longint unsigned issued = cycle;
  commit_group(g, sustain, RATE_FASTEST, 2000, 1'b1);
  wait_writes();
  wait_cycles(run_cycles);
  if (group_gen_changes[g] != changes + 1)
    tb_error($sformatf("%s: group %0d generation changed %0d times after one commit", what, g,
                       group_gen_changes[g] - changes));
  else if (group_gen_last[g] != ((previous_gen + 1) & 255))
    tb_error($sformatf("%s: group %0d generation %0d after %0d", what, g, group_gen_last[g], previous_gen));
  else
    $display("INFO %s: group %0d generation %0d to %0d at cycle %0d, %0d cycles after the commit was issued",
             what, g, previous_gen, group_gen_last[g], group_gen_change_cycle[g], group_gen_change_cycle[g] - issued);
endtask

task automatic test_s4_group_rate();
  longint unsigned group_fast = 64'd128 << 16;
  longint unsigned group_slow = 64'd12800 << 16;
  longint unsigned stop_at;
  bring_up();
  commit_group(3, group_fast, RATE_FASTEST, 2000, 1'b1);
  for (int q = 70; q < 76; q++) setup_queue(q, 50000.0, 200000.0, 2000, q % 2, 3, 8);
  wait_writes();
  stop_at = cycle + 200000;
  fork
    feed_backlog(70, 6, 4, 256, stop_at);
  join_none
  wait_cycles(5000);
  group_commit_switch(3, group_slow, 25000, "s4_group_cut");
  // The group keeps its TDT across the rise, so its first command under the
  // new contract reaches the port only when E_g is within the lookahead,
  // about 5,400 cycles after the commit.
  group_commit_switch(3, group_fast, 8000, "s4_group_rise");
  end_of_test();
endtask

// S6: STAMP ONE CYCLE AHEAD, TREADY LOW FOR 10 CYCLES
task automatic test_s6_stamp_hold();
  bring_up();
  setup_queue(100, 200000.0, 200000.0, 0, 0);
  setup_queue(101, 200000.0, 200000.0, 0, 0);
  wait_writes();
  disp_hold_mode = 1;
  disp_hold_cycles = 10;
  near_stamp_on = 1;
  for (int lead = 5000; lead <= 80000; lead += 2500) begin
    push_write(REG_LOOKAHEAD, 32'(lead));
    push_write(REG_RELEASE_LEAD, 32'(lead));
    wait_writes();
    for (int i = 0; i < 12; i++) begin
      push_desc(100, pick_len(1));
      push_desc(101, pick_len(1));
    end
    drain(100000);
  end
  near_stamp_on = 0;
  $display("MEASURE s6_presented_one_cycle_ahead %0d held_and_departed %0d", near_stamp_presented,
           near_stamp_reached);
  if (near_stamp_reached < 3)
    tb_error($sformatf("a stamp one cycle ahead of now at presentation was held only %0d times", near_stamp_reached));
  push_write(REG_LOOKAHEAD, 32'd240000);
  push_write(REG_RELEASE_LEAD, 32'd160000);
  wait_writes();
  end_of_test();
endtask

// Delivered rate of a backlogged queue over a window, against 99 % of its
// setting. The window holds about 200 packets, so this is no accuracy test.
function automatic void h_rate_start(int q);
  rate_on[q] = 1;
  rate_count[q] = 0;
  rate_bytes[q] = 0;
endfunction

function automatic void h_rate_check(int q, string name);
  real delivered, expected;
  rate_on[q] = 0;
  if (rate_count[q] < 2) begin
    tb_error($sformatf("%s: queue %0d departed %0d times", name, q, rate_count[q]));
    return;
  end
  delivered = real'(rate_bytes[q]) / real'(rate_last_abs[q] - rate_first_abs[q]);
  expected = 65536.0 / real'(cfg_sustain[q]);
  report({name, "_h_rate_share"}, delivered / expected, "", ">=", 0.99);
endfunction

// R3: LOW CLASS STARVED OR PAUSED, HIGH CLASS OF THE SAME GROUP RUNS
// Classes 1 and 2 sit in a group of their own at 200 Gb/s, which never
// limits them, so the order checks of the model cover only the group-free
// queues of other tests.
task automatic test_r3_group_classes();
  localparam int L = 80;
  localparam int H = 81;
  longint unsigned late_limit;
  longint unsigned h_before, l_before, stop_at;
  bring_up();
  commit_group(2, interval_for_mbps(100000.0), RATE_FASTEST, 100000, 1'b1);
  commit_group(4, RATE_FASTEST, RATE_FASTEST, 1 << 20, 1'b1);
  setup_queue(L, 20000.0, 20000.0, 0, 3, 2, 16);
  setup_queue(H, 20000.0, 200000.0, 30000, 0, 2, 16);
  for (int q = 90; q < 98; q++) setup_queue(q, 40000.0, 200000.0, 30000, q < 94 ? 1 : 2, 4, 8);
  wait_writes();
  stop_at = cycle + 60000;
  fork
    feed_backlog(90, 8, 4, 1500, stop_at);
    feed_backlog(L, 1, 6, 1500, stop_at);
    feed_backlog(H, 1, 4, 2, stop_at);
  join_none

  // L starves behind classes 1 and 2
  wait_cycles(20000);
  h_before = dep_count[H];
  l_before = dep_count[L];
  h_rate_start(H);
  wait_cycles(15000);
  h_rate_check(H, "r3_starved");
  $display("INFO r3_starved: H departed %0d, L departed %0d with %0d descriptors waiting", dep_count[H] - h_before,
           dep_count[L] - l_before, outstanding[L]);
  if (outstanding[L] == 0) tb_error("r3_starved: L was not backlogged");

  // pause of class 3 (inputs 6 and 7) while class 0 runs
  @(negedge clk);
  pfc_pause[6] <= 1'b1;
  pfc_pause[7] <= 1'b1;
  wait_cycles(PAUSE_REACTION + 4);
  h_before = dep_count[H];
  l_before = dep_count[L];
  h_rate_start(H);
  wait_cycles(20000);
  h_rate_check(H, "r3_paused");
  $display("INFO r3_paused: H departed %0d, L departed %0d with %0d descriptors waiting", dep_count[H] - h_before,
           dep_count[L] - l_before, outstanding[L]);
  if (dep_count[L] != l_before) tb_error("r3_paused: L departed while its class was paused");
  if (outstanding[L] == 0) tb_error("r3_paused: L was not backlogged");
  @(negedge clk);
  pfc_pause <= '0;
  while (cycle < stop_at) @(posedge clk);
  late_limit = 64 * (9236 + overhead_tb);
  report("r3_h_lateness_max", real'(late_max[H]), "ticks", "<=", real'(late_limit));
  end_of_test();
endtask

// R7: EVERY ENTRY THROUGH WHEEL LEVEL 1
// 1,520 wire bytes at 6,400 ticks per byte put E 9,728,000 ticks past the
// previous departure, more than the 2^23 ticks that level 0 spans.
task automatic test_r7_wheel_level1(int queues, int run_cycles);
  longint unsigned sustain = 64'd6400 << 16;
  longint unsigned stop_at;
  bring_up();
  setup_range(0, queues, sustain, sustain, 0, 0, 6);
  @(negedge clk);
  global_stop <= 1'b1;
  for (int d = 0; d < 3; d++)
    for (int q = 0; q < queues; q++) begin
      push_desc(q, 1500);
      while (enq_list.size() > 64) @(posedge clk);
    end
  while (enq_list.size() > 0 || s_axis_enq_tvalid) @(posedge clk);
  far_check_on = 1;
  @(negedge clk);
  global_stop <= 1'b0;
  stop_at = cycle + longint'(run_cycles);
  fork
    feed_backlog(0, queues, 3, 1500, stop_at);
  join_none
  wait_cycles(run_cycles / 4);
  start_measure();
  wait_cycles(run_cycles * 3 / 4 - 10);
  stop_measure("r7_level1", 0, 1);
  far_check_on = 0;
  $display("MEASURE r7_entries_past_level0 %0d, not provably past level 0 %0d", far_entries, near_entries);
  if (far_entries < longint'(queues)) tb_error($sformatf("only %0d entries were formed past level 0", far_entries));
  end_of_test();
endtask

// SLOW QUEUES ACROSS THE COARSEST LEVEL AND THE TIME WRAP
// Queue 33 is a 1 Mb/s jumbo-frame queue with a peak of 3,800,000 ticks per
// byte, so its second entry lies 3.5e10 ticks ahead, past the 2^35 ticks of
// levels 0 and 1, and it comes due after the wrap. Queue 34 crosses the wrap
// with entries in level 1.
task automatic test_slow_wheel_wrap();
  longint unsigned wrap_cycle = ((64'd1 << 48) - {16'd0, NOW_AT_RESET}) / TICKS_PER_CYCLE;
  longint unsigned peak = 64'd3800000 << 16;
  bring_up();
  watchdog_cycles = 8000000;
  commit_queue(33, RATE_SLOWEST, peak, 2 * 9216, 0, 0, 1'b1, 8);
  setup_queue(34, 10.0, 10.0, 0, 1);
  wait_writes();
  if (cycle + 2000 > wrap_cycle) tb_error("the first packets come too late to precede the wrap");
  push_desc(33, 9216);
  push_desc(33, 9216);
  wait_departures(33, 1, 2000, "slow_wheel_wrap");
  $display("INFO queue 33 first departure at %012x, cycle %0d, wrap at cycle %0d", last_dep_time[33], cycle,
           wrap_cycle);

  // after the jumbo frame has left the wire, so queue 34 is never held behind it
  wait_cycles(150);
  for (int i = 0; i < 4; i++) push_desc(34, 1500);
  wait_departures(33, 2, 7500000, "slow_wheel_wrap");
  $display("INFO queue 33 second departure at %012x, cycle %0d", last_dep_time[33], cycle);
  end_of_test();
  if (cycle < wrap_cycle) tb_error("the run ended before the time base wrapped");
  if (cbtm_model_late() != 0) tb_error($sformatf("%0d late departures of slow queues", cbtm_model_late()));
endtask

// COUNTERS UNDER TRAFFIC
// Long pauses make late departures, and a disabled queue, short frames and a
// two-descriptor limit make drops of reasons 2 to 4.
task automatic push_drops(int disabled_queue, int short_queue, int full_queue);
  push_desc(disabled_queue, 256);
  push_desc(short_queue, 63);
  for (int i = 0; i < 4; i++) push_desc(full_queue, 64);
endtask

task automatic counters_traffic(int run_cycles, int clear_every);
  longint unsigned stop_at = cycle + longint'(run_cycles);
  int reads = 0;
  fork
    feed_backlog(0, 12, 6, 1, stop_at);
    random_pauses(stop_at, 500, 600, 1'b0);
    while (cycle < stop_at) begin
      wait_cycles(200 + $urandom_range(200));
      push_drops(12, $urandom_range(11), 13);
    end
  join_none
  while (cycle < stop_at) begin
    int q = $urandom_range(13);
    if (clear_every > 0 && reads % clear_every == clear_every - 1) begin
      reg_write(REG_COUNTER_SELECT, 32'(q));
      reg_write(REG_COUNTER_CLEAR, 32'd1);
    end
    check_counters(q, 0, "live");
    reads++;
  end
  $display("INFO counters_traffic: %0d live reads of three counters", reads);
endtask

task automatic test_counters_live();
  logic [31:0] data, high_first, high_again;
  logic [1:0] resp;
  bring_up();
  for (int q = 0; q < 12; q++) setup_queue(q, 8000.0 + 1000.0 * q, 200000.0, 20000, q % NC, 0, 8);
  commit_queue(12, interval_for_mbps(1000.0), interval_for_mbps(1000.0), 0, 0, 0, 1'b0, 8);
  setup_queue(13, 2000.0, 2000.0, 0, NC - 1, 0, 2);
  wait_writes();

  check_counters(5, 1, "after reset");
  check_counters(NQ - 1, 1, "after reset");

  set_backpressure(80, 70);
  counters_traffic(15000, 0);
  counters_traffic(15000, 5);

  // clears while quiet leave exact zeros
  feed_stop = 1;
  release_all();
  drain(400000);
  feed_stop = 0;
  wait_cycles(70);
  for (int q = 0; q < 14; q++) check_counters(q, 1, "quiet");

  // a refused selection keeps the old one
  reg_write(REG_COUNTER_SELECT, 32'd3);
  reg_write(REG_COUNTER_SELECT, 32'(NQ));
  check_selected_counters(3, 1, "after a refused COUNTER_SELECT");
  for (int q = 0; q < 14; q += 3) begin
    reg_write(REG_COUNTER_SELECT, 32'(q));
    reg_write(REG_COUNTER_CLEAR, 32'd1);
    check_counters(q, 1, "cleared while quiet");
  end

  // The high word is captured by the low-word read and survives a new
  // selection. No queue reaches 2^32 bytes in a run, so it reads 0 here.
  reg_write(REG_COUNTER_SELECT, 32'd1);
  reg_read(REG_COUNTER_BYTES_LO, data, resp);
  reg_read(REG_COUNTER_BYTES_HI, high_first, resp);
  reg_write(REG_COUNTER_SELECT, 32'd2);
  reg_read(REG_COUNTER_BYTES_HI, high_again, resp);
  if (resp !== RESP_OKAY || high_again !== high_first)
    tb_error($sformatf("COUNTER_BYTES_HI reads %08x after a new selection, %08x after the low-word read", high_again,
                       high_first));

  // writes to read-only counters change nothing
  reg_write(REG_COUNTER_SELECT, 32'd4);
  push_write(REG_COUNTER_BYTES_LO, 32'hFFFF_FFFF);
  push_write(REG_COUNTER_DROPS, 32'hFFFF_FFFF);
  push_write(REG_COUNTER_LATE, 32'hFFFF_FFFF);
  wait_writes();
  check_counters(4, 1, "after writes to read-only counters");

  set_backpressure(80, 70);
  counters_traffic(10000, 3);
  end_of_test();
endtask

// ARRIVAL WHILE THE ELIGIBLE FLAG IS SET
// One queue alone, B = 0 and I_p = I_s, so its stored eligible time is the
// last departure plus the peak product and E = max(stored, A) with A = now +
// ARRIVAL_OFFSET at the enqueue handshake.
task automatic test_eligible_flag();
  localparam int Q = 24;
  longint unsigned interval = 64'd640 << 16;
  int offsets[$] = '{-40, -3, -2, -1, 0, 1, 2, 3, 40, 400, -1, 0, 1};
  int flag_set = 0;
  int flag_clear = 0;
  bring_up();
  commit_queue(Q, interval, interval, 0, 0, 0, 1'b1, 8);
  setup_queue(25, 5000.0, 200000.0, 20000, NC - 1, 0, 8);
  wait_writes();
  push_desc(Q, 1500);
  wait_departures(Q, 1, 2000, "eligible_flag");
  foreach (offsets[i]) begin
    longint signed stored = longint'(abs_of(last_dep_time[Q])) + longint'((1520 * interval + 64'hFFFF) >> 16);
    longint signed target = stored + longint'(offsets[i]) * longint'(TICKS_PER_CYCLE) - longint'(ARRIVAL_OFFSET);
    longint unsigned enq_cycle = longint'(target) / TICKS_PER_CYCLE;
    longint signed arrival, expected;
    longint unsigned presented = last_present_cycle[Q];
    if (i % 2 == 1) push_desc(25, 9216);
    push_desc(Q, 1500, enq_cycle > 0 ? enq_cycle - 1 : 0);
    while (last_present_cycle[Q] == presented) @(posedge clk);
    arrival = longint'(enq_cycle_of_queue[Q] * TICKS_PER_CYCLE + ARRIVAL_OFFSET);
    expected = arrival > stored ? arrival : stored;
    if (arrival >= stored) flag_set++;
    else flag_clear++;
    if (longint'(abs_of(present_eligible)) != expected || present_due !== present_eligible)
      tb_error($sformatf("eligible_flag: arrival %0d ticks after the stored eligible time, E %012x D %012x, expected both %012x",
                         arrival - stored, present_eligible, present_due, 48'(cbtm_model_now(0) + expected)));
    wait_departures(Q, longint'(i + 2), 4000, "eligible_flag");
  end
  $display("INFO eligible_flag: %0d arrivals with the flag set, %0d before the stored eligible time", flag_set,
           flag_clear);
  if (flag_set < 4 || flag_clear < 2) tb_error("eligible_flag: the arrivals missed one side of the stored eligible time");
  end_of_test();
endtask

// RATE CUT ON A BACKLOGGED QUEUE
// Queue 26 is alone in class 0 with B = 0 and I_p = I_s, so each gap between
// two of its departures is exactly the peak product of the earlier packet,
// under the generation that formed its entry.
function automatic longint signed gap_for(int wire_bytes, longint unsigned interval);
  return longint'((64'(wire_bytes) * interval + 64'hFFFF) >> 16);
endfunction

// E of each later entry must be the previous departure plus the peak
// product under the previous entry's generation, and the frame must leave
// at E or right behind the frame before it.
task automatic check_gaps(int q, longint unsigned interval_of_gen[int], string what);
  int checked = 0;
  int previous = -1;
  foreach (trace_log[i]) begin
    if (trace_log[i].queue != q) continue;
    if (previous >= 0 && interval_of_gen.exists(trace_log[previous].gen)) begin
      longint signed eligible = trace_log[previous].time_a +
          gap_for(trace_log[previous].wire_bytes, interval_of_gen[trace_log[previous].gen]);
      longint signed departure = eligible > trace_log[i].wire_free ? eligible : trace_log[i].wire_free;
      checked++;
      if (trace_log[i].eligible != eligible || trace_log[i].time_a != departure)
        tb_error($sformatf("%s: queue %0d departure in cycle %0d has E %0d and a %0d ticks off the previous departure plus its peak product",
                           what, q, trace_log[i].cycle, trace_log[i].eligible - eligible,
                           trace_log[i].time_a - departure));
    end
    previous = i;
  end
  $display("INFO %s: queue %0d, %0d departure gaps checked", what, q, checked);
  if (checked == 0) tb_error($sformatf("%s: no departure gap of queue %0d checked", what, q));
endtask

task automatic test_rate_cut();
  localparam int Q = 26;
  longint unsigned fast = 64'd640 << 16;
  longint unsigned slow = 64'd6400 << 16;
  longint unsigned interval_of_gen[int];
  int gen;
  bring_up();
  commit_queue(Q, fast, fast, 0, 0, 0, 1'b1, 16);
  wait_writes();
  interval_of_gen[cbtm_model_queue_gen(Q)] = fast;
  traced[Q] = 1;
  trace_log.delete();
  fork
    feed_queue(Q, 6, 1500, 1 << 30);
  join_none
  wait_departures(Q, 40, 40000, "rate_cut");

  // cut, then a rise, each while the queue is backlogged
  gen = cbtm_model_queue_gen(Q);
  commit_queue(Q, slow, slow, 0, 0, 0, 1'b1, 16);
  wait_writes();
  watch_switch(Q, gen, 0, '0, 0);
  interval_of_gen[(gen + 1) & 255] = slow;
  expect_switch(Q, gen + 1, 1, 40000, "rate_cut");
  wait_departures(Q, dep_count[Q] + 12, 200000, "rate_cut");
  gen = cbtm_model_queue_gen(Q);
  commit_queue(Q, fast, fast, 0, 0, 0, 1'b1, 16);
  wait_writes();
  watch_switch(Q, gen, 0, '0, 0);
  interval_of_gen[(gen + 1) & 255] = fast;
  expect_switch(Q, gen + 1, 1, 40000, "rate_rise");
  wait_departures(Q, dep_count[Q] + 20, 40000, "rate_rise");
  feed_stop = 1;
  wait_queue_empty(Q, 40000);
  feed_stop = 0;
  check_gaps(Q, interval_of_gen, "rate_cut");
  traced[Q] = 0;

  // a cut with a spent burst, beside traffic of other classes
  for (int q = 27; q < 31; q++) setup_queue(q, 30000.0, 200000.0, 30000, 1 + q % (NC - 1), 0, 8);
  setup_queue(Q, 50000.0, 200000.0, 200000, 0, 0, 16);
  wait_writes();
  fork
    feed_backlog(27, 4, 4, 1, cycle + 30000);
    feed_queue(Q, 6, 2, 1 << 30);
  join_none
  wait_cycles(8000);
  gen = cbtm_model_queue_gen(Q);
  setup_queue(Q, 2000.0, 4000.0, 9216, 0, 0, 16);
  wait_writes();
  watch_switch(Q, gen, 0, '0, 0);
  expect_switch(Q, gen + 1, 1, 40000, "rate_cut_spent_burst");
  wait_cycles(20000);
  end_of_test();
endtask

// BURST TOLERANCE
// 1 Mb/s sustained, 16 MiB bucket, 200 Gb/s peak. The bench follows the
// queue recurrence from the departures it sees, and a packet that the
// recurrence lets go at once must leave right behind the previous frame.
// Jumbo frames and one shorter frame make exactly 2^24 wire bytes, which the
// bucket lets go at line rate. The 64-byte frames after them go on at the
// sustained rate of one per 1,075,200,000 ticks.
task automatic test_burst(int sustained_packets);
  localparam int Q = 40;
  localparam int unsigned BURST = 1 << 24;
  longint signed tau = longint'(BURST) * 12800000;
  longint signed product_jumbo = 64'sd9236 * 12800000;
  int jumbos = int'(tau / (product_jumbo - longint'(MAX_WIRE_TICKS)));
  int tail_length = int'(longint'(BURST) - longint'(jumbos) * 9236) - 20;
  longint signed s_point;
  longint signed line_rate_bytes = 0;
  int line_rate_frames = 0;
  int sustained = 0;
  int turnaround_limited = 0;
  bit first = 1;
  bring_up();

  // A small bucket first, then the large one: the bucket stays full.
  commit_queue(Q, RATE_SLOWEST, RATE_FASTEST, 9216, 0, 0, 1'b1, 16);
  wait_writes();
  commit_queue(Q, RATE_SLOWEST, RATE_FASTEST, BURST, 0, 0, 1'b1, 16);
  wait_writes();
  expect_queue_status(Q, 0, 2, "burst");
  traced[Q] = 1;
  trace_log.delete();
  watchdog_cycles = 400000;
  fork
    begin
      int pushed = 0;
      while (!feed_stop) begin
        @(negedge clk);
        if (outstanding[Q] + in_list[Q] < 4) begin
          push_desc(Q, pushed < jumbos ? 9216 : pushed == jumbos ? tail_length : 64);
          pushed++;
        end
      end
    end
  join_none

  // the bench's recurrence, starting from a full bucket
  while (sustained < sustained_packets) begin
    @(posedge clk);
    if (cycle - last_hs_cycle[Q] > 260000) begin
      tb_error($sformatf("burst: no departure for 260,000 cycles after %0d wire bytes at line rate and %0d packets at the sustained rate",
                         line_rate_bytes, sustained));
      break;
    end
    while (trace_log.size() >= 2) begin
      trace_t previous = trace_log.pop_front();
      trace_t current = trace_log[0];
      longint signed floor_time, expected;
      if (first || previous.time_a - tau > s_point) s_point = previous.time_a - tau;
      s_point += longint'(previous.wire_bytes) * 12800000;
      floor_time = previous.time_a + 64 * longint'(previous.wire_bytes);
      expected = s_point > floor_time ? s_point : floor_time;
      if (current.eligible != expected)
        tb_error($sformatf("burst: departure of cycle %0d has E %0d ticks from the bench's recurrence", current.cycle,
                           current.eligible - expected));
      if (first) line_rate_bytes = longint'(previous.wire_bytes);
      first = 0;
      if (s_point <= floor_time) begin
        if (current.time_a == floor_time) begin
          line_rate_frames++;
          if (sustained == 0 && turnaround_limited == 0) line_rate_bytes += longint'(current.wire_bytes);
        end else if (previous.wire_bytes == 9236) begin
          tb_error($sformatf("burst: jumbo frame of cycle %0d leaves %0d ticks after the previous frame ended",
                             current.cycle, current.time_a - floor_time));
        end else turnaround_limited++;
      end else begin
        if (current.time_a != s_point)
          tb_error($sformatf("burst: departure of cycle %0d at %0d ticks from the sustained-rate point", current.cycle,
                             current.time_a - s_point));
        sustained++;
      end
    end
  end
  feed_stop = 1;
  $display("MEASURE burst_line_rate_frames %0d bytes %0d, turnaround-limited 64-byte frames %0d, sustained %0d",
           line_rate_frames + 1, line_rate_bytes, turnaround_limited, sustained);
  if (line_rate_bytes < longint'(BURST))
    tb_error($sformatf("burst: only %0d wire bytes at line rate after reset", line_rate_bytes));
  if (sustained < sustained_packets) tb_error($sformatf("burst: %0d packets at the sustained rate", sustained));
  traced[Q] = 0;
  wait_cycles(100);
  trace_log.delete();

  // Queue 40 keeps descriptors a sustained interval ahead, so a reset ends
  // the test.
  check_irq_status();
  check_all_counters();
  if (cbtm_policer_checked() != total_departed || cbtm_policer_violations() != 0)
    tb_error($sformatf("policer checked %0d of %0d departures with %0d violations", cbtm_policer_checked(),
                       total_departed, cbtm_policer_violations()));
  apply_reset();
  wait_ready();
  watchdog_cycles = 200000;
  feed_stop = 0;
endtask

// COMMIT AGAINST A WAITING ENTRY
// Queue 44 runs at 100 Mb/s with B = 0. After a jumbo frame its next entry
// waits 1,182,208,000 ticks in the wheel, and a commit to 100 Gb/s meets it
// there. The waiting entry keeps its generation and E, its own small frame
// is charged at the old rate, and the entries after it follow the new rate.
task automatic test_commit_waiting();
  localparam int Q = 44;
  longint unsigned slow = 64'd128000 << 16;
  longint unsigned fast = 64'd128 << 16;
  longint unsigned interval_of_gen[int];
  int gen;
  longint signed formed, limit;
  bring_up();
  commit_queue(Q, slow, slow, 0, 0, 0, 1'b1, 16);
  setup_queue(45, 20000.0, 200000.0, 30000, 1, 0, 8);
  wait_writes();
  gen = cbtm_model_queue_gen(Q);
  interval_of_gen[gen] = slow;
  traced[Q] = 1;
  trace_log.delete();
  watchdog_cycles = 400000;
  push_desc(Q, 9216);
  push_desc(Q, 64);
  for (int i = 0; i < 6; i++) push_desc(Q, 1500);
  wait_departures(Q, 1, 2000, "commit_waiting");
  formed = trace_log[0].time_a;
  fork
    feed_backlog(45, 1, 4, 1, cycle + 20000);
  join_none
  wait_cycles(2000);
  commit_queue(Q, fast, fast, 0, 0, 0, 1'b1, 16);
  wait_writes();
  interval_of_gen[(gen + 1) & 255] = fast;
  expect_queue_status(Q, 1, gen, "commit_waiting");

  // the waiting entry, under the old contract and within 2 L of its formation
  wait_departures(Q, 2, 300000, "commit_waiting");
  limit = 2 * longint'((64'd591104 * slow + 64'hFFFF) >> 16);
  if (trace_log[1].gen != gen)
    tb_error($sformatf("commit_waiting: waiting entry departs under generation %0d, formed under %0d",
                       trace_log[1].gen, gen));
  if (trace_log[1].eligible - formed > limit)
    tb_error($sformatf("commit_waiting: E lies %0d ticks after formation, beyond 2 L = %0d",
                       trace_log[1].eligible - formed, limit));
  wait_cycles(40);
  expect_queue_status(Q, 0, gen + 1, "commit_waiting");
  wait_queue_empty(Q, 40000);
  for (int i = 2; i < trace_log.size(); i++)
    if (trace_log[i].gen != ((gen + 1) & 255))
      tb_error($sformatf("commit_waiting: departure %0d under generation %0d", i, trace_log[i].gen));
  check_gaps(Q, interval_of_gen, "commit_waiting");
  traced[Q] = 0;

  // the same against an entry held in the heap of a paused class
  setup_queue(46, 20000.0, 20000.0, 0, NC - 1, 0, 8);
  wait_writes();
  @(negedge clk);
  pfc_pause[7] <= 1'b1;
  wait_cycles(PAUSE_REACTION + 2);
  push_desc(46, 1500);
  push_desc(46, 1500);
  wait_cycles(200);
  gen = cbtm_model_queue_gen(46);
  setup_queue(46, 100000.0, 100000.0, 0, NC - 1, 0, 8);
  wait_writes();
  expect_queue_status(46, 1, gen, "commit_waiting_paused");
  traced[46] = 1;
  trace_log.delete();
  @(negedge clk);
  pfc_pause[7] <= 1'b0;
  wait_queue_empty(46, 20000);
  if (trace_log.size() != 2 || trace_log[0].gen != gen || trace_log[1].gen != ((gen + 1) & 255))
    tb_error($sformatf("commit_waiting_paused: %0d departures, generations %0d and %0d, expected %0d then %0d",
                       trace_log.size(), trace_log.size() > 0 ? trace_log[0].gen : -1,
                       trace_log.size() > 1 ? trace_log[1].gen : -1, gen, (gen + 1) & 255));
  traced[46] = 0;
  watchdog_cycles = 200000;
  end_of_test();
endtask

// PAUSED PICK BEHIND A HELD TREADY
// While a command waits for TREADY, class 0 (pause inputs 0 to 8 / NC - 1)
// is paused. Its picks behind the held command must go back to the heap,
// and classes 1 and up must keep the link busy until the pause ends.
task automatic test_paused_pick();
  longint unsigned stop_at;
  int rounds = 0;
  bring_up();
  for (int q = 0; q < 32; q++) setup_queue(q, q % NC == 0 ? 10000.0 : 25000.0, 200000.0, 40000, q % NC, 0, 8);
  wait_writes();
  stop_at = cycle + 60000;
  fork
    feed_backlog(0, 32, 6, 1500, stop_at);
  join_none
  wait_cycles(2000);
  disp_hold_mode = 1;
  disp_hold_cycles = 0;
  while (cycle + 2000 < stop_at) begin
    longint unsigned others_before, paused_before;
    int hold = 20 + $urandom_range(40);
    longint unsigned wait_start = cycle;
    bit held_class_0 = rounds % 2 == 0;
    while (!(m_axis_disp_tvalid && (m_axis_disp_tdata[67:64] == 0) == held_class_0) && cycle - wait_start < 5000)
      @(posedge clk);
    disp_hold_cycles = 1 << 30;
    wait_cycles(4 + $urandom_range(8));
    @(negedge clk);
    for (int p = 0; p < 8; p++) if (pause_map_tb[3*p+:3] == 0) pfc_pause[p] <= 1'b1;
    wait_cycles(hold);
    others_before = class_departures[1] + class_departures[2] + class_departures[3] + class_departures[4] +
        class_departures[5] + class_departures[6] + class_departures[7];
    paused_before = class_departures[0];
    disp_hold_cycles = 0;
    wait_cycles(600);
    if (class_departures[0] > paused_before + 1)
      tb_error($sformatf("paused_pick: class 0 departed %0d times during its pause", class_departures[0] - paused_before));
    if (class_departures[1] + class_departures[2] + class_departures[3] + class_departures[4] + class_departures[5] +
        class_departures[6] + class_departures[7] < others_before + 15)
      tb_error($sformatf("paused_pick: classes 1 and up departed %0d times in 600 cycles of a class 0 pause",
                         class_departures[1] + class_departures[2] + class_departures[3] + class_departures[4] +
                         class_departures[5] + class_departures[6] + class_departures[7] - others_before));
    @(negedge clk);
    pfc_pause <= '0;
    wait_cycles(300 + $urandom_range(300));
    rounds++;
  end
  disp_hold_mode = 0;
  $display("INFO paused_pick: %0d pauses of class 0 behind a held command", rounds);
  end_of_test();
endtask

// WRAP BETWEEN TWO PACKETS OF A SLOW QUEUE
// Three slow queues with B = 0 and I_p = I_s, in three classes, have packets
// queued across the wrap, which comes 8,000 cycles after reset in this build.
// One interval has a fraction, so the ceiling of the product is exercised.
task automatic test_wrap_slow();
  longint unsigned wrap_cycle = ((64'd1 << 48) - {16'd0, NOW_AT_RESET}) / TICKS_PER_CYCLE;
  longint unsigned intervals[3] = '{64'd12800 << 16, 64'd25600 << 16, (64'd6400 << 16) + 64'd12345};
  int lengths[4] = '{1500, 9216, 64, 1500};
  int across = 0;
  bring_up();
  for (int i = 0; i < 3; i++) begin
    commit_queue(48 + i, intervals[i], intervals[i], 0, i % NC, 0, 1'b1, 8);
    traced[48 + i] = 1;
  end
  wait_writes();
  if (cycle + 2000 > wrap_cycle) tb_error("wrap_slow: the first packets come too late to precede the wrap");
  for (int k = 0; k < 4; k++)
    for (int i = 0; i < 3; i++) push_desc(48 + i, lengths[k]);
  for (int i = 0; i < 3; i++) wait_queue_empty(48 + i, 400000);
  for (int i = 0; i < 3; i++) begin
    longint unsigned interval_of_gen[int];
    interval_of_gen[cbtm_model_queue_gen(48 + i)] = intervals[i];
    check_gaps(48 + i, interval_of_gen, "wrap_slow");
  end
  for (int i = 0; i < 3; i++) begin
    longint unsigned last_cycle = 0;
    foreach (trace_log[j])
      if (trace_log[j].queue == 48 + i) begin
        if (last_cycle != 0 && last_cycle < wrap_cycle && trace_log[j].cycle >= wrap_cycle) across++;
        last_cycle = trace_log[j].cycle;
      end
    traced[48 + i] = 0;
  end
  if (across != 3) tb_error($sformatf("wrap_slow: %0d of 3 queues have two packets on either side of the wrap", across));
  end_of_test();
endtask

// THOUSANDS OF QUEUES DUE IN ONE FINE SLOT
// Queue q runs at I = 600,000 - 64 q ticks per byte with B = 0, so the peak
// product of a 64-byte frame is 50,400,000 - 5,376 q ticks. The first packets
// leave back to back in queue order, 5,376 ticks apart, which puts every
// second entry at the same E. Equal due dates leave in formation order, so
// the second packets must leave in queue order too.
int one_slot_entries[longint];
bit one_slot_on = 0;
int one_slot_last_queue = -1;
int one_slot_order_errors = 0;

function automatic void one_slot_presented(int q, logic [47:0] eligible);
  longint slot = longint'(eligible[47:11]);
  if (!one_slot_on) return;
  if (one_slot_entries.exists(slot)) one_slot_entries[slot]++;
  else one_slot_entries[slot] = 1;
  if (q <= one_slot_last_queue) begin
    one_slot_order_errors++;
    if (one_slot_order_errors <= 5)
      tb_error($sformatf("one_slot: queue %0d presented after queue %0d", q, one_slot_last_queue));
  end
  one_slot_last_queue = q;
endfunction

task automatic test_one_slot(int queues);
  int largest = 0;
  bring_up();
  for (int q = 0; q < queues; q++) begin
    longint unsigned interval = (64'd600000 - 64'd64 * longint'(q)) << 16;
    commit_queue(q, interval, interval, 0, 0, 0, 1'b1, 4);
    while (wr_pending.size() > 32) @(posedge clk);
  end
  wait_writes();
  @(negedge clk);
  global_stop <= 1'b1;
  for (int k = 0; k < 2; k++)
    for (int q = 0; q < queues; q++) begin
      push_desc(q, 64);
      while (enq_list.size() > 64) @(posedge clk);
    end
  while (enq_list.size() > 0 || s_axis_enq_tvalid) @(posedge clk);
  @(negedge clk);
  global_stop <= 1'b0;
  while (total_departed < longint'(queues)) @(posedge clk);
  one_slot_on = 1;
  start_measure();
  drain(200000);
  stop_measure("one_slot", 0, 1);
  one_slot_on = 0;
  foreach (one_slot_entries[slot]) if (one_slot_entries[slot] > largest) largest = one_slot_entries[slot];
  $display("MEASURE one_slot_largest %0d entries in one 2,048-tick slot, %0d slots used", largest,
           one_slot_entries.num());
  if (largest < 4096) tb_error($sformatf("one_slot: at most %0d entries shared a fine slot", largest));
  end_of_test();
endtask

// DEFAULT BUILD ACROSS QUEUE AND CLASS COUNTS
// With four classes in use, queues take classes 0 to 3 and the pause map
// sends input p to class p / 2. The first half measures utilization, the
// second adds pauses, stops and TREADY backpressure.
task automatic test_scale(int queues, int classes, int depth, int run_cycles);
  longint unsigned sustain = longint'(real'(queues) * 64.0 * 65536.0 / 1.5);
  longint unsigned stop_at;
  string name = $sformatf("scale_%0d_c%0d", queues, classes);
  bring_up();
  if (classes == 4) begin
    logic [23:0] map = '0;
    for (int p = 0; p < 8; p++) map[3*p+:3] = 3'(p / 2);
    reg_write(REG_PAUSE_MAP, {8'd0, map});
  end
  for (int q = 0; q < queues; q++) begin
    commit_queue(q, sustain, RATE_FASTEST, 2 * 9236, int'($urandom_range(classes - 1)), 0, 1'b1, depth + 2);
    while (wr_pending.size() > 32) @(posedge clk);
  end
  wait_writes();

  @(negedge clk);
  global_stop <= 1'b1;
  for (int d = 0; d < depth; d++)
    for (int q = 0; q < queues; q++) begin
      push_desc(q, pick_len(2));
      while (enq_list.size() > 64) @(posedge clk);
    end
  while (enq_list.size() > 0 || s_axis_enq_tvalid) @(posedge clk);
  @(negedge clk);
  global_stop <= 1'b0;
  stop_at = cycle + longint'(run_cycles);
  fork
    feed_backlog(0, queues, depth, 2, stop_at);
  join_none
  wait_cycles(run_cycles / 8);
  start_measure();
  wait_cycles(run_cycles * 3 / 8);
  stop_measure(name, 0, 1);
  set_backpressure(80, 100);
  fork
    random_pauses(stop_at, 300, 300, 1'b1);
  join_none
  while (cycle < stop_at) @(posedge clk);
  end_of_test();
endtask

task automatic run_test(string name);
  case (name)
    "top_smoke": test_smoke();
    "top_random_reduced": test_random(NQ, 60000, 1);
    "top_random_default": test_random(1024, 40000, 1);
    "top_random_rejects": test_random(NQ, 30000, 1, 12, NQ * 7);
    "top_counters_live": test_counters_live();
    "top_eligible_flag": test_eligible_flag();
    "top_rate_cut": test_rate_cut();
    "top_burst_full": test_burst(3);
    "top_burst_wrap": test_burst(3);
    "top_commit_waiting": test_commit_waiting();
    "top_paused_pick": test_paused_pick();
    "top_wrap_slow": test_wrap_slow();
    "top_one_slot": test_one_slot(NQ);
    "top_scale_256_c4": test_scale(256, 4, 3, 16000);
    "top_scale_256_c8": test_scale(256, 8, 3, 16000);
    "top_scale_1024_c4": test_scale(1024, 4, 2, 16000);
    "top_scale_1024_c8": test_scale(1024, 8, 2, 16000);
    "top_scale_8192_c4": test_scale(8192, 4, 1, 16000);
    "top_scale_8192_c8": test_scale(8192, 8, 1, 16000);
    "top_rejects": test_rejects();
    "top_reset": test_reset();
    "top_r1_rate": test_r1_rate(10000, 2000);
    "top_r4_inflight": test_r4_inflight();
    "top_r5_sparse": test_r5_sparse();
    "top_r6_empty": test_r6_empty(NQ, 40000);
    "top_r8_one_class": test_backlogged(NQ, 3, 0, 0, 2.0, 30000, "r8_one_class_64b", 1);
    "top_utilization": test_backlogged(1024, 3, 2, -1, 1.5, 40000, "mixed_lengths", 0);
    "top_latency": test_latency();
    "top_latency_group": test_latency_group();
    "top_turnaround": test_turnaround();
    "top_pause": test_pause();
    "top_timely": test_timely();
    "top_r9_debt_clamp": test_r9_debt_clamp(160);
    "top_r10_stalled_commit": test_r10_stalled_commit();
    "top_s4_group_rate": test_s4_group_rate();
    "top_s6_stamp_hold": test_s6_stamp_hold();
    "top_r3_group_classes": test_r3_group_classes();
    "top_r7_wheel_level1": test_r7_wheel_level1(1024, 60000);
    "top_slow_wheel_wrap": test_slow_wheel_wrap();
    default: begin
      bit found;
      run_park_test(name, found);
      if (!found) run_rate_test(name, found);
      if (!found) run_review_test(name, found);
      if (!found) run_verify_test(name, found);
      if (!found) run_group_test(name, found);
      if (!found) tb_error($sformatf("unknown test %s", name));
    end
  endcase
endtask

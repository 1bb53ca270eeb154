// SAME-QUEUE RUNS

localparam int RUN_TURNAROUND = 16;  // normal-path turnaround target, cycles
localparam int RUN_OLD_GEN_LIMIT = 9;  // old-generation packets at a commit's write response
localparam int RUN_IDLE_CYCLES = 16;
localparam int RUN_WARMUP = 8;  // departures left out after a change, while the bucket settles
localparam int RUN_WINDOW = 10000;  // packets per rate window
localparam int RUN_HOLD_LIMIT = 400;  // cycles a stall or pause may wait for a commit's write response

// how a commit case meets the running queue
typedef enum int {
  RUN_LIVE,
  RUN_HELD,
  RUN_PAUSED
} run_hold_t;

// presentations of the watched queue
int run_queue = -1;
longint unsigned run_presentations = 0;
longint unsigned run_close = 0;  // within the turnaround of the handshake before
longint unsigned run_consecutive = 0;  // in the cycle after the handshake before
longint unsigned run_gap_max = 0;
longint unsigned run_last_seen = 0;

// first presentation under a new generation
int run_gen_queue = -1;
int run_gen_old = 0;
longint unsigned run_gen_first_new = 0;

function automatic void run_presented(int q);
  longint unsigned gap;
  plan_presented(q);
  if (q == run_gen_queue && present_gen[q] != run_gen_old && run_gen_first_new == 0) run_gen_first_new = cycle;
  if (q != run_queue) return;
  if (cycle - run_last_seen > run_gap_max) run_gap_max = cycle - run_last_seen;
  run_last_seen = cycle;
  if (dep_count[q] == 0) return;
  gap = cycle - last_hs_cycle[q];
  run_presentations++;
  if (gap < RUN_TURNAROUND) run_close++;
  if (gap == 1) run_consecutive++;
endfunction

function automatic void run_watch(int q);
  run_queue = q;
  run_presentations = 0;
  run_close = 0;
  run_consecutive = 0;
  run_gap_max = 0;
  run_last_seen = cycle;
endfunction

// RATE WINDOW
// A window counts the wire bytes of its packets over the time from the
// departure of the first to the departure of the one after the last, so the
// queue must stay backlogged until that departure. The 0.01 % figure is set
// for queues, so a window bound by a group is judged by its share of the
// group rate, as the parking tests do.

// cycles allowed for a window of 64-byte frames
function automatic longint unsigned run_window_limit(int packets, longint unsigned sustain);
  real per_packet = real'(wire_of(64)) * real'(sustain) / 65536.0 / real'(TICKS_PER_CYCLE);
  return longint'(1.25 * per_packet * real'(packets)) + 2000;
endfunction

task automatic run_rate(int q, int packets, longint unsigned sustain, string name, bit group_bound = 0,
                        longint unsigned limit_cycles = 0);
  longint unsigned start = cycle;
  real delivered, expected, error_pct, mpps;
  int measured;

  if (limit_cycles == 0) limit_cycles = run_window_limit(packets, sustain);
  run_watch(q);
  rate_on[q] = 1;
  rate_count[q] = 0;
  rate_bytes[q] = 0;
  while (rate_count[q] < longint'(packets + 1) && cycle - start < limit_cycles) @(posedge clk);
  rate_on[q] = 0;
  run_queue = -1;

  measured = rate_count[q] > 0 ? int'(rate_count[q]) - 1 : 0;
  if (measured < packets)
    tb_error($sformatf("%s: %0d of %0d packets of queue %0d departed within %0d cycles", name, measured, packets, q,
                       limit_cycles));
  if (measured < 1 || rate_last_abs[q] <= rate_first_abs[q]) begin
    tb_error($sformatf("%s: no departure interval of queue %0d measured", name, q));
    return;
  end
  delivered = real'(rate_bytes[q]) / real'(rate_last_abs[q] - rate_first_abs[q]);
  expected = 65536.0 / real'(sustain);
  error_pct = 100.0 * (delivered - expected) / expected;
  mpps = real'(measured) / real'(rate_last_abs[q] - rate_first_abs[q]) * real'(TICKS_PER_CYCLE) * 320.0;
  $display("MEASURE %s packets %0d over %0d cycles delivered %0.9f expected %0.9f bytes per tick error %0.6f %% %0.2f Mpps",
           name, measured, cycle - start, delivered, expected, error_pct, mpps);
  $display("MEASURE %s presentations %0d within %0d cycles of the handshake before %0d in the next cycle %0d",
           name, run_presentations, RUN_TURNAROUND, run_close, run_consecutive);
  if (group_bound) report({name, "_group_rate_share"}, delivered / expected, "", ">=", 0.99);
  else report({name, "_rate_error"}, error_pct < 0.0 ? -error_pct : error_pct, "%", "<=", 0.01);
  if (run_close == 0)
    tb_error($sformatf("%s: no packet of queue %0d presented within %0d cycles of the handshake before it", name, q,
                       RUN_TURNAROUND));
endtask

task automatic run_settle(int q, int departures, int limit_cycles, string what);
  wait_departures(q, dep_count[q] + longint'(departures), limit_cycles, what);
endtask

// One fast queue of 64-byte frames at 100 Gb/s, peak at the line rate and
// one frame of burst
task automatic run_fast_queue(int q, int cls, int group, int unsigned limit);
  commit_queue(q, interval_for_mbps(100000.0), RATE_FASTEST, wire_of(64), cls, group, 1'b1, limit);
endtask

// LINE RATE
// A lone 200 Gb/s queue of 64-byte frames needs a command in almost every
// cycle, 297.6 Mpps, so most of its packets must be presented in the cycle
// after the handshake of the packet before.
task automatic test_run_line_rate();
  localparam int Q = 1;
  bring_up();
  commit_queue(Q, RATE_FASTEST, RATE_FASTEST, 0, 0, 0, 1'b1, 32);
  wait_writes();
  fork
    feed_backlog(Q, 1, 24, 64, cycle + 100000);
  join_none
  run_settle(Q, RUN_WARMUP, 4000, "run_line_rate");
  run_rate(Q, 10000, RATE_FASTEST, "run_line_rate", 1'b0, 60000);
  if (run_consecutive == 0)
    tb_error("run_line_rate: no two packets of the run presented in consecutive cycles");
  end_of_test();
endtask

// PAUSE
// Class 0 is paused through inputs 0 and 1 while its fast queue holds its
// depth limit. A queue of the lowest class is loaded only during the pause,
// so it must keep departing then and the rate windows see the fast queue
// alone. Two descriptors pushed beyond the limit during the pause must be
// rejected, because the run's popped descriptors still count.
task automatic test_run_pause();
  localparam int Q = 2;
  localparam int OTHER = 3;
  localparam int LIMIT = 16;
  longint unsigned fast = interval_for_mbps(100000.0);
  longint unsigned stop_at;
  bring_up();
  run_fast_queue(Q, 0, 0, LIMIT);
  setup_queue(OTHER, 20000.0, 200000.0, 20000, NC - 1, 0, 8);
  wait_writes();
  stop_at = cycle + 600000;
  fork
    feed_backlog(Q, 1, LIMIT, 64, stop_at);
  join_none
  run_settle(Q, RUN_WARMUP, 4000, "run_pause");
  run_rate(Q, RUN_WINDOW, fast, "run_pause_before");

  for (int round = 0; round < 6; round++) begin
    int pause_input = round % 2;
    int hold = 40 + int'($urandom_range(360));
    longint unsigned other_before;
    longint unsigned rejected_before;
    longint unsigned rise;

    wait_cycles(int'($urandom_range(30)));
    @(negedge clk);
    pfc_pause[pause_input] <= 1'b1;
    rise = cycle + 1;
    other_before = dep_count[OTHER];
    for (int i = 0; i < 4; i++) push_desc(OTHER, 64 + int'($urandom_range(1454)));
    wait_cycles(PAUSE_REACTION + 4);

    // limits during the pause
    while (outstanding[Q] + in_list[Q] < LIMIT) @(posedge clk);
    rejected_before = total_rejected;
    push_desc(Q, 64);
    push_desc(Q, 64);
    while (total_rejected - rejected_before < 2 && cycle < rise + longint'(hold) + 400) @(posedge clk);
    while (cycle < rise + longint'(hold)) @(posedge clk);
    if (total_rejected - rejected_before < 2)
      tb_error($sformatf("run_pause round %0d: %0d of 2 descriptors beyond the depth limit rejected", round,
                         total_rejected - rejected_before));
    if (dep_count[OTHER] == other_before)
      tb_error($sformatf("run_pause round %0d: queue %0d of class %0d made no departure during a pause of class 0",
                         round, OTHER, NC - 1));

    @(negedge clk);
    pfc_pause[pause_input] <= 1'b0;
    wait_queue_empty(OTHER, 20000);
    run_settle(Q, RUN_WARMUP, 4000, "run_pause");
    run_rate(Q, RUN_WINDOW, fast, $sformatf("run_pause_after_%0d", round));
  end
  end_of_test();
endtask

// GLOBAL STOP
// Two fast queues of different classes run when global_stop rises. While it
// is high every accepted descriptor stays in use, so DESC_IN_USE must equal
// the descriptors outstanding at the ports.
task automatic test_run_stop();
  localparam int Q = 4;
  localparam int SECOND = 5;
  longint unsigned fast = interval_for_mbps(100000.0);
  longint unsigned stop_at;
  bring_up();
  run_fast_queue(Q, 0, 0, 32);
  run_fast_queue(SECOND, 1, 0, 32);
  wait_writes();
  stop_at = cycle + 400000;
  fork
    feed_backlog(Q, 1, 20, 64, stop_at);
  join_none
  run_settle(Q, RUN_WARMUP, 4000, "run_stop");
  run_rate(Q, RUN_WINDOW, fast, "run_stop_before");

  for (int round = 0; round < 4; round++) begin
    int hold = 40 + int'($urandom_range(360));
    longint unsigned rise;
    logic [31:0] data;
    logic [1:0] resp;

    for (int i = 0; i < 12; i++) push_desc(SECOND, 64);
    wait_cycles(10 + int'($urandom_range(20)));
    @(negedge clk);
    global_stop <= 1'b1;
    rise = cycle + 1;
    wait_cycles(PAUSE_REACTION + 4);
    while (cycle < rise + longint'(hold) && (enq_list.size() > 0 || s_axis_enq_tvalid || m_axis_rej_tvalid))
      @(posedge clk);
    wait_cycles(4);
    reg_read(REG_DESC_IN_USE, data, resp);
    if (resp !== RESP_OKAY || int'(data) != outstanding_total())
      tb_error($sformatf("run_stop round %0d: DESC_IN_USE reads %0d resp %0d under global_stop, %0d outstanding",
                         round, data, resp, outstanding_total()));
    while (cycle < rise + longint'(hold)) @(posedge clk);

    @(negedge clk);
    global_stop <= 1'b0;
    wait_queue_empty(SECOND, 20000);
    run_settle(Q, RUN_WARMUP, 4000, "run_stop");
    run_rate(Q, RUN_WINDOW, fast, $sformatf("run_stop_after_%0d", round));
  end
  end_of_test();
endtask

// COMMIT ON THE RUNNING QUEUE
// The queue is committed to a new rate while it runs with a deep backlog.
// QUEUE_STATUS is polled from the write response on. A read that shows the
// commit pending must carry the old generation and come before any entry of
// the new one is presented, and a read that shows it applied must carry the
// new generation with no old-generation handshake from then on.
//
// A held case first stops TREADY with a command of the queue presented, and
// a paused case pauses the queue's class, so packets picked under the old
// generation are still waiting when the write response returns. The
// response and a QUEUE_STATUS read must not wait for them, the read must
// show the commit pending, and at least one old-generation packet must then
// depart after the response.
task automatic run_hold_start(int q, int cls, run_hold_t hold, string name);
  longint unsigned start = cycle;
  if (hold == RUN_HELD) begin
    @(negedge clk);
    disp_hold_mode = 1;
    disp_hold_cycles = 1 << 30;
    while (!(m_axis_disp_tvalid && int'(m_axis_disp_tdata[63:48]) == q) && cycle - start < 2000) @(posedge clk);
    if (!(m_axis_disp_tvalid && int'(m_axis_disp_tdata[63:48]) == q))
      tb_error($sformatf("%s: no command of queue %0d presented within 2000 cycles of the stall", name, q));
    // room for a run to pick its packets behind the held one
    wait_cycles(24);
  end else if (hold == RUN_PAUSED) begin
    @(negedge clk);
    for (int p = 0; p < 8; p++) if (int'(pause_map_tb[3*p+:3]) == cls) pfc_pause[p] <= 1'b1;
    wait_cycles(PAUSE_REACTION + 4);
  end
endtask

task automatic run_hold_end(run_hold_t hold);
  @(negedge clk);
  if (hold == RUN_HELD) disp_hold_mode = 0;
  if (hold == RUN_PAUSED) pfc_pause <= '0;
endtask

// Reads taken while the old-generation packets wait
task automatic run_hold_reads(int q, int old_gen, string name);
  logic [31:0] data;
  logic [1:0] resp;
  reg_read(REG_QUEUE_STATUS, data, resp);
  if (resp !== RESP_OKAY || !data[0] || int'(data[15:8]) != old_gen)
    tb_error($sformatf("%s: QUEUE_STATUS of queue %0d reads %08x resp %0d while packets of generation %0d wait, expected pending",
                       name, q, data, resp, old_gen));
  while (enq_list.size() > 0 || s_axis_enq_tvalid || m_axis_rej_tvalid) @(posedge clk);
  wait_cycles(4);
  reg_read(REG_DESC_IN_USE, data, resp);
  if (resp !== RESP_OKAY || int'(data) != outstanding_total())
    tb_error($sformatf("%s: DESC_IN_USE reads %0d resp %0d while packets of queue %0d wait, %0d outstanding", name,
                       data, resp, q, outstanding_total()));
endtask

// Signals are read just after the edge, so the handshake seen is at the next
// one. A hold that lasts RUN_HOLD_LIMIT cycles without a response is ended.
task automatic run_wait_commit_response(int q, string name, run_hold_t hold, longint unsigned held_from,
                                        inout bit held, output longint unsigned issued,
                                        output longint unsigned response);
  forever begin
    @(posedge clk);
    #1;
    if (s_axil_bvalid && s_axil_bready && wr_issued.size() > 0 && wr_issued[0].action == ACT_QUEUE_COMMIT &&
        wr_issued[0].target == q) begin
      issued = wr_issued[0].issued;
      break;
    end
    if (held && cycle - held_from == RUN_HOLD_LIMIT) begin
      tb_error($sformatf("%s: no write response for the commit of queue %0d within %0d cycles of the %s", name, q,
                         RUN_HOLD_LIMIT, hold == RUN_HELD ? "stall" : "pause"));
      run_hold_end(hold);
      held = 0;
    end
  end
  response = cycle + 1;
  if (s_axil_bresp !== RESP_OKAY) tb_error($sformatf("%s: commit of queue %0d refused", name, q));
endtask

// A second commit while the first waits replaces it, so the generation
// still grows by one and the second contract is the one applied.
task automatic run_commit_case(int q, longint unsigned sustain, string name, run_hold_t hold = RUN_LIVE,
                               int cls = 0, longint unsigned replaced_by = 0);
  int old_gen = present_gen[q];
  int new_gen = (old_gen + 1) & 255;
  longint unsigned issued = 0;
  longint unsigned response = 0;
  longint unsigned held_from = 0;
  longint unsigned applied_read = 0;
  longint unsigned polls = 0;
  longint unsigned read_latency_max = 0;
  int old_after = 0;
  bit new_seen = 0;
  bit held = hold != RUN_LIVE;

  traced[q] = 1;
  trace_log.delete();
  run_gen_queue = q;
  run_gen_old = old_gen;
  run_gen_first_new = 0;
  run_hold_start(q, cls, hold, name);
  held_from = cycle;
  commit_queue(q, sustain, RATE_FASTEST, wire_of(64), cls, 0, 1'b1, 64);

  run_wait_commit_response(q, name, hold, held_from, held, issued, response);
  @(posedge clk);
  if (replaced_by != 0) begin
    longint unsigned second_issued = 0;
    longint unsigned second_response = 0;
    if (held) begin
      logic [31:0] data;
      logic [1:0] resp;
      reg_read(REG_QUEUE_STATUS, data, resp);
      if (resp !== RESP_OKAY || !data[0] || int'(data[15:8]) != old_gen)
        tb_error($sformatf("%s: QUEUE_STATUS of queue %0d reads %08x resp %0d before the second commit, expected pending with generation %0d",
                           name, q, data, resp, old_gen));
    end
    commit_queue(q, replaced_by, RATE_FASTEST, wire_of(64), cls, 0, 1'b1, 64);
    run_wait_commit_response(q, name, hold, held_from, held, second_issued, second_response);
    $display("MEASURE %s second commit answered %0d cycles after its write handshake", name,
             second_response - second_issued);
    @(posedge clk);
  end
  if (held) begin
    run_hold_reads(q, old_gen, name);
    run_hold_end(hold);
  end

  // QUEUE_STATUS polls
  while (applied_read == 0 && cycle < response + 4000) begin
    logic [31:0] data;
    logic [1:0] resp;
    reg_read(REG_QUEUE_STATUS, data, resp);
    polls++;
    if (rd_r_cycle - rd_ar_cycle > read_latency_max) read_latency_max = rd_r_cycle - rd_ar_cycle;
    if (resp !== RESP_OKAY) tb_error($sformatf("%s: QUEUE_STATUS read answered %0d", name, resp));
    else if (data[0]) begin
      if (int'(data[15:8]) != old_gen)
        tb_error($sformatf("%s: QUEUE_STATUS reads pending with generation %0d, the old one is %0d", name,
                           data[15:8], old_gen));
      if (run_gen_first_new != 0 && run_gen_first_new < rd_ar_cycle)
        tb_error($sformatf("%s: QUEUE_STATUS reads pending in cycle %0d, after an entry of generation %0d was presented in cycle %0d",
                           name, rd_ar_cycle, new_gen, run_gen_first_new));
    end else begin
      if (int'(data[15:8]) != new_gen)
        tb_error($sformatf("%s: QUEUE_STATUS reads applied with generation %0d, expected %0d", name, data[15:8],
                           new_gen));
      applied_read = rd_r_cycle;
    end
  end
  if (applied_read == 0)
    tb_error($sformatf("%s: the commit of queue %0d still reads pending %0d cycles after its write response", name,
                       q, cycle - response));
  while (run_gen_first_new == 0 && cycle < response + 4000) @(posedge clk);
  run_settle(q, RUN_WARMUP, 4000, name);
  traced[q] = 0;
  run_gen_queue = -1;

  // departures around the commit
  foreach (trace_log[i]) begin
    if (trace_log[i].gen == old_gen) begin
      if (new_seen)
        tb_error($sformatf("%s: queue %0d departs under generation %0d after generation %0d", name, q, old_gen,
                           new_gen));
      if (trace_log[i].cycle >= response) old_after++;
      if (applied_read != 0 && trace_log[i].cycle >= applied_read)
        tb_error($sformatf("%s: queue %0d departs under generation %0d in cycle %0d, after QUEUE_STATUS read the commit applied",
                           name, q, old_gen, trace_log[i].cycle));
    end else if (trace_log[i].gen == new_gen) new_seen = 1;
    else tb_error($sformatf("%s: queue %0d departs under generation %0d", name, q, trace_log[i].gen));
  end
  if (!new_seen) tb_error($sformatf("%s: no departure of queue %0d under generation %0d", name, q, new_gen));
  if (old_after > RUN_OLD_GEN_LIMIT)
    tb_error($sformatf("%s: %0d packets of queue %0d depart under the old generation after the write response, at most %0d",
                       name, old_after, q, RUN_OLD_GEN_LIMIT));
  if (hold != RUN_LIVE && old_after == 0)
    tb_error($sformatf("%s: no packet of queue %0d departs under the old generation after the write response, although the %s held its picks",
                       name, q, hold == RUN_HELD ? "stall" : "pause"));
  $display("MEASURE %s write response %0d cycles after the write handshake, %0d old-generation departures after it, first new-generation presentation %0d cycles after it",
           name, response - issued, old_after, run_gen_first_new > response ? run_gen_first_new - response : 0);
  $display("MEASURE %s QUEUE_STATUS polls %0d, longest read %0d cycles, applied read %0d cycles after the write response",
           name, polls, read_latency_max, applied_read > response ? applied_read - response : 0);
endtask

task automatic test_run_commit();
  localparam int Q = 6;
  real mbps[4] = '{100000.0, 50000.0, 80000.0, 100000.0};
  bring_up();
  run_fast_queue(Q, 0, 0, 64);
  wait_writes();
  fork
    feed_backlog(Q, 1, 48, 64, cycle + 400000);
  join_none
  run_settle(Q, RUN_WARMUP, 4000, "run_commit");
  run_rate(Q, RUN_WINDOW, interval_for_mbps(mbps[0]), "run_commit_0");
  for (int i = 1; i < 4; i++) begin
    run_commit_case(Q, interval_for_mbps(mbps[i]), $sformatf("run_commit_%0d", i));
    run_rate(Q, RUN_WINDOW, interval_for_mbps(mbps[i]), $sformatf("run_commit_%0d", i));
  end
  end_of_test();
endtask

// RESET IN MID-RUN
// TREADY is random, so commands wait at the port, and the reset comes at a
// random point of the run. The block must come back empty and run again.
task automatic test_run_reset();
  localparam int Q = 7;
  longint unsigned fast = interval_for_mbps(100000.0);
  bring_up();
  for (int round = 0; round < 3; round++) begin
    longint unsigned since;
    run_fast_queue(Q, 0, 0, 32);
    wait_writes();
    feed_stop = 0;
    fork
      feed_backlog(Q, 1, 24, 64, cycle + 100000);
    join_none
    run_settle(Q, RUN_WARMUP, 4000, "run_reset");
    run_rate(Q, RUN_WINDOW, fast, $sformatf("run_reset_%0d", round));

    set_backpressure(70 + 10 * round, 100);
    wait_cycles(20 + int'($urandom_range(60)));
    since = cycle - last_present_cycle[Q];
    $display("INFO run_reset round %0d: reset with %0d descriptors of queue %0d outstanding, %0d cycles after its last presentation",
             round, outstanding[Q], Q, since);
    if (outstanding[Q] < 2)
      tb_error($sformatf("run_reset round %0d: queue %0d was not backlogged at the reset", round, Q));
    feed_stop = 1;
    apply_reset(6, 1);
    set_backpressure(100, 100);
    wait_ready();
    expect_read(REG_DESC_IN_USE, 32'h0, "DESC_IN_USE after a reset in mid-run");
    expect_queue_status(Q, 0, 0, "run_reset");
    drain(2000);
  end

  // the last round runs to the end
  run_fast_queue(Q, 0, 0, 32);
  wait_writes();
  feed_stop = 0;
  fork
    feed_backlog(Q, 1, 24, 64, cycle + 100000);
  join_none
  run_settle(Q, RUN_WARMUP, 4000, "run_reset");
  run_rate(Q, RUN_WINDOW, fast, "run_reset_after");
  end_of_test();
endtask

// RUN WITHOUT A PICK FOR 16 CYCLES
// The fast queue runs in class 1 when eight jumbo frames of class 0 arrive.
// Class 0 keeps the picks for about a thousand cycles, so the run makes no
// pick for far more than 16 cycles and ends, and the queue must come back to
// its rate afterwards.
task automatic test_run_idle();
  localparam int Q = 8;
  localparam int FIRST_JUMBO = 16;
  longint unsigned fast = interval_for_mbps(100000.0);
  longint unsigned stop_at;
  bring_up();
  run_fast_queue(Q, 1, 0, 32);
  for (int j = 0; j < 8; j++) commit_queue(FIRST_JUMBO + j, RATE_FASTEST, RATE_FASTEST, 9236, 0, 0, 1'b1, 4);
  wait_writes();
  stop_at = cycle + 400000;
  fork
    feed_backlog(Q, 1, 24, 64, stop_at);
  join_none
  run_settle(Q, RUN_WARMUP, 4000, "run_idle");
  run_rate(Q, RUN_WINDOW, fast, "run_idle_before");

  for (int round = 0; round < 3; round++) begin
    wait_cycles(int'($urandom_range(40)));
    run_watch(Q);
    for (int j = 0; j < 8; j++) push_desc(FIRST_JUMBO + j, 9216);
    for (int j = 0; j < 8; j++) wait_departures(FIRST_JUMBO + j, longint'(round + 1), 20000, "run_idle");
    begin
      longint unsigned jumbos_done = cycle;
      while (last_present_cycle[Q] < jumbos_done && cycle - jumbos_done < 4000) @(posedge clk);
    end
    $display("MEASURE run_idle_%0d longest gap between presentations of queue %0d: %0d cycles", round, Q,
             run_gap_max);
    if (run_gap_max <= RUN_IDLE_CYCLES)
      tb_error($sformatf("run_idle round %0d: queue %0d was never idle for %0d cycles", round, Q, RUN_IDLE_CYCLES));
    run_settle(Q, RUN_WARMUP, 4000, "run_idle");
    run_rate(Q, RUN_WINDOW, fast, $sformatf("run_idle_after_%0d", round));
  end
  end_of_test();
endtask

// COMMIT AGAINST HELD RUN PACKETS
// TREADY is held low with a command of the running queue presented, so the
// run has picked every packet it can, and the queue is committed. The same
// is done with the queue's class paused, which leaves the run's picked
// packets waiting with their run. The last two cases commit twice under the
// hold.
task automatic test_run_commit_held();
  localparam int Q = 10;
  real mbps[7] = '{100000.0, 50000.0, 100000.0, 80000.0, 100000.0, 50000.0, 80000.0};
  real second_mbps[7] = '{0.0, 0.0, 0.0, 0.0, 0.0, 100000.0, 50000.0};
  run_hold_t holds[7] = '{RUN_LIVE, RUN_HELD, RUN_PAUSED, RUN_HELD, RUN_PAUSED, RUN_HELD, RUN_PAUSED};
  bring_up();
  run_fast_queue(Q, 0, 0, 64);
  wait_writes();
  fork
    feed_backlog(Q, 1, 48, 64, cycle + 800000);
  join_none
  run_settle(Q, RUN_WARMUP, 4000, "run_commit_held");
  run_rate(Q, RUN_WINDOW, interval_for_mbps(mbps[0]), "run_commit_held_0");
  for (int i = 1; i < 7; i++) begin
    string name = $sformatf("run_commit_held_%0d", i);
    real applied = second_mbps[i] != 0.0 ? second_mbps[i] : mbps[i];
    run_commit_case(Q, interval_for_mbps(mbps[i]), name, holds[i], 0,
                    second_mbps[i] != 0.0 ? interval_for_mbps(second_mbps[i]) : 0);
    run_rate(Q, RUN_WINDOW, interval_for_mbps(applied), name);
  end
  end_of_test();
endtask

// RUN ACROSS A GROUP THAT PARKS
// Two fast queues of class 1 share group 2 at 150 Gb/s. The first runs
// alone below the group rate, then the second is loaded, so together they
// ask for 200 Gb/s and the group parks their entries. The group must still
// deliver its rate, both queues must be served, and the first queue must
// come back to its own rate once the second drains. Then four jumbo frames
// of a class 0 queue of the group arrive at once. Their charges put the
// group's projection for class 1 far beyond R, so the running queue's
// entries must park behind them, and no stamp may lie beyond the lookahead.
task automatic test_run_park();
  localparam int Q = 11;
  localparam int PEER = 12;
  localparam int JUMBO = 13;
  localparam int G = 2;
  longint unsigned group_rate = interval_for_mbps(150000.0);
  longint unsigned fast = interval_for_mbps(100000.0);
  longint unsigned peer_stop;
  longint unsigned start;
  longint unsigned queue_before;
  longint unsigned peer_before;
  real share;
  bring_up();
  commit_group(G, group_rate, RATE_FASTEST, wire_of(64), 1'b1);
  run_fast_queue(Q, 1, G, 32);
  run_fast_queue(PEER, 1, G, 32);
  commit_queue(JUMBO, fast, RATE_FASTEST, 4 * wire_of(9216), 0, G, 1'b1, 8);
  wait_writes();
  fork
    feed_backlog(Q, 1, 24, 64, cycle + 600000);
  join_none
  run_settle(Q, RUN_WARMUP, 4000, "run_park");
  run_rate(Q, RUN_WINDOW, fast, "run_park_alone");

  // both queues backlogged
  for (int round = 0; round < 2; round++) begin
    string name = $sformatf("run_park_%0d", round);
    peer_stop = cycle + 30000;
    fork
      feed_backlog(PEER, 1, 24, 64, peer_stop);
    join_none
    wait_departures(PEER, dep_count[PEER] + RUN_WARMUP, 4000, name);
    queue_before = dep_count[Q];
    peer_before = dep_count[PEER];
    park_rate_start(G);
    start = cycle;
    while (park_rate_count[G] < longint'(RUN_WINDOW + 1) && cycle - start < run_window_limit(RUN_WINDOW, group_rate))
      @(posedge clk);
    share = park_rate_share(G, group_rate);
    $display("MEASURE %s group %0d departures %0d over %0d cycles, queue %0d %0d, queue %0d %0d", name, G,
             park_rate_count[G], cycle - start, Q, dep_count[Q] - queue_before, PEER, dep_count[PEER] - peer_before);
    report({name, "_group_rate_share"}, share, "", ">=", 0.99);
    if (dep_count[Q] == queue_before || dep_count[PEER] == peer_before)
      tb_error($sformatf("%s: queue %0d made %0d and queue %0d made %0d departures while both were backlogged in group %0d",
                         name, Q, dep_count[Q] - queue_before, PEER, dep_count[PEER] - peer_before, G));

    while (cycle < peer_stop) @(posedge clk);
    wait_queue_empty(PEER, 20000);
    run_settle(Q, RUN_WARMUP, 4000, name);
    run_rate(Q, RUN_WINDOW, fast, {name, "_after"});
  end

  // jumbo frames of a higher class of the group
  for (int round = 0; round < 2; round++) begin
    string name = $sformatf("run_park_jumbo_%0d", round);
    longint unsigned jumbo_before = dep_count[JUMBO];
    wait_cycles(int'($urandom_range(40)));
    park_lead_on = 1;
    park_lead_max = 0;
    run_watch(Q);
    for (int j = 0; j < 4; j++) push_desc(JUMBO, 9216);
    wait_departures(JUMBO, jumbo_before + 4, 20000, name);
    begin
      longint unsigned jumbos_done = cycle;
      while (last_present_cycle[Q] < jumbos_done && cycle - jumbos_done < 4000) @(posedge clk);
    end
    park_lead_on = 0;
    run_queue = -1;
    $display("MEASURE %s longest gap between presentations of queue %0d: %0d cycles, largest stamp lead %0d ticks",
             name, Q, run_gap_max, park_lead_max);
    run_settle(Q, RUN_WARMUP, 4000, name);
    run_rate(Q, RUN_WINDOW, fast, {name, "_after"});
  end
  end_of_test();
endtask

// GROUP LIMIT
// Waits for the first command presented under the new group generation
task automatic run_group_commit(int g, longint unsigned sustain);
  int old_gen = group_gen_last[g];
  longint unsigned start;
  commit_group(g, sustain, RATE_FASTEST, wire_of(64), 1'b1);
  wait_writes();
  start = cycle;
  while (group_gen_last[g] == old_gen && cycle - start < 20000) @(posedge clk);
  if (group_gen_last[g] == old_gen)
    tb_error($sformatf("run_group: no command of group %0d under a new generation %0d cycles after the commit", g,
                       cycle - start));
  else
    $display("MEASURE run_group commit of group %0d seen at presentation %0d cycles after its write response", g,
             cycle - start);
endtask

// The fast queue is alone in group 1 at 50 Gb/s, so the group binds and the
// queue must deliver 99 % of the group's sustained rate. A group commit to
// 150 Gb/s ends the run, and the queue must then reach its own 100 Gb/s.
task automatic test_run_group();
  localparam int Q = 9;
  localparam int G = 1;
  longint unsigned group_rate = interval_for_mbps(50000.0);
  longint unsigned fast = interval_for_mbps(100000.0);
  bring_up();
  commit_group(G, group_rate, RATE_FASTEST, wire_of(64), 1'b1);
  run_fast_queue(Q, 0, G, 32);
  wait_writes();
  fork
    feed_backlog(Q, 1, 24, 64, cycle + 400000);
  join_none
  run_settle(Q, RUN_WARMUP, 4000, "run_group");
  run_rate(Q, RUN_WINDOW, group_rate, "run_group_limit", 1'b1);

  run_group_commit(G, interval_for_mbps(150000.0));
  run_settle(Q, RUN_WARMUP, 4000, "run_group");
  run_rate(Q, RUN_WINDOW, fast, "run_group_raised");

  run_group_commit(G, group_rate);
  run_settle(Q, RUN_WARMUP, 4000, "run_group");
  run_rate(Q, RUN_WINDOW, group_rate, "run_group_cut", 1'b1);
  end_of_test();
endtask

task automatic run_same_queue_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_run_line_rate": test_run_line_rate();
    "top_run_pause": test_run_pause();
    "top_run_stop": test_run_stop();
    "top_run_commit": test_run_commit();
    "top_run_reset": test_run_reset();
    "top_run_idle": test_run_idle();
    "top_run_group": test_run_group();
    "top_run_commit_held": test_run_commit_held();
    "top_run_park": test_run_park();
    default: run_plan_test(name, found);
  endcase
endtask

// GROUP PARKING TESTS

import "DPI-C" function int cbtm_model_group_status_check(
  int group,
  int unsigned value,
  longint unsigned ar_cycle,
  longint unsigned r_cycle
);
import "DPI-C" function longint unsigned cbtm_model_group_order_checks();
import "DPI-C" function longint unsigned cbtm_model_group_status_checks();

localparam logic [15:0] REG_GROUP_STATUS = 16'h0224;

// No command may be presented with a stamp beyond the lookahead because of
// its group. A stamp above max(wire_free, now, E_q) was raised by E_g, and
// only such a stamp is judged. The stamp of a command picked behind a frame
// whose own stamp was raised can pass the lookahead by the wire alone, so
// those are counted apart.
bit park_lead_on = 0;
longint signed park_lead_max = 0;
longint unsigned park_lead_errors = 0;
longint unsigned park_wire_beyond = 0;

// presentations and departures per group
longint unsigned park_presented_of_group[NG];
bit park_rate_on[NG];
longint unsigned park_rate_first_abs[NG];
longint unsigned park_rate_last_abs[NG];
longint unsigned park_rate_bytes[NG];
longint unsigned park_rate_count[NG];
int park_rate_last_wire[NG];

// Called from the presentation monitor
function automatic void park_presented();
  int g = int'(m_axis_disp_tuser[127:112]);
  logic [47:0] now = 48'(cbtm_model_now(cycle));
  logic [47:0] stamp = m_axis_disp_tdata[127:80];
  logic [47:0] stamp_floor = now;
  longint signed lead = time_diff(stamp, now);
  if (g < NG) park_presented_of_group[g]++;
  if (!park_lead_on) return;
  if (wire_end_valid && time_diff(wire_end, stamp_floor) > 0) stamp_floor = wire_end;
  if (time_diff(m_axis_disp_tuser[47:0], stamp_floor) > 0) stamp_floor = m_axis_disp_tuser[47:0];
  if (lead > park_lead_max) park_lead_max = lead;
  if (lead <= longint'(lookahead_allowed())) return;
  if (time_diff(stamp, stamp_floor) <= 0) begin
    park_wire_beyond++;
    return;
  end
  // Only the first few are printed, so that other errors stay visible.
  park_lead_errors++;
  if (park_lead_errors > 5) tb_errors++;
  else tb_error($sformatf("queue %0d of group %0d presented with a stamp %0d ticks ahead, raised by its group %0d ticks above max(wire_free, now, E_q), beyond the lookahead %0d",
                     int'(m_axis_disp_tdata[63:48]), g, lead, time_diff(stamp, stamp_floor), lookahead_allowed()));
endfunction

// Called from the handshake monitor
function automatic void park_departed(int wire_bytes, logic [47:0] dep_time);
  int g = int'(m_axis_disp_tuser[127:112]);
  longint unsigned t;
  if (g >= NG || !park_rate_on[g]) return;
  t = abs_of(dep_time);
  if (park_rate_count[g] == 0) park_rate_first_abs[g] = t;
  else park_rate_bytes[g] += longint'(park_rate_last_wire[g]);
  park_rate_last_abs[g] = t;
  park_rate_last_wire[g] = wire_bytes;
  park_rate_count[g]++;
endfunction

function automatic void park_reset_counts();
  for (int g = 0; g < NG; g++) begin
    park_presented_of_group[g] = 0;
    park_rate_on[g] = 0;
  end
  park_lead_max = 0;
endfunction

function automatic void park_rate_start(int g);
  park_rate_on[g] = 1;
  park_rate_count[g] = 0;
  park_rate_bytes[g] = 0;
endfunction

// Delivered rate of a group between its first and last departure in the
// window, as a share of its sustained rate. The window must hold enough
// packets that the burst tolerance is small against it.
function automatic real park_rate_share(int g, longint unsigned sustain);
  park_rate_on[g] = 0;
  if (park_rate_count[g] < 2 || park_rate_last_abs[g] == park_rate_first_abs[g]) return 0.0;
  return (real'(park_rate_bytes[g]) / real'(park_rate_last_abs[g] - park_rate_first_abs[g])) /
      (65536.0 / real'(sustain));
endfunction

task automatic read_group_status(int g, output logic [31:0] data, input string what);
  logic [1:0] resp;
  reg_write(REG_GROUP_SELECT, 32'(g));
  reg_read(REG_GROUP_STATUS, data, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: GROUP_STATUS of group %0d answered %0d", what, g, resp));
  else if (cbtm_model_group_status_check(g, data, rd_ar_cycle, rd_r_cycle) == 0)
    tb_error($sformatf("%s: GROUP_STATUS of group %0d reads %08x", what, g, data));
  else $display("INFO %s: GROUP_STATUS of group %0d reads %08x in cycle %0d", what, g, data, rd_r_cycle);
endtask

function automatic void park_summary(string name);
  $display("SUMMARY %s: largest stamp lead %0d ticks, %0d beyond the lookahead by the group, %0d by the wire alone, %0d presentations judged under the group list rule, %0d GROUP_STATUS reads checked",
           name, park_lead_max, park_lead_errors, park_wire_beyond, cbtm_model_group_order_checks(),
           cbtm_model_group_status_checks());
endfunction

// Queues first .. first + count - 1 in group g, one contract for all, classes
// taken in turn from first_class upward
task automatic park_queues(int first, int count, int g, longint unsigned sustain, longint unsigned peak,
                           int unsigned burst, int first_class, int classes, int unsigned limit);
  for (int q = first; q < first + count; q++) begin
    commit_queue(q, sustain, peak, burst, first_class + (q - first) % classes, g, 1'b1, limit);
    while (wr_pending.size() > 32) @(posedge clk);
  end
  wait_writes();
endtask

// Fill queues while picks are stopped, so every queue starts backlogged
task automatic park_fill(int first, int count, int depth, int len_mode);
  @(negedge clk);
  global_stop <= 1'b1;
  for (int d = 0; d < depth; d++)
    for (int q = first; q < first + count; q++) begin
      push_desc(q, pick_len(len_mode));
      while (enq_list.size() > 64) @(posedge clk);
    end
  while (enq_list.size() > 0 || s_axis_enq_tvalid) @(posedge clk);
  @(negedge clk);
  global_stop <= 1'b0;
endtask

// S1: TWO QUEUES OF A 1 MB/S GROUP, THE SECOND PACKET PARKS
// The first packet empties the group, whose E_g then lies 84 * 12,800,000
// ticks (215,040 cycles) ahead. The second packet must wait parked and the
// link must stay busy with the other queues of the class.
task automatic test_park_s1();
  localparam int FIRST = 10;
  localparam int SECOND = 11;
  longint unsigned stop_at, first_dep_cycle, group_eligible_abs;
  int first_queue, waiting_queue;
  bring_up();
  park_reset_counts();
  watchdog_cycles = 300000;
  commit_group(1, RATE_SLOWEST, RATE_SLOWEST, 0, 1'b1);
  setup_queue(FIRST, 200000.0, 200000.0, 0, 0, 1, 4);
  setup_queue(SECOND, 200000.0, 200000.0, 0, 0, 1, 4);
  for (int q = 20; q < 52; q++) setup_queue(q, 10000.0, 200000.0, 20000, 0, 0, 8);
  wait_writes();
  park_lead_on = 1;
  stop_at = cycle + 60000;
  fork
    feed_backlog(20, 32, 6, 2, stop_at);
  join_none
  wait_cycles(5000);

  // both packets in successive enqueue cycles
  push_desc(FIRST, 64);
  push_desc(SECOND, 64);
  while (dep_count[FIRST] + dep_count[SECOND] == 0 && cycle < stop_at) @(posedge clk);
  if (dep_count[FIRST] + dep_count[SECOND] != 1) begin
    tb_error($sformatf("s1: %0d and %0d departures of the group's queues, expected one", dep_count[FIRST],
                       dep_count[SECOND]));
  end
  first_queue = dep_count[FIRST] != 0 ? FIRST : SECOND;
  waiting_queue = first_queue == FIRST ? SECOND : FIRST;
  first_dep_cycle = last_hs_cycle[first_queue];
  group_eligible_abs = abs_of(last_dep_time[first_queue]) + 84 * 12800000;
  $display("INFO s1: queue %0d departed in cycle %0d, E_g is %0d cycles ahead", first_queue, first_dep_cycle,
           (group_eligible_abs - cycle * TICKS_PER_CYCLE) / TICKS_PER_CYCLE);

  // link utilization while the second packet waits
  wait_cycles(200);
  start_measure();
  wait_cycles(40000);
  stop_measure("park_s1", 0, 1);
  if (dep_count[waiting_queue] != 0)
    tb_error($sformatf("s1: queue %0d was presented in cycle %0d, %0d cycles after the first packet, with E_g %0d cycles ahead",
                       waiting_queue, last_present_cycle[waiting_queue], last_present_cycle[waiting_queue] - first_dep_cycle,
                       (longint'(group_eligible_abs) - longint'(last_present_cycle[waiting_queue] * TICKS_PER_CYCLE)) /
                       longint'(TICKS_PER_CYCLE)));

  // the parked packet leaves at E_g
  while (cycle < stop_at) @(posedge clk);
  feed_stop = 1;
  while (dep_count[waiting_queue] == 0 && cycle < first_dep_cycle + 230000) @(posedge clk);
  if (dep_count[waiting_queue] == 0) tb_error("s1: the parked packet never departed");
  else begin
    longint signed early = longint'(group_eligible_abs) - longint'(abs_of(last_dep_time[waiting_queue]));
    $display("INFO s1: queue %0d presented in cycle %0d, %0d cycles after the first packet", waiting_queue,
             last_present_cycle[waiting_queue], last_present_cycle[waiting_queue] - first_dep_cycle);
    if (early > 0) tb_error($sformatf("s1: the second packet departed %0d ticks before E_g", early));
  end
  park_summary("park_s1");
  end_of_test();
  park_lead_on = 0;
endtask

// S3: 512 GROUPS AT 400 MB/S, 16 QUEUES AT 30 MB/S EACH, 64-BYTE FRAMES
task automatic test_park_s3(int run_cycles);
  longint unsigned group_rate = interval_for_mbps(400.0);
  longint unsigned queue_rate = interval_for_mbps(30.0);
  longint unsigned stop_at;
  bring_up();
  park_reset_counts();
  for (int g = 0; g < NG; g++) begin
    commit_group(g, group_rate, RATE_FASTEST, 2 * 84, 1'b1);
    while (wr_pending.size() > 32) @(posedge clk);
  end
  for (int g = 0; g < NG; g++) park_queues(g * 16, 16, g, queue_rate, RATE_FASTEST, 2 * 84, 0, NC, 4);
  park_lead_on = 1;
  park_fill(0, NQ, 2, 0);
  stop_at = cycle + longint'(run_cycles);
  fork
    feed_backlog(0, NQ, 2, 0, stop_at);
  join_none
  wait_cycles(run_cycles / 4);
  start_measure();
  wait_cycles(run_cycles * 3 / 4 - 10);
  stop_measure("park_s3", 1, 1);
  park_summary("park_s3");
  end_of_test();
  park_lead_on = 0;
endtask

// R2: FOUR GROUPS AT 50 GB/S, 64 BACKLOGGED QUEUES OF 4 GB/S EACH
task automatic park_r2_phase(int len_mode, int run_cycles, string name);
  longint unsigned stop_at;
  park_fill(0, 256, 3, len_mode);
  stop_at = cycle + longint'(run_cycles);
  fork
    feed_backlog(0, 256, 3, len_mode, stop_at);
  join_none
  wait_cycles(run_cycles / 4);
  start_measure();
  wait_cycles(run_cycles * 3 / 4 - 10);
  stop_measure(name, 0, 1);
  feed_stop = 1;
  drain(200000);
  feed_stop = 0;
endtask

task automatic test_park_r2(int run_cycles);
  bring_up();
  park_reset_counts();
  for (int g = 1; g <= 4; g++) begin
    commit_group(g, interval_for_mbps(50000.0), RATE_FASTEST, 20000, 1'b1);
    park_queues((g - 1) * 64, 64, g, interval_for_mbps(4000.0), RATE_FASTEST, 20000, 0, NC, 6);
  end
  park_lead_on = 1;
  park_r2_phase(0, run_cycles, "park_r2_64b");
  park_r2_phase(2, run_cycles, "park_r2_mixed");
  park_summary("park_r2");
  end_of_test();
  park_lead_on = 0;
endtask

// S5: A PAUSED HIGH CLASS DOES NOT HOLD BACK THE LOW CLASS OF ITS GROUP
// Group 3 runs at 20 Gb/s with four 10 Gb/s queues in class 0 and four in
// class 2, so both classes park. Inputs 0 and 1 pause class 0.
task automatic test_park_s5();
  localparam int G = 3;
  longint unsigned group_rate = interval_for_mbps(20000.0);
  longint unsigned stop_at;
  longint unsigned high_before, low_before;
  real share;
  bring_up();
  park_reset_counts();
  commit_group(G, group_rate, RATE_FASTEST, 4000, 1'b1);
  park_queues(100, 4, G, interval_for_mbps(10000.0), RATE_FASTEST, 4000, 0, 1, 8);
  park_queues(104, 4, G, interval_for_mbps(10000.0), RATE_FASTEST, 4000, 2, 1, 8);
  park_lead_on = 1;
  stop_at = cycle + 70000;
  fork
    feed_backlog(100, 8, 6, 2, stop_at);
  join_none

  // both classes
  wait_cycles(5000);
  park_rate_start(G);
  wait_cycles(20000);
  share = park_rate_share(G, group_rate);
  report("park_s5_both_classes_group_rate_share", share, "", ">=", 0.99);

  // class 0 paused
  @(negedge clk);
  pfc_pause[0] <= 1'b1;
  pfc_pause[1] <= 1'b1;
  wait_cycles(PAUSE_REACTION + 400);
  high_before = class_departures[0];
  low_before = class_departures[2];
  park_rate_start(G);
  wait_cycles(30000);
  share = park_rate_share(G, group_rate);
  $display("INFO s5: during the pause class 0 departed %0d times and class 2 %0d times",
           class_departures[0] - high_before, class_departures[2] - low_before);
  report("park_s5_paused_group_rate_share", share, "", ">=", 0.99);
  if (class_departures[0] != high_before) tb_error("s5: class 0 departed while paused");
  for (int q = 100; q < 104; q++) if (outstanding[q] == 0) tb_error($sformatf("s5: queue %0d was not backlogged", q));
  @(negedge clk);
  pfc_pause <= '0;
  while (cycle < stop_at) @(posedge clk);
  park_summary("park_s5");
  end_of_test();
  park_lead_on = 0;
endtask

// OVER-RATE GROUP OF 1,000 QUEUES
// Group 5 runs at 20 Gb/s and its 1,000 queues offer 1 Tb/s in all
// classes, so nearly every entry parks and returns.
task automatic test_park_over(int run_cycles);
  localparam int G = 5;
  longint unsigned group_rate = interval_for_mbps(20000.0);
  longint unsigned stop_at;
  longint unsigned checks_before;
  real share;
  bring_up();
  park_reset_counts();
  commit_group(G, group_rate, RATE_FASTEST, 10000, 1'b1);
  park_queues(0, 1000, G, interval_for_mbps(1000.0), RATE_FASTEST, 3000, 0, NC, 4);
  park_lead_on = 1;
  park_fill(0, 1000, 2, 2);
  stop_at = cycle + longint'(run_cycles);
  fork
    feed_backlog(0, 1000, 2, 2, stop_at);
  join_none
  wait_cycles(run_cycles / 4);
  checks_before = cbtm_model_group_order_checks();
  park_rate_start(G);
  wait_cycles(run_cycles * 3 / 4 - 10);
  share = park_rate_share(G, group_rate);
  report("park_over_group_rate_share", share, "", ">=", 0.99);
  if (cbtm_model_group_order_checks() - checks_before < 100)
    tb_error($sformatf("over: only %0d presentations judged under the group list rule",
                       cbtm_model_group_order_checks() - checks_before));
  park_summary("park_over");
  end_of_test();
  park_lead_on = 0;
endtask

// CLASS SHARE OF ONE GROUP
// Group 6 runs at 150 Gb/s with 64 backlogged 3 Gb/s queues of 64-byte
// frames, even queues in class 0 and odd ones in class 1. Class 0 asks for
// 96 Gb/s and its entries keep parking behind older ones of their class, so
// class 1 must get the rest of the group's rate through its own passes.
task automatic test_park_classes();
  localparam int G = 6;
  localparam int WINDOW = 12000;
  localparam real GBPS_PER_BYTE_CYCLE = 2.56;  // 8 bits a byte, 3.125 ns a cycle
  longint unsigned group_rate = interval_for_mbps(150000.0);
  longint unsigned stop_at;
  longint unsigned counted[2];
  real class_gbps[2];
  real share;
  bring_up();
  park_reset_counts();
  commit_group(G, group_rate, RATE_FASTEST, 20000, 1'b1);
  park_queues(0, 64, G, interval_for_mbps(3000.0), RATE_FASTEST, 3000, 0, 2, 16);
  park_lead_on = 1;
  stop_at = cycle + 6000 + WINDOW + 500;
  fork
    feed_backlog(0, 64, 16, 0, stop_at);
  join_none
  wait_cycles(6000);
  for (int c = 0; c < 2; c++) counted[c] = class_departures[c];
  park_rate_start(G);
  wait_cycles(WINDOW);
  share = park_rate_share(G, group_rate);
  for (int c = 0; c < 2; c++)
    class_gbps[c] = real'(class_departures[c] - counted[c]) * 84.0 * GBPS_PER_BYTE_CYCLE / real'(WINDOW);
  $display("INFO park_classes: class 0 %0.3f Gb/s, class 1 %0.3f Gb/s over %0d cycles", class_gbps[0],
           class_gbps[1], WINDOW);
  report("park_classes_group_rate_share", share, "", ">=", 0.99);
  report("park_classes_class0_share", class_gbps[0] / 96.0, "", ">=", 0.99);
  while (cycle < stop_at) @(posedge clk);
  park_summary("park_classes");
  end_of_test();
  park_lead_on = 0;
endtask

// PARKING UNDER PAUSE, STOP, A GROUP COMMIT AND RESET
// Group 2 runs at 5 Gb/s with sixteen 2 Gb/s queues in every class, beside
// sixteen queues of the disabled group 0.
task automatic park_events_setup();
  commit_group(2, interval_for_mbps(5000.0), RATE_FASTEST, 5000, 1'b1);
  park_queues(0, 16, 2, interval_for_mbps(2000.0), RATE_FASTEST, 3000, 0, NC, 8);
  park_queues(16, 16, 0, interval_for_mbps(5000.0), RATE_FASTEST, 20000, 0, NC, 8);
endtask

task automatic test_park_events();
  longint unsigned stop_at, held_cycle, departed_before;
  logic [31:0] status;
  int old_gen;
  bring_up();
  park_reset_counts();
  park_events_setup();
  park_lead_on = 1;

  // pauses and stops while the group parks
  set_backpressure(80, 100);
  stop_at = cycle + 20000;
  fork
    feed_backlog(0, 32, 6, 2, stop_at);
    random_pauses(stop_at, 300, 400, 1'b1);
  join_none
  while (cycle < stop_at) @(posedge clk);
  release_all();

  // a long global stop with entries parked
  stop_at = cycle + 12000;
  fork
    feed_backlog(0, 32, 6, 2, stop_at);
  join_none
  wait_cycles(2000);
  @(negedge clk);
  global_stop <= 1'b1;
  wait_cycles(3000);
  @(negedge clk);
  global_stop <= 1'b0;
  while (cycle < stop_at) @(posedge clk);

  // Group commit while a command of the group is held by TREADY. Only the
  // group's queues are fed, so the first command held is one of them.
  feed_stop = 1;
  drain(100000);
  feed_stop = 0;
  read_group_status(2, status, "events_before_commit");
  old_gen = int'(status[15:8]);
  disp_hold_mode = 1;
  disp_hold_cycles = 1 << 30;
  stop_at = cycle + 20000;
  fork
    feed_backlog(0, 16, 4, 2, stop_at);
  join_none
  while (!m_axis_disp_tvalid) @(posedge clk);
  @(posedge clk);
  held_cycle = cycle;
  departed_before = total_departed;
  if (int'(m_axis_disp_tuser[127:112]) != 2)
    tb_error($sformatf("events: the held command belongs to group %0d", int'(m_axis_disp_tuser[127:112])));
  commit_group(2, interval_for_mbps(8000.0), RATE_FASTEST, 5000, 1'b1);
  wait_writes();
  if (total_departed != departed_before || !m_axis_disp_tvalid || m_axis_disp_tready)
    tb_error("events: the command was not held until the write response of the group commit");
  else $display("INFO events: group commit answered %0d cycles into the hold", cycle - held_cycle);
  read_group_status(2, status, "events_commit_held");
  if (status[0] !== 1'b1 || int'(status[15:8]) != old_gen)
    tb_error($sformatf("events: GROUP_STATUS %08x while the group's command is held, expected pending with generation %0d",
                       status, old_gen));
  if (total_departed != departed_before) tb_error("events: the held command departed during the status read");
  disp_hold_mode = 0;
  wait_cycles(3000);
  if (group_gen_last[2] != ((old_gen + 1) & 255))
    tb_error($sformatf("events: group 2 presented generation %0d after the commit, expected %0d",
                       group_gen_last[2], (old_gen + 1) & 255));
  read_group_status(2, status, "events_commit_applied");
  if (status !== {16'd0, 8'((old_gen + 1) & 255), 8'd0})
    tb_error($sformatf("events: GROUP_STATUS %08x after the commit applied", status));
  while (cycle < stop_at) @(posedge clk);

  // Reset in mid-traffic with entries parked. A write of GROUP_SELECT and a
  // read of GROUP_STATUS are offered in the first cycle after reset.
  stop_at = cycle + 8000;
  fork
    feed_backlog(0, 32, 6, 2, stop_at);
  join_none
  wait_cycles(3000 + $urandom_range(1000));
  feed_stop = 1;
  push_desc(3, 64);
  apply_reset(6, 0);
  park_reset_counts();
  push_write(REG_GROUP_SELECT, 32'd2);
  rd_addr = REG_GROUP_STATUS;
  rd_done = 0;
  rd_busy = 1;
  @(negedge clk);
  rst_n <= 1'b1;
  while (!rd_done) @(posedge clk);
  rd_busy = 0;
  if (rd_resp !== RESP_OKAY || rd_data !== 32'd0)
    tb_error($sformatf("events: GROUP_STATUS read in the first cycle after reset gave %08x resp %0d", rd_data, rd_resp));
  else if (cbtm_model_group_status_check(0, rd_data, rd_ar_cycle, rd_r_cycle) == 0)
    tb_error("events: GROUP_STATUS after reset disagrees with the model");
  wait_writes();
  expect_read(REG_GROUP_SELECT, 32'd2, "GROUP_SELECT written in the first cycle after reset");
  read_group_status(2, status, "events_after_reset");
  feed_stop = 0;
  drain(2000);

  // parking works again
  park_events_setup();
  set_backpressure(80, 100);
  stop_at = cycle + 15000;
  fork
    feed_backlog(0, 32, 6, 2, stop_at);
  join_none
  while (cycle < stop_at) @(posedge clk);
  park_summary("park_events");
  end_of_test();
  park_lead_on = 0;
endtask

task automatic run_park_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_park_s1": test_park_s1();
    "top_park_s3": test_park_s3(32000);
    "top_park_r2": test_park_r2(24000);
    "top_park_s5": test_park_s5();
    "top_park_over": test_park_over(40000);
    "top_park_events": test_park_events();
    "top_park_classes": test_park_classes();
    default: found = 1'b0;
  endcase
endtask

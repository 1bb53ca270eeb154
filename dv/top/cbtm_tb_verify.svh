// GROUP SHARES, RESET HANDSHAKES, COUNTER READS BEHIND A COMMIT AND THE RELEASE LEAD

// ROUND-ROBIN FEED
// One enqueue per cycle, each to the next queue of the list with room below
// depth
int verify_feed_list[$];

task automatic verify_feed(int depth, int len);
  int next = 0;
  while (!feed_stop) begin
    @(negedge clk);
    if (enq_list.size() < 2) begin
      for (int tries = 0; tries < verify_feed_list.size(); tries++) begin
        int q = verify_feed_list[next];
        next = (next + 1) % verify_feed_list.size();
        if (!queue_busy[q] && outstanding[q] + in_list[q] < depth) begin
          push_desc(q, len);
          break;
        end
      end
    end
  end
endtask

task automatic verify_feed_stop();
  feed_stop = 1;
  wait_cycles(3);
  enq_list.delete();
  for (int q = 0; q < NQ; q++) in_list[q] = 0;
endtask

function automatic real gbps(longint unsigned bytes, longint unsigned ticks);
  return 200.0 * 64.0 * real'(bytes) / real'(ticks);
endfunction

// MONITOR
longint unsigned last_b_cycle = 0;
longint unsigned last_aw_cycle = 0;
longint unsigned last_w_cycle = 0;
int b_hold_cycles = 0;  // BREADY raised this many cycles after BVALID, 0 for always high
int b_valid_cycles = 0;
longint unsigned verify_presentations = 0;
longint unsigned verify_handshakes = 0;

// wire bytes per class departing in [window_first, window_last) of absolute
// ticks, of one group or of every group when window_group is negative
bit window_on = 0;
int window_group = -1;
longint unsigned window_first = 0;
longint unsigned window_last = 0;
longint unsigned window_bytes[8];

// reset offers
localparam logic [31:0] RESET_HANDLE = 32'hCAFE_0001;
int reset_ready_high = 0;
bit reset_enq_taken = 0;
bit reset_enq_rejected = 0;
bit reset_enq_dispatched = 0;
int reset_enq_reason = 0;

// Only the response of a queue commit is held.
function automatic bit verify_bready();
  if (b_hold_cycles == 0 || wr_issued.size() == 0 || wr_issued[0].action != ACT_QUEUE_COMMIT) return 1'b1;
  return b_valid_cycles >= b_hold_cycles;
endfunction

// Called in every cycle with rst_n low while reset_takes is set. The master
// takes what the block accepts at a resetting edge as taken.
function automatic void verify_reset_cycle();
  if (s_axis_enq_tready === 1'b1 || s_axil_awready === 1'b1 || s_axil_wready === 1'b1 ||
      s_axil_arready === 1'b1) begin
    reset_ready_high++;
    if (reset_ready_high <= 8)
      tb_error($sformatf("ready high with rst_n low: enqueue %0d, AW %0d, W %0d, AR %0d", s_axis_enq_tready,
                         s_axil_awready, s_axil_wready, s_axil_arready));
  end
  enq_hs = s_axis_enq_tvalid && s_axis_enq_tready;
  if (enq_hs && s_axis_enq_tdata[63:32] == RESET_HANDLE) reset_enq_taken = 1;
  if (s_axil_awvalid && s_axil_awready) aw_done = 1;
  if (s_axil_wvalid && s_axil_wready) w_done = 1;
  if (s_axil_arvalid && s_axil_arready) ar_done = 1;
endfunction

function automatic void verify_cycle();
  if (s_axil_bvalid && s_axil_bready) begin
    last_b_cycle = cycle;
    b_valid_cycles = 0;
  end else if (s_axil_bvalid) b_valid_cycles++;
  if (s_axil_awvalid && s_axil_awready) last_aw_cycle = cycle;
  if (s_axil_wvalid && s_axil_wready) last_w_cycle = cycle;
  if (m_axis_rej_tvalid && m_axis_rej_tready && m_axis_rej_tdata[63:32] == RESET_HANDLE) begin
    reset_enq_rejected = 1;
    reset_enq_reason = int'(m_axis_rej_tdata[23:16]);
  end
  if (m_axis_disp_tvalid && m_axis_disp_tready && m_axis_disp_tdata[31:0] == RESET_HANDLE) reset_enq_dispatched = 1;
  lone_enqueued();
  spike_cycle();
endfunction

function automatic void verify_presented();
  verify_presentations++;
  lead_presented();
  spike_presented();
  lone_presented();
endfunction

function automatic void verify_departed(int wire_bytes, logic [47:0] dep_time);
  longint unsigned t = abs_of(dep_time);
  verify_handshakes++;
  if (window_on && t >= window_first && t < window_last &&
      (window_group < 0 || int'(m_axis_disp_tuser[127:112]) == window_group))
    window_bytes[m_axis_disp_tdata[67:64]] += longint'(wire_bytes);
  lone_departed();
endfunction

// Departures by class over cycles of departure time, from lead cycles after
// the next cycle on. A command is handshaken up to its stamp lead before it
// departs, so a window that opens at once misses the departures of its first
// cycles that were handshaken before it.
task automatic class_window(int cycles, int lead = 0);
  for (int c = 0; c < 8; c++) window_bytes[c] = 0;
  window_first = (cycle + 1 + longint'(lead)) * TICKS_PER_CYCLE;
  window_last = window_first + longint'(cycles) * TICKS_PER_CYCLE;
  window_on = 1;
  wait_cycles(lead + cycles + 2);
  window_on = 0;
endtask

// LOWER CLASS OF AN ENABLED GROUP
// Group 7 at 150 Gb/s holds 64 queues of 3 Gb/s, even ones in class 0 and odd
// ones in class 1. Class 0 is capped by its queues' contracts, 96 Gb/s plus
// what their burst tolerance allows, and class 1 is owed what the group's
// rate leaves over from the class 0 rate measured in the same window. The
// group counts as work-conserving at the 99.5 % of the link utilization
// target, and class 1 may fall short of its remainder by the same 0.5 % of
// the group's rate.
localparam int SHARE_GROUP = 7;
localparam int SHARE_FIRST = 64;
localparam int SHARE_QUEUES = 64;
localparam real SHARE_GROUP_GBPS = 150.0;
localparam real SHARE_QUEUE_GBPS = 3.0;
localparam real SHARE_TARGET = 0.995;

task automatic test_group_class_share();
  real class0, class1, class0_cap;
  bring_up();
  commit_group(SHARE_GROUP, interval_for_mbps(SHARE_GROUP_GBPS * 1000.0), RATE_FASTEST, 20000, 1'b1);
  park_queues(SHARE_FIRST, SHARE_QUEUES, SHARE_GROUP, interval_for_mbps(SHARE_QUEUE_GBPS * 1000.0), RATE_FASTEST,
              3000, 0, 2, 16);
  park_lead_on = 1;
  verify_feed_list.delete();
  for (int q = SHARE_FIRST; q < SHARE_FIRST + SHARE_QUEUES; q++) verify_feed_list.push_back(q);
  feed_stop = 0;
  fork
    verify_feed(16, 64);
  join_none
  wait_cycles(6000);
  class_window(12000);
  class0 = gbps(window_bytes[0], window_last - window_first);
  class1 = gbps(window_bytes[1], window_last - window_first);
  class0_cap = SHARE_QUEUE_GBPS * real'(SHARE_QUEUES / 2);
  $display("MEASURE group_class_share class 0 %0.3f Gb/s, class 1 %0.3f Gb/s, group %0.3f Gb/s of %0.1f over 12,000 cycles",
           class0, class1, class0 + class1, SHARE_GROUP_GBPS);
  report("group_class_share_group_rate", class0 + class1, "Gb/s", ">=", SHARE_TARGET * SHARE_GROUP_GBPS);
  report("group_class_share_class0_rate", class0, "Gb/s", ">=", SHARE_TARGET * class0_cap);
  report("group_class_share_class1_rate", class1, "Gb/s", ">=",
         SHARE_GROUP_GBPS - class0 - (1.0 - SHARE_TARGET) * SHARE_GROUP_GBPS);
  park_summary("group_class_share");
  end_of_test();
  park_lead_on = 0;
endtask

// ENABLED GROUPS OF 64-BYTE FRAMES AT THE LINK RATE
// Groups first_group onward, each with its queues in a block of queue_stride
// from first_queue, classes 0 to classes - 1 in turn
task automatic group_link_case(string name, int first_group, int groups, longint unsigned group_sustain,
                               longint unsigned group_peak, int unsigned group_burst, int first_queue,
                               int queue_stride, int queues, real queue_mbps, int unsigned queue_burst,
                               int classes);
  bring_up();
  park_reset_counts();
  verify_feed_list.delete();
  for (int g = 0; g < groups; g++) begin
    int first = first_queue + g * queue_stride;
    commit_group(first_group + g, group_sustain, group_peak, group_burst, 1'b1);
    park_queues(first, queues, first_group + g, interval_for_mbps(queue_mbps), RATE_FASTEST, queue_burst, 0,
                classes, 16);
    for (int q = first; q < first + queues; q++) verify_feed_list.push_back(q);
  end
  park_lead_on = 1;
  feed_stop = 0;
  fork
    verify_feed(16, 64);
  join_none
  wait_cycles(5000);
  start_measure();
  wait_cycles(15000);
  stop_measure(name, 0, 1);
  park_summary(name);
  end_of_test();
  park_lead_on = 0;
endtask

// OVER-RATE GROUP OF TWO CLASSES
// One group of 64-byte frames whose queues are in classes 0 and 1 in turn,
// each class alone asking for more than the group's rate. The group must
// deliver 99.5 % of its rate, the link utilization target applied to the
// group, in the wire bytes that depart over 10,000 cycles after 4,000 cycles
// of warm-up.
localparam int GROUP_RATE_WARM_UP = 4000;
localparam int GROUP_RATE_CYCLES = 10000;
localparam int GROUP_RATE_LEAD = 200;  // cycles, beyond the lookahead, release lead and a jumbo frame
localparam real GROUP_RATE_TARGET = 99.5;  // percent of the group's sustained rate

task automatic group_rate_case(string name, int g, longint unsigned group_sustain, int unsigned group_burst,
                               int first_queue, int queues, real queue_mbps);
  real share, class0, class1, commands;
  longint unsigned ticks;
  bring_up();
  park_reset_counts();
  commit_group(g, group_sustain, RATE_FASTEST, group_burst, 1'b1);
  park_queues(first_queue, queues, g, interval_for_mbps(queue_mbps), RATE_FASTEST, 3000, 0, 2, 16);
  verify_feed_list.delete();
  for (int q = first_queue; q < first_queue + queues; q++) verify_feed_list.push_back(q);
  park_lead_on = 1;
  feed_stop = 0;
  fork
    verify_feed(16, 64);
  join_none
  wait_cycles(GROUP_RATE_WARM_UP - GROUP_RATE_LEAD);

  // group window
  window_group = g;
  start_measure();
  class_window(GROUP_RATE_CYCLES, GROUP_RATE_LEAD);
  stop_measure(name, 0, 0);
  window_group = -1;

  // share of the group's rate
  ticks = window_last - window_first;
  class0 = gbps(window_bytes[0], ticks);
  class1 = gbps(window_bytes[1], ticks);
  share = 100.0 * (real'(window_bytes[0] + window_bytes[1]) / real'(ticks)) / (65536.0 / real'(group_sustain));
  commands = real'(window_bytes[0] + window_bytes[1]) / real'(wire_of(64)) / real'(GROUP_RATE_CYCLES);
  $display("MEASURE %s group %0d class 0 %0.3f Gb/s, class 1 %0.3f Gb/s, group %0.3f Gb/s, %0.4f commands per cycle over %0d cycles",
           name, g, class0, class1, class0 + class1, commands, GROUP_RATE_CYCLES);
  report({name, "_group_rate"}, share, "%", ">=", GROUP_RATE_TARGET);
  park_summary(name);
  end_of_test();
  park_lead_on = 0;
endtask

// RESET WITH REQUESTS OFFERED
// With the block ready and queue 3 configured, rst_n goes low in the cycle
// in which a STATUS read, an OVERHEAD write and an enqueue are offered. No
// port may take them while rst_n is low, and after the sweep the read reads
// READY, the write applies and the enqueue meets a disabled queue (reason 2).
task automatic reset_offer_round(int low_cycles);
  int waited = 0;
  bit written;
  string what = $sformatf("reset_readies %0d-cycle reset", low_cycles);
  setup_queue(3, 10000.0, 200000.0, 20000, 0);
  wait_writes();
  wait_cycles(40);
  if (outstanding_total() != 0 || enq_list.size() != 0 || s_axis_enq_tvalid)
    tb_error($sformatf("%s: streams not idle before the reset", what));
  reset_ready_high = 0;
  reset_enq_taken = 0;
  reset_enq_rejected = 0;
  reset_enq_dispatched = 0;
  reset_takes = 1;

  // offers and rst_n low together
  @(posedge clk);
  handle_next = RESET_HANDLE;
  push_desc(3, 64);
  push_write(REG_OVERHEAD, 32'd5);
  rd_addr = REG_STATUS;
  rd_done = 0;
  rd_busy = 1;
  @(negedge clk);
  rst_n <= 1'b0;
  repeat (low_cycles) @(negedge clk);
  reset_bench();
  rst_n <= 1'b1;

  // answers after the sweep
  while ((!rd_done || wr_pending.size() > 0 || wr_issued.size() > 0 || !(reset_enq_rejected || reset_enq_dispatched)) &&
         waited < NQ + 2000) begin
    @(posedge clk);
    waited++;
  end
  reset_takes = 0;
  rd_busy = 0;
  $display("MEASURE reset_readies_%0d_cycles readies high with rst_n low %0d, taken at the resetting edge: enqueue %0d; STATUS read %0s, OVERHEAD write %0s, enqueue %0s",
           low_cycles, reset_ready_high, reset_enq_taken, rd_done ? $sformatf("%08x", rd_data) : "not answered",
           wr_pending.size() + wr_issued.size() == 0 ? "answered" : "not answered",
           reset_enq_rejected ? $sformatf("rejected with reason %0d", reset_enq_reason) :
           reset_enq_dispatched ? "dispatched" : "not answered");
  if (!rd_done) tb_error($sformatf("%s: STATUS read never answered", what));
  else if (rd_resp !== RESP_OKAY || rd_data[0] !== 1'b1)
    tb_error($sformatf("%s: STATUS read gave %08x resp %0d", what, rd_data, rd_resp));
  if (wr_pending.size() + wr_issued.size() != 0) tb_error($sformatf("%s: OVERHEAD write never answered", what));
  if (!reset_enq_rejected && !reset_enq_dispatched) tb_error($sformatf("%s: enqueue never answered", what));
  else if (!reset_enq_rejected || reset_enq_reason != 2)
    tb_error($sformatf("%s: the enqueue to queue 3, disabled by the reset, was not rejected with reason 2", what));

  // A master that saw its request taken at the edge gives up on it.
  written = wr_pending.size() + wr_issued.size() == 0;
  wr_pending.delete();
  wr_issued.delete();
  aw_done = 0;
  w_done = 0;
  ar_done = 0;
  if (written) expect_read(REG_OVERHEAD, 32'd5, $sformatf("%s: OVERHEAD written during the reset", what));
  reg_write(REG_OVERHEAD, 32'd0);
endtask

task automatic test_reset_readies();
  bring_up();
  reset_offer_round(4);
  reset_offer_round(1);
  end_of_test();
endtask

// COUNTER READ BEHIND A QUEUE COMMIT
// The commit's AW and W are offered together, a counter read is offered 0 to
// 5 cycles after their handshake, and BREADY rises 1 to 30 cycles after
// BVALID. The access monitor checks the 16-cycle bound from the later of the
// read's address handshake and the first BVALID cycle, and the model the
// value.
localparam int BEHIND_QUEUE = 5;
localparam int BEHIND_OTHER = 6;

int behind_reached = 0;
int behind_paired = 0;

task automatic behind_commit_case(int index);
  int offset = index % 6;
  int holds[4] = '{1, 3, 12, 30};
  int hold = holds[index / 6];
  int which = index % 2 == 0 ? COUNT_LATE : COUNT_BYTES;
  int q = index % 3 == 0 ? BEHIND_OTHER : BEHIND_QUEUE;
  longint unsigned start, value, ar_cycle, r_cycle;
  logic [31:0] high;
  logic [1:0] resp_high;
  string what = $sformatf("counter_behind_commit case %0d", index);

  b_hold_cycles = hold;
  commit_queue(q, interval_for_mbps(20000.0), RATE_FASTEST, 20000, q % NC, 0, 1'b1, 8);
  start = cycle;
  do @(negedge clk); while (wr_pending.size() > 0 && cycle - start < ACCESS_GIVE_UP);
  if (wr_pending.size() > 0) begin
    tb_error($sformatf("%s: commit write not taken", what));
    finish_test(1);
  end
  if (last_aw_cycle == last_w_cycle && last_w_cycle == cycle) behind_paired++;
  repeat (offset) @(negedge clk);

  // read while the response waits
  start = cycle;
  rd_addr = which == COUNT_LATE ? REG_COUNTER_LATE : REG_COUNTER_BYTES_LO;
  rd_done = 0;
  rd_busy = 1;
  while (!rd_done && cycle - start < ACCESS_GIVE_UP) @(posedge clk);
  if (!rd_done) begin
    tb_error($sformatf("%s: read of %04x not answered within %0d cycles", what, rd_addr, ACCESS_GIVE_UP));
    finish_test(1);
  end
  rd_busy = 0;
  ar_cycle = rd_ar_cycle;
  r_cycle = rd_r_cycle;
  value = {32'd0, rd_data};
  bounded_writes(what);
  b_hold_cycles = 0;
  if (ar_cycle < last_b_cycle) behind_reached++;
  if (rd_resp !== RESP_OKAY) tb_error($sformatf("%s: read of %04x answered %0d", what, rd_addr, rd_resp));
  if (which == COUNT_BYTES) begin
    bounded_read(REG_COUNTER_BYTES_HI, high, resp_high, what);
    value = {high, value[31:0]};
    if (resp_high !== RESP_OKAY) tb_error($sformatf("%s: COUNTER_BYTES_HI answered %0d", what, resp_high));
  end
  if (cbtm_model_counter_check(BEHIND_QUEUE, which, value, ar_cycle, r_cycle) == 0) begin
    counter_mismatches++;
    tb_error($sformatf("%s: %s counter of queue %0d reads %0d, outside the model's interval for a read in cycles %0d to %0d",
                       what, counter_name(which), BEHIND_QUEUE, value, ar_cycle, r_cycle));
  end
  wait_cycles(2 + $urandom_range(6));
endtask

task automatic test_counter_behind_commit();
  bring_up();
  for (int q = 0; q < 8; q++) setup_queue(q, 20000.0, 200000.0, 20000, q % NC, 0, 8);
  wait_writes();
  feed_stop = 0;
  fork
    feed_backlog(0, 8, 6, 64, cycle + 20000);
  join_none
  wait_cycles(600);
  reg_write(REG_COUNTER_SELECT, 32'(BEHIND_QUEUE));
  access_reset();
  access_watch = 1;
  for (int i = 0; i < 24; i++) behind_commit_case(i);
  access_watch = 0;
  $display("MEASURE counter_behind_commit cases 24, AW and W in one cycle %0d, read address taken before the commit's write response %0d",
           behind_paired, behind_reached);
  if (behind_paired == 0) tb_error("counter_behind_commit: no commit had its AW and W taken in one cycle");
  if (behind_reached == 0) tb_error("counter_behind_commit: no read address was taken while a commit response waited");
  access_summary("counter_behind_commit");
  end_of_test();
endtask

// RESET CLOSE TO A PICK
// 32 queues of 64-byte frames keep a pick in every cycle. Four of them, of
// 2 Gb/s, are in an enabled group of 20 Gb/s, so their picks look up a group
// that never limits them. rst_n goes low for 1 to 4 cycles, from 1
// to 4 cycles after the first TVALID cycle of a command. After each reset the
// block is configured again and must carry traffic.
localparam int NEAR_QUEUES = 32;
localparam int NEAR_GROUP = 1;
localparam int NEAR_GROUP_QUEUES = 4;
localparam int NEAR_RESUME_CYCLES = 600;
localparam int NEAR_RESUME_MIN = 400;  // handshakes, against about 558 at the link rate

task automatic near_pick_setup();
  commit_group(NEAR_GROUP, interval_for_mbps(20000.0), RATE_FASTEST, 20000, 1'b1);
  for (int q = 0; q < NEAR_QUEUES; q++) begin
    if (q < NEAR_QUEUES - NEAR_GROUP_QUEUES) setup_queue(q, 20000.0, 200000.0, 3000, q % NC, 0, 8);
    else setup_queue(q, 2000.0, 200000.0, 3000, q % NC, NEAR_GROUP, 8);
    while (wr_pending.size() > 32) @(posedge clk);
  end
  wait_writes();
endtask

task automatic near_pick_traffic(string what);
  longint unsigned handshakes_before;
  feed_stop = 0;
  fork
    verify_feed(8, 64);
  join_none
  wait_cycles(100);
  handshakes_before = verify_handshakes;
  wait_cycles(NEAR_RESUME_CYCLES);
  if (verify_handshakes - handshakes_before < NEAR_RESUME_MIN)
    tb_error($sformatf("%s: %0d handshakes in %0d cycles, expected %0d or more", what, verify_handshakes - handshakes_before,
                       NEAR_RESUME_CYCLES, NEAR_RESUME_MIN));
endtask

task automatic test_reset_near_pick();
  int resets = 0;
  verify_feed_list.delete();
  for (int q = 0; q < NEAR_QUEUES; q++) verify_feed_list.push_back(q);
  bring_up();
  near_pick_setup();
  near_pick_traffic("reset_near_pick before the first reset");
  for (int low = 1; low <= 4; low++)
    for (int offset = 0; offset < 4; offset++) begin
      string what = $sformatf("reset_near_pick low %0d offset %0d", low, offset);
      verify_feed_stop();
      do @(negedge clk); while (!(m_axis_disp_tvalid && present_cycle == cycle));
      repeat (offset) @(negedge clk);
      rst_n <= 1'b0;
      repeat (low) @(negedge clk);
      reset_bench();
      wr_pending.delete();
      rst_n <= 1'b1;
      resets++;
      wait_ready();
      near_pick_setup();
      near_pick_traffic(what);
    end
  $display("MEASURE reset_near_pick resets %0d, each followed by %0d cycles of traffic", resets, NEAR_RESUME_CYCLES);
  end_of_test();
endtask

// RELEASE LEAD LOWERED WITH ENTRIES IN THE WHEEL
// With LOOKAHEAD at 2,000,000, RELEASE_LEAD is written from 1,000,000 to
// 100,000 while entries of 24 queues of 0.5 to 5 Gb/s wait in the wheel, and
// back up, three times. The new lead is in force four cycles after the
// write response. An entry is judged at its presentation when it cannot have
// left the wheel under the old lead before then: its E lay more than the old
// lead ahead of now in that cycle, or its queue's previous packet departed
// after it, so the entry was formed under the new lead. The wheel releases an
// entry only once its E is below the largest now + R reached so far, so after
// a lowering such an entry may be presented up to the old horizon ahead of
// its E, and no more than the new lead once now + R has passed that horizon.
localparam int LEAD_QUEUES = 24;
localparam longint unsigned LEAD_HIGH = 1000000;
localparam longint unsigned LEAD_LOW = 100000;
localparam longint unsigned LEAD_LOOKAHEAD = 2000000;
localparam int GLOBAL_WRITE_DELAY = 4;  // cycles after the write response

bit lead_on = 0;
longint unsigned lead_new = 0;
longint unsigned lead_old = 0;
longint unsigned lead_change_cycle = 0;
longint unsigned lead_judged = 0;
longint unsigned lead_exempt = 0;
longint unsigned lead_errors = 0;
longint signed lead_largest = 0;

function automatic void lead_presented();
  int q = int'(m_axis_disp_tdata[63:48]);
  logic [47:0] eligible = m_axis_disp_tuser[47:0];
  longint signed ahead = time_diff(eligible, 48'(cbtm_model_now(cycle)));
  bit judged;
  longint signed allowed;
  longint signed horizon_left;
  if (!lead_on || q >= NQ) return;
  judged = (dep_count[q] > 0 && last_hs_cycle[q] > lead_change_cycle) ||
      time_diff(eligible, 48'(cbtm_model_now(lead_change_cycle))) > longint'(lead_old);
  if (!judged) begin
    lead_exempt++;
    return;
  end
  lead_judged++;
  allowed = longint'(lead_new);
  if (lead_old > lead_new) begin
    horizon_left = longint'(lead_old);
    if (cycle > lead_change_cycle)
      horizon_left -= longint'(cycle - lead_change_cycle) * longint'(TICKS_PER_CYCLE);
    if (horizon_left > allowed) allowed = horizon_left;
  end
  if (ahead > lead_largest) lead_largest = ahead;
  if (ahead > allowed) begin
    lead_errors++;
    if (lead_errors <= 5)
      tb_error($sformatf("queue %0d presented with E %0d ticks ahead of now, allowed %0d: release lead %0d in force since cycle %0d after %0d",
                         q, ahead, allowed, lead_new, lead_change_cycle, lead_old));
    else tb_errors++;
  end
endfunction

task automatic lead_write(longint unsigned value);
  reg_write(REG_RELEASE_LEAD, 32'(value));
  lead_old = lead_on ? lead_new : value;
  lead_new = value;
  lead_change_cycle = last_b_cycle + GLOBAL_WRITE_DELAY;
  lead_on = 1;
  lead_largest = 0;
endtask

task automatic test_release_lead_lowered();
  bring_up();
  reg_write(REG_LOOKAHEAD, 32'(LEAD_LOOKAHEAD));
  lead_write(LEAD_HIGH);
  verify_feed_list.delete();
  for (int q = 0; q < LEAD_QUEUES; q++) begin
    real mbps = 500.0 * (10.0 ** (real'(q) / real'(LEAD_QUEUES - 1)));
    setup_queue(q, mbps, 200000.0, 0, q % NC, 0, 8);
    verify_feed_list.push_back(q);
  end
  wait_writes();
  feed_stop = 0;
  fork
    verify_feed(4, 64);
  join_none
  wait_cycles(3000);
  for (int round = 0; round < 3; round++) begin
    wait_cycles($urandom_range(400));
    lead_write(LEAD_LOW);
    wait_cycles(2500);
    $display("MEASURE release_lead_round_%0d largest E ahead of now %0d ticks under the lead of %0d, %0d presentations judged and %0d exempt so far",
             round, lead_largest, LEAD_LOW, lead_judged, lead_exempt);
    lead_write(LEAD_HIGH);
    wait_cycles(1500);
  end
  lead_on = 0;
  $display("MEASURE release_lead_lowered judged %0d, exempt %0d, presented beyond the release rule %0d",
           lead_judged, lead_exempt, lead_errors);
  if (lead_judged < 1000) tb_error($sformatf("release_lead: only %0d presentations judged", lead_judged));
  end_of_test();
endtask

// RELEASE LEAD RAISED AND LOWERED AGAIN
// With LOOKAHEAD at 4,000,000, queues 6100 to 6115 send 64-byte frames at 0.5
// to 2 Gb/s, so their entries wait 0.5 to 2.2 million ticks ahead in wheel
// level 0, and queues 6116 to 6119 send 1,500-byte frames at 100 Mb/s, whose
// entries wait about 195 million ticks ahead in level 1. RELEASE_LEAD is
// raised to 600,000 to 3,000,000 and lowered to 200,000 or less 0 to 12
// cycles after the raise's write response, so that it often falls while the
// wheel still releases what the raise made due.
//
// The largest now + R since reset is tracked with R taken high: a raise
// counts from its write request, and a lowering only from four cycles after
// its write response. Every presented E must lie at or below it, and the end
// of the wire may pass it by no more than Λ plus the wire time of a
// 1,500-byte frame.
localparam int SPIKE_FIRST = 6100;
localparam int SPIKE_FAST = 16;
localparam int SPIKE_SLOW = 4;
localparam int SPIKE_DEPTH = 3;
localparam int SPIKE_ROUNDS = 40;
localparam longint unsigned SPIKE_LOOKAHEAD = 4000000;
localparam longint unsigned SPIKE_WIRE_MAX = 64 * (1500 + 20);
localparam longint unsigned SPIKE_LEAD_RESET = 160000;

bit spike_on = 0;
longint unsigned spike_lead = 0;  // R in force, taken high
longint unsigned spike_horizon = 0;  // largest now + R since reset, absolute ticks
longint unsigned spike_judged = 0;
longint unsigned spike_beyond_lead = 0;  // E beyond now + R, allowed only by an earlier horizon
longint unsigned spike_errors = 0;
longint signed spike_wire_worst = 0;

function automatic void spike_cycle();
  longint unsigned horizon = cycle * TICKS_PER_CYCLE + spike_lead;
  if (spike_on && horizon > spike_horizon) spike_horizon = horizon;
endfunction

function automatic void spike_presented();
  int q = int'(m_axis_disp_tdata[63:48]);
  longint unsigned eligible = abs_of(m_axis_disp_tuser[47:0]);
  longint unsigned start = abs_of(m_axis_disp_tdata[127:80]);
  longint unsigned wire_end;
  longint signed beyond;
  if (!spike_on) return;
  if (start < cycle * TICKS_PER_CYCLE) start = cycle * TICKS_PER_CYCLE;
  wire_end = start + 64 * longint'(wire_of(int'(m_axis_disp_tdata[47:32])));
  beyond = longint'(wire_end) - longint'(spike_horizon);
  if (beyond > spike_wire_worst) spike_wire_worst = beyond;
  spike_judged++;
  if (eligible > cycle * TICKS_PER_CYCLE + spike_lead) spike_beyond_lead++;
  if (eligible > spike_horizon || beyond > longint'(SPIKE_LOOKAHEAD + SPIKE_WIRE_MAX)) begin
    spike_errors++;
    if (spike_errors <= 5)
      tb_error($sformatf("queue %0d presented with E %0d and wire end %0d ticks ahead of now, largest now + lead %0d ahead",
                         q, longint'(eligible) - longint'(cycle * TICKS_PER_CYCLE),
                         longint'(wire_end) - longint'(cycle * TICKS_PER_CYCLE),
                         longint'(spike_horizon) - longint'(cycle * TICKS_PER_CYCLE)));
    else tb_errors++;
  end
endfunction

task automatic spike_feed();
  int next = 0;
  while (!feed_stop) begin
    @(negedge clk);
    if (enq_list.size() < 2) begin
      for (int tries = 0; tries < SPIKE_FAST + SPIKE_SLOW; tries++) begin
        int q = SPIKE_FIRST + next;
        next = (next + 1) % (SPIKE_FAST + SPIKE_SLOW);
        if (!queue_busy[q] && outstanding[q] + in_list[q] < SPIKE_DEPTH) begin
          push_desc(q, (q < SPIKE_FIRST + SPIKE_FAST) ? 64 : 1500);
          break;
        end
      end
    end
  end
endtask

task automatic spike_write(longint unsigned value);
  if (value > spike_lead) spike_lead = value;
  reg_write(REG_RELEASE_LEAD, 32'(value));
  if (value < spike_lead) begin
    while (cycle <= last_b_cycle + GLOBAL_WRITE_DELAY) @(posedge clk);
    spike_lead = value;
  end
endtask

task automatic test_release_lead_spike();
  bring_up();
  spike_lead = longint'(SPIKE_LEAD_RESET);
  spike_horizon = 0;
  spike_on = 1;
  set_backpressure(100, 100);
  reg_write(REG_OVERHEAD, 32'd0);
  reg_write(REG_LOOKAHEAD, 32'(SPIKE_LOOKAHEAD));
  for (int i = 0; i < SPIKE_FAST; i++) begin
    real mbps = 500.0 * (4.0 ** (real'(i) / real'(SPIKE_FAST - 1)));
    setup_queue(SPIKE_FIRST + i, mbps, 200000.0, 0, i % NC, 0, 4);
  end
  for (int i = 0; i < SPIKE_SLOW; i++) setup_queue(SPIKE_FIRST + SPIKE_FAST + i, 100.0, 200000.0, 0, i % NC, 0, 4);
  wait_writes();
  feed_stop = 0;
  fork
    spike_feed();
  join_none
  wait_cycles(3000);
  for (int round = 0; round < SPIKE_ROUNDS; round++) begin
    wait_cycles($urandom_range(400, 20));
    spike_write(longint'($urandom_range(3000000, 600000)));
    wait_cycles($urandom_range(12));
    spike_write(longint'($urandom_range(200000)));
  end
  spike_write(longint'(SPIKE_LEAD_RESET));
  $display("MEASURE release_lead_spike rounds %0d, presentations judged %0d, %0d of them with E beyond now + lead, wire end beyond the largest now + lead by up to %0d ticks, beyond the rule %0d",
           SPIKE_ROUNDS, spike_judged, spike_beyond_lead, spike_wire_worst, spike_errors);
  if (spike_judged < 500) tb_error($sformatf("release_lead_spike: only %0d presentations judged", spike_judged));
  end_of_test();
  spike_on = 0;
endtask

// LONE QUEUE TURNAROUND
// A sample runs from the handshake of packet k to the first TVALID cycle of
// packet k + 1, and is taken when packet k + 1 was enqueued two or more
// cycles before that handshake.
int lone_queue = -1;
longint unsigned lone_enq_cycles[$];
bit lone_armed = 0;
longint unsigned lone_hs_cycle = 0;
int lone_samples[$];

function automatic void lone_enqueued();
  if (lone_queue >= 0 && enq_hs && int'(s_axis_enq_tdata[15:0]) == lone_queue) lone_enq_cycles.push_back(cycle);
endfunction

function automatic void lone_departed();
  if (lone_queue < 0 || int'(m_axis_disp_tdata[63:48]) != lone_queue) return;
  if (lone_enq_cycles.size() > 0) void'(lone_enq_cycles.pop_front());
  lone_armed = lone_enq_cycles.size() > 0 && lone_enq_cycles[0] + 2 <= cycle;
  lone_hs_cycle = cycle;
endfunction

function automatic void lone_presented();
  if (lone_queue < 0 || int'(m_axis_disp_tdata[63:48]) != lone_queue) return;
  if (lone_armed) lone_samples.push_back(int'(cycle - lone_hs_cycle));
  lone_armed = 0;
endfunction

task automatic lone_turnaround(int q, int cls, int run_cycles);
  setup_queue(q, 200000.0, 200000.0, 20000, cls);
  wait_writes();
  lone_enq_cycles.delete();
  lone_armed = 0;
  lone_queue = q;
  fork
    feed_backlog(q, 1, 8, 64, cycle + longint'(run_cycles));
  join_none
  wait_cycles(run_cycles);
  feed_stop = 1;
  drain(20000);
  feed_stop = 0;
  lone_queue = -1;
endtask

task automatic run_verify_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_group_class_share": test_group_class_share();
    "top_group_util_4x50g_peak50":
    group_link_case("group_util_4x50g_peak50", 100, 4, 64'd256 << 16, 64'd256 << 16, 10000, 300, 32, 8, 12000.0,
                    5000, 2);
    "top_group_util_4x50g_peak200":
    group_link_case("group_util_4x50g_peak200", 100, 4, 64'd256 << 16, RATE_FASTEST, 10000, 300, 32, 8, 12000.0,
                    5000, 2);
    "top_group_util_1x200g":
    group_link_case("group_util_1x200g", 150, 1, RATE_FASTEST, RATE_FASTEST, 20000, 900, 64, 64, 7250.0, 3000, 1);
    "top_group_util_1x150g_classes":
    group_rate_case("group_util_1x150g_classes", 150, interval_for_mbps(150000.0), 20000, 900, 64, 5687.5);
    "top_group_util_50g_classes":
    group_rate_case("group_util_50g_classes", 150, 64'd256 << 16, 16142, 900, 8, 13500.0);
    "top_reset_readies": test_reset_readies();
    "top_counter_behind_commit": test_counter_behind_commit();
    "top_reset_near_pick": test_reset_near_pick();
    "top_release_lead_lowered": test_release_lead_lowered();
    "top_release_lead_spike": test_release_lead_spike();
    default: found = 1'b0;
  endcase
endtask

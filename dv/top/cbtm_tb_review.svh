// COUNTER ACCESS, PAUSE LIMITS, GROUP LATENCY AND GROUP COMMIT TESTS

// A read or clear of the counter window is answered within 16 cycles of the
// later of its address handshake (a clear: its AW and W handshakes) and the
// first response cycle of the transaction served before it
// (doc/interface.rst, Counters).
localparam int ACCESS_BOUND = 16;
localparam int ACCESS_GIVE_UP = 4000;  // cycles before a stalled access ends the run

// REGISTER ACCESS MONITOR
// Every access is measured from the rule's start cycle to the first cycle
// of its response. The wait from the first cycle of VALID to that response
// is printed as well, because the rule does not cover the wait for ARREADY
// or AWREADY.
bit access_watch = 0;
longint unsigned access_last_response = 0;
bit access_read_valid_seen = 0;
longint unsigned access_read_valid = 0;
longint unsigned access_read_address = 0;
logic [15:0] access_read_addr;
bit access_read_addressed = 0;
bit access_read_responding = 0;
bit access_write_valid_open = 0;
longint unsigned access_write_valid[$];
longint unsigned access_aw_cycles[$];
logic [15:0] access_aw_addrs[$];
longint unsigned access_w_cycles[$];
longint unsigned access_write_ready[$];
logic [15:0] access_write_addrs[$];
bit access_write_responding = 0;
int access_counter_worst = 0;
int access_other_worst = 0;
int access_valid_worst = 0;
longint unsigned access_counter_checked = 0;
longint unsigned access_other = 0;
longint unsigned access_over_bound = 0;

function automatic bit counter_window_access(logic [15:0] addr, bit write);
  if (write) return addr == REG_COUNTER_CLEAR;
  return addr >= REG_COUNTER_SELECT && addr <= REG_COUNTER_CLEAR;
endfunction

function automatic void access_sample(string kind, logic [15:0] addr, bit write, longint unsigned start,
                                      longint unsigned valid_start);
  longint unsigned from = start > access_last_response ? start : access_last_response;
  int latency = int'(cycle - from);
  int from_valid = int'(cycle - valid_start);
  access_last_response = cycle;
  if (!access_watch) return;
  if (from_valid > access_valid_worst) access_valid_worst = from_valid;
  if (!counter_window_access(addr, write)) begin
    access_other++;
    if (latency > access_other_worst) access_other_worst = latency;
    return;
  end
  access_counter_checked++;
  if (latency > access_counter_worst) access_counter_worst = latency;
  if (latency > ACCESS_BOUND) begin
    access_over_bound++;
    if (access_over_bound <= 5)
      tb_error($sformatf("%s of %04x answered %0d cycles after the address handshake or the previous response, bound %0d",
                         kind, addr, latency, ACCESS_BOUND));
    else tb_errors++;
  end
endfunction

function automatic void access_cycle();
  // read channel
  if (s_axil_arvalid && !access_read_valid_seen) begin
    access_read_valid_seen = 1;
    access_read_valid = cycle;
  end
  if (s_axil_arvalid && s_axil_arready) begin
    access_read_addressed = 1;
    access_read_address = cycle;
    access_read_addr = s_axil_araddr;
  end
  if (s_axil_rvalid && !access_read_responding && access_read_addressed) begin
    access_sample("read", access_read_addr, 0, access_read_address, access_read_valid);
    access_read_addressed = 0;
  end
  access_read_responding = s_axil_rvalid && !s_axil_rready;
  if (s_axil_rvalid && s_axil_rready) access_read_valid_seen = 0;

  // write channels, matched in order
  if ((s_axil_awvalid || s_axil_wvalid) && !access_write_valid_open) begin
    access_write_valid_open = 1;
    access_write_valid.push_back(cycle);
  end
  if (s_axil_awvalid && s_axil_awready) begin
    access_aw_cycles.push_back(cycle);
    access_aw_addrs.push_back(s_axil_awaddr);
  end
  if (s_axil_wvalid && s_axil_wready) access_w_cycles.push_back(cycle);
  while (access_aw_cycles.size() > 0 && access_w_cycles.size() > 0) begin
    longint unsigned aw = access_aw_cycles.pop_front();
    longint unsigned w = access_w_cycles.pop_front();
    access_write_ready.push_back(aw > w ? aw : w);
    access_write_addrs.push_back(access_aw_addrs.pop_front());
    access_write_valid_open = 0;
  end
  if (s_axil_bvalid && !access_write_responding && access_write_ready.size() > 0)
    access_sample("write", access_write_addrs.pop_front(), 1, access_write_ready.pop_front(),
                  access_write_valid.size() > 0 ? access_write_valid.pop_front() : cycle);
  access_write_responding = s_axil_bvalid && !s_axil_bready;
endfunction

function automatic void access_reset();
  access_read_valid_seen = 0;
  access_read_addressed = 0;
  access_read_responding = 0;
  access_write_valid_open = 0;
  access_write_valid.delete();
  access_aw_cycles.delete();
  access_aw_addrs.delete();
  access_w_cycles.delete();
  access_write_ready.delete();
  access_write_addrs.delete();
  access_write_responding = 0;
endfunction

// Writes and reads that end the run instead of hanging when the block does
// not answer
task automatic bounded_writes(string what);
  longint unsigned start = cycle;
  while ((wr_pending.size() > 0 || wr_issued.size() > 0) && cycle - start < ACCESS_GIVE_UP) @(posedge clk);
  if (wr_pending.size() > 0 || wr_issued.size() > 0) begin
    tb_error($sformatf("%s: write to %04x not answered within %0d cycles", what,
                       wr_issued.size() > 0 ? wr_issued[0].addr : wr_pending[0].addr, ACCESS_GIVE_UP));
    finish_test(1);
  end
endtask

task automatic bounded_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp, input string what);
  longint unsigned start;
  bounded_writes(what);
  @(posedge clk);
  start = cycle;
  rd_addr = addr;
  rd_done = 0;
  rd_busy = 1;
  while (!rd_done && cycle - start < ACCESS_GIVE_UP) @(posedge clk);
  if (!rd_done) begin
    tb_error($sformatf("%s: read of %04x not answered within %0d cycles", what, addr, ACCESS_GIVE_UP));
    finish_test(1);
  end
  rd_busy = 0;
  data = rd_data;
  resp = rd_resp;
endtask

// Three counters of the selected queue, each checked against the model's
// interval for its read cycles
task automatic bounded_counter_check(int q, string what);
  for (int which = COUNT_BYTES; which <= COUNT_LATE; which++) begin
    logic [31:0] data, high;
    logic [1:0] resp, resp_high;
    longint unsigned value, ar_cycle, r_cycle;
    logic [15:0] address = which == COUNT_BYTES ? REG_COUNTER_BYTES_LO :
        which == COUNT_DROPS ? REG_COUNTER_DROPS : REG_COUNTER_LATE;
    bounded_read(address, data, resp, what);
    ar_cycle = rd_ar_cycle;
    r_cycle = rd_r_cycle;
    value = {32'd0, data};
    if (which == COUNT_BYTES) begin
      bounded_read(REG_COUNTER_BYTES_HI, high, resp_high, what);
      value = {high, data};
      if (resp_high !== RESP_OKAY) resp = resp_high;
    end
    if (resp !== RESP_OKAY) begin
      counter_mismatches++;
      tb_error($sformatf("%s: %s counter of queue %0d answered %0d", what, counter_name(which), q, resp));
    end else if (cbtm_model_counter_check(q, which, value, ar_cycle, r_cycle) == 0) begin
      counter_mismatches++;
      tb_error($sformatf("%s: %s counter of queue %0d reads %0d, outside the model's interval for a read in cycles %0d to %0d",
                         what, counter_name(which), q, value, ar_cycle, r_cycle));
    end
  end
endtask

function automatic void access_summary(string name);
  $display("MEASURE %s_counter_accesses %0d, other accesses %0d (worst %0d cycles), worst from VALID to the response %0d cycles",
           name, access_counter_checked, access_other, access_other_worst, access_valid_worst);
  if (access_counter_checked == 0) tb_error($sformatf("%s: no counter access measured", name));
  report({name, "_counter_access_latency"}, real'(access_counter_worst), "cycles", "<=", real'(ACCESS_BOUND));
endfunction

// COUNTER ACCESS UNDER FULL LOAD
// With 192 queues at 200 Gb/s, 64-byte frames and the largest lookahead,
// picks run at one per cycle until the wire is booked about 220 cycles ahead,
// where the release lead starts to hold the queues back, and at the line rate
// after that. Departures are then late by more than a maximum frame, so the
// counters see a departure and a late departure in most cycles.
localparam int LOAD_QUEUES = 192;
localparam int LOAD_CYCLES = 16000;
localparam int LOAD_WARMUP = 300;
localparam logic [31:0] LOOKAHEAD_LARGEST = 32'hFFFF_FFFF;

task automatic load_drops(longint unsigned stop_at);
  while (cycle < stop_at) begin
    wait_cycles(30 + $urandom_range(30));
    if ($urandom_range(3) == 0) push_desc(LOAD_QUEUES + $urandom_range(7), 64);
    else push_desc($urandom_range(LOAD_QUEUES - 1), 63);
  end
endtask

task automatic test_counter_load();
  longint unsigned stop_at;
  int accesses = 0;
  int clears = 0;
  bring_up();
  push_write(REG_LOOKAHEAD, LOOKAHEAD_LARGEST);
  setup_range(0, LOAD_QUEUES, RATE_FASTEST, RATE_FASTEST, 20 * wire_of(64), -1, 8);
  access_reset();
  access_watch = 1;
  stop_at = cycle + LOAD_CYCLES;
  fork
    feed_backlog(0, LOAD_QUEUES, 4, 64, stop_at);
    load_drops(stop_at);
  join_none
  wait_cycles(LOAD_WARMUP);
  start_measure();

  while (cycle + 200 < stop_at) begin
    int q = $urandom_range(LOAD_QUEUES - 1);
    for (int tries = 0; tries < 8 && outstanding[q] == 0; tries++) q = $urandom_range(LOAD_QUEUES - 1);
    push_write(REG_COUNTER_SELECT, 32'(q));
    bounded_writes("counter_load select");
    bounded_counter_check(q, "counter_load");
    accesses++;
    if (accesses % 3 == 0) begin
      push_write(REG_COUNTER_CLEAR, 32'd1);
      bounded_writes("counter_load clear");
      clears++;
    end
    wait_cycles($urandom_range(4));
  end

  stop_measure("counter_load", 0, 0);
  $display("INFO counter_load: %0d queues read under load, %0d clears, wire booked %0d ticks ahead at the end",
           accesses, clears, wire_end_valid ? time_diff(wire_end, 48'(cbtm_model_now(cycle))) : 0);
  access_summary("counter_load");
  access_watch = 0;
  end_of_test();
endtask

// DESCRIPTOR LIMITS DURING A PAUSE
// Class 0 queues are filled to their depth limit under a stop. The first
// command is held by TREADY so that picks gather behind it, class 0 is
// paused, and the held command is let go. Every class 0 descriptor that was
// not sent still counts, so with SHARED_LIMIT set at the count in use plus a
// slack of 0 to 2, every new descriptor is accepted or rejected as the model
// decides from the ports.
localparam int PAUSE_QUEUES = 16;
localparam int PAUSE_QUEUE_LIMIT = 2;
localparam int OTHER_FIRST = 16;
localparam int OTHER_QUEUES = 8;
localparam int OTHER_LIMIT = 3;
localparam int PAUSE_ROUNDS = 12;

longint unsigned pause_limit_rejects[6];

task automatic wait_enqueues_done();
  while (enq_list.size() > 0 || s_axis_enq_tvalid) @(posedge clk);
  wait_cycles(8);
endtask

task automatic set_class_pause(int cls, bit level);
  @(negedge clk);
  for (int p = 0; p < 8; p++) if (int'(pause_map_tb[3*p+:3]) == cls) pfc_pause[p] <= level;
endtask

task automatic pause_limits_round(int round);
  longint unsigned start;
  int in_use, slack, held;
  longint unsigned rejected_before = total_rejected;
  logic [31:0] data;
  logic [1:0] resp;

  // fill under a stop
  @(negedge clk);
  global_stop <= 1'b1;
  for (int q = 0; q < PAUSE_QUEUES; q++)
    while (outstanding[q] + in_list[q] < PAUSE_QUEUE_LIMIT) push_desc(q, round % 2 == 0 ? 64 : pick_len(2));
  wait_enqueues_done();

  // hold the first command, pause class 0 behind it, then let it go
  disp_hold_mode = 1;
  disp_hold_cycles = 1 << 30;
  @(negedge clk);
  global_stop <= 1'b0;
  start = cycle;
  while (!m_axis_disp_tvalid && cycle - start < 400) @(posedge clk);
  if (!m_axis_disp_tvalid) tb_error($sformatf("pause_limits round %0d: no command after the stop", round));
  wait_cycles(2 + $urandom_range(10));
  set_class_pause(0, 1'b1);
  wait_cycles(PAUSE_REACTION + 4 + $urandom_range(8));
  disp_hold_cycles = 0;
  wait_cycles(40);
  disp_hold_mode = 0;
  held = 0;
  for (int q = 0; q < PAUSE_QUEUES; q++) held += outstanding[q];
  if (outstanding_total() != held)
    tb_error($sformatf("pause_limits round %0d: %0d descriptors outstanding outside class 0", round,
                       outstanding_total() - held));

  // shared limit at the count in use plus a slack
  in_use = outstanding_total();
  slack = round % 3;
  reg_write(REG_SHARED_LIMIT, 32'(in_use + slack));
  reg_read(REG_DESC_IN_USE, data, resp);
  if (resp !== RESP_OKAY || data != 32'(in_use))
    tb_error($sformatf("pause_limits round %0d: DESC_IN_USE reads %0d, %0d descriptors are enqueued and not departed",
                       round, data, in_use));
  for (int q = 0; q < PAUSE_QUEUES; q++) push_desc(q, 64);
  for (int q = OTHER_FIRST; q < OTHER_FIRST + OTHER_QUEUES; q++) if ($urandom_range(1) == 0) push_desc(q, 64);
  wait_enqueues_done();
  wait_cycles(60);
  $display("INFO pause_limits round %0d: %0d class 0 descriptors held in the pause, shared limit %0d, %0d rejects",
           round, held, in_use + slack, total_rejected - rejected_before);

  // release
  reg_write(REG_SHARED_LIMIT, 32'(ND));
  set_class_pause(0, 1'b0);
  start = cycle;
  while (outstanding_total() > 0 && cycle - start < 20000) @(posedge clk);
  if (outstanding_total() > 0)
    tb_error($sformatf("pause_limits round %0d: %0d descriptors left after the pause", round, outstanding_total()));
  wait_cycles(20);
endtask

task automatic test_pause_limits();
  bring_up();
  for (int q = 0; q < PAUSE_QUEUES; q++)
    commit_queue(q, interval_for_mbps(10000.0), RATE_FASTEST, 4 * wire_of(64), 0, 0, 1'b1, PAUSE_QUEUE_LIMIT);
  for (int q = OTHER_FIRST; q < OTHER_FIRST + OTHER_QUEUES; q++)
    commit_queue(q, interval_for_mbps(10000.0), RATE_FASTEST, 4 * wire_of(64), 1, 0, 1'b1, OTHER_LIMIT);
  wait_writes();
  for (int round = 0; round < PAUSE_ROUNDS; round++) pause_limits_round(round);
  for (int reason = 2; reason <= 5; reason++) pause_limit_rejects[reason] = cbtm_model_rejects(reason);
  $display("MEASURE pause_limits_rejects depth %0d shared %0d", pause_limit_rejects[4], pause_limit_rejects[5]);
  if (pause_limit_rejects[4] == 0 || pause_limit_rejects[5] == 0)
    tb_error("pause_limits: the rounds made no depth or no shared reject, so the limits were not reached");
  end_of_test();
endtask

// LATENCY THROUGH OPEN GROUPS UNDER TRAFFIC
// Sixteen queues in four enabled groups far within their rates, with full
// buckets, so every packet finds its queue idle and eligible and takes E = A.
// A packet is enqueued every 3 to 10 cycles on a queue with nothing out, so
// the packets before it are still in flight through the block and update
// their group while it is admitted. The output is never held and the frames
// are short, so the wire stays free. Each packet is a sample.
localparam int GROUP_SAMPLE_FIRST = 100;
localparam int GROUP_SAMPLE_QUEUES = 16;
localparam int GROUP_SAMPLE_FIRST_GROUP = 5;
localparam int GROUP_SAMPLE_GROUPS = 4;
localparam int GROUP_SAMPLES = 1200;
localparam int GROUP_LATENCY_LIMIT = 20;

bit group_sample_on = 0;
bit group_sample_open[NQ];
longint unsigned group_sample_enqueue[NQ];
int group_sample_count = 0;
int group_sample_worst = 0;
int group_sample_worst_queue = -1;
longint unsigned group_sample_worst_cycle = 0;
int group_sample_over = 0;
int group_sample_histogram[0:64];

function automatic void group_sample_enqueued();
  int q;
  if (!group_sample_on || !enq_hs) return;
  q = int'(s_axis_enq_tdata[15:0]);
  if (q < GROUP_SAMPLE_FIRST || q >= GROUP_SAMPLE_FIRST + GROUP_SAMPLE_QUEUES) return;
  group_sample_open[q] = 1;
  group_sample_enqueue[q] = cycle;
endfunction

function automatic void group_sample_presented();
  int q = int'(m_axis_disp_tdata[63:48]);
  int latency;
  if (!group_sample_on || q >= NQ || !group_sample_open[q]) return;
  group_sample_open[q] = 0;
  latency = int'(cycle - group_sample_enqueue[q]);
  group_sample_count++;
  group_sample_histogram[latency > 64 ? 64 : latency]++;
  if (latency > group_sample_worst) begin
    group_sample_worst = latency;
    group_sample_worst_queue = q;
    group_sample_worst_cycle = cycle;
  end
  if (latency > GROUP_LATENCY_LIMIT) begin
    group_sample_over++;
    if (group_sample_over <= 5)
      tb_error($sformatf("latency_group: queue %0d of group %0d presented %0d cycles after its enqueue in cycle %0d",
                         q, int'(m_axis_disp_tuser[127:112]), latency, group_sample_enqueue[q]));
    else tb_errors++;
  end
endfunction

task automatic latency_group_loaded();
  string histogram = "";
  for (int g = GROUP_SAMPLE_FIRST_GROUP; g < GROUP_SAMPLE_FIRST_GROUP + GROUP_SAMPLE_GROUPS; g++)
    commit_group(g, 64'd128 << 16, RATE_FASTEST, 4000, 1'b1);
  for (int i = 0; i < GROUP_SAMPLE_QUEUES; i++)
    setup_queue(GROUP_SAMPLE_FIRST + i, 200000.0, 200000.0, 1000000, i % NC,
                GROUP_SAMPLE_FIRST_GROUP + i % GROUP_SAMPLE_GROUPS, 4);
  wait_writes();
  wait_cycles(200);
  group_sample_on = 1;
  while (group_sample_count + 16 < GROUP_SAMPLES) begin
    int q = -1;
    wait_cycles(3 + $urandom_range(7));
    for (int tries = 0; tries < 32 && q < 0; tries++) begin
      int candidate = GROUP_SAMPLE_FIRST + $urandom_range(GROUP_SAMPLE_QUEUES - 1);
      if (outstanding[candidate] == 0 && in_list[candidate] == 0 && !group_sample_open[candidate] &&
          !(s_axis_enq_tvalid && int'(s_axis_enq_tdata[15:0]) == candidate) &&
          (dep_count[candidate] == 0 || cycle > last_hs_cycle[candidate] + 24))
        q = candidate;
    end
    if (q >= 0) push_desc(q, 64 + 8 * $urandom_range(24));
  end
  while (enq_list.size() > 0 || s_axis_enq_tvalid) @(posedge clk);
  wait_cycles(200);
  group_sample_on = 0;
  for (int i = 0; i <= 64; i++)
    if (group_sample_histogram[i] > 0) histogram = {histogram, $sformatf(" %0d:%0d", i, group_sample_histogram[i])};
  $display("MEASURE latency_group_loaded_samples %0d, latency histogram (cycles:samples)%s", group_sample_count,
           histogram);
  if (group_sample_worst_queue >= 0)
    $display("INFO latency_group: worst sample queue %0d presented in cycle %0d", group_sample_worst_queue,
             group_sample_worst_cycle);
  if (group_sample_count < 1000) tb_error($sformatf("latency_group: only %0d samples under load", group_sample_count));
  report("enqueue_to_tvalid_latency_open_groups_in_traffic", real'(group_sample_worst), "cycles", "<=",
         real'(GROUP_LATENCY_LIMIT));
endtask

// GROUP COMMITS UNDER TRAFFIC
// One group of 64 backlogged queues of 10 Gb/s with 64-byte frames, alone on
// the link, takes a commit every 3,500 cycles: rate up, rate down, disable,
// enable. The group contracts stay at 25 Gb/s or below, because one group
// returns at most one parked head per six cycles today (about 36 Gb/s of
// 64-byte frames), and that limit has a test of its own. The switch point is the first presentation under the new group
// generation. Around each commit the group must deliver its contract, the old
// one up to the switch point and the new one after it (the line rate while
// disabled), and GROUP_STATUS must show the commit applied. The model checks
// every stamp and the policer every departure.
// Each commit must also meet the bound of doc/interface.rst, "Group parking",
// counted from the later of its record and the departure update or return of
// the last command of the group picked up to the record. The group's commands
// are followed at the limiter's ports, from the pick to the departure update
// or the return. The time from the write handshake is measured as well.
localparam int GROUP_COMMIT_BOUND = 32;
localparam int COMMIT_GROUP = 9;
localparam int COMMIT_FIRST_QUEUE = 120;
localparam int COMMIT_QUEUES = 64;
localparam int COMMIT_SPACING = 3500;
localparam int COMMIT_STEPS = 6;
localparam int COMMIT_WINDOW = 2000;  // cycles of departure time after the switch
localparam int COMMIT_BURST = 4 * 84;  // bytes
localparam real COMMIT_RATE_SHARE = 99.0;  // as the parking tests' group rate shares

typedef struct {
  longint unsigned time_a;  // absolute ticks
  int wire_bytes;
  int gen;
} group_departure_t;

bit group_commit_on = 0;
group_departure_t commit_log[$];

// COMMIT BOUND
int commit_flight = 0;  // commands of the group picked without a pending commit and not yet departed or returned
bit commit_pending = 0;  // from the record to the switch, as seen at the ports
longint unsigned commit_quiet_from = 0;
longint unsigned commit_record_cycle = 0;
longint unsigned commit_apply_cycle = 0;
longint unsigned commit_apply_from = 0;  // later of the record and the start of the quiet stretch
int commit_worst_quiet = -1;

function automatic void group_commit_cycle();
  longint unsigned from;
  bit pending_at_pick = commit_pending;  // a pick reads the flag as it stood before this cycle's record or switch
  if (!rst_n) begin
    commit_flight = 0;
    commit_pending = 0;
    commit_quiet_from = cycle;
    return;
  end
  if (group_commit_on && dut.u_group.applied_valid && int'(dut.u_group.applied_group) == COMMIT_GROUP) begin
    from = commit_record_cycle > commit_quiet_from ? commit_record_cycle : commit_quiet_from;
    commit_apply_cycle = cycle;
    commit_apply_from = from;
    if (commit_flight != 0)
      tb_error($sformatf("group_commit: commit of group %0d applied with %0d of its commands picked before the record",
                         COMMIT_GROUP, commit_flight));
    if (int'(cycle - from) > commit_worst_quiet) commit_worst_quiet = int'(cycle - from);
    if (cycle - from > GROUP_COMMIT_BOUND)
      tb_error($sformatf("group_commit: commit applied %0d cycles after its record and the commands picked before it, bound %0d",
                         cycle - from, GROUP_COMMIT_BOUND));
  end
  if (dut.u_group.applied_valid && int'(dut.u_group.applied_group) == COMMIT_GROUP) commit_pending = 0;
  if (dut.cfg.group_commit_valid && dut.cfg.group_commit_ready && int'(dut.cfg.group_commit.group) == COMMIT_GROUP) begin
    commit_record_cycle = cycle;
    commit_pending = 1;
  end
  if (dut.grp.check_valid && int'(dut.grp.check_group) == COMMIT_GROUP && !pending_at_pick) commit_flight++;
  if (dut.grp.upd_valid && int'(dut.grp.upd_group) == COMMIT_GROUP && !dut.grp.upd_pending) commit_flight--;
  if (dut.returned.valid && dut.returned.ready && int'(dut.returned.data.item.entry.group) == COMMIT_GROUP &&
      !dut.returned.data.pending)
    commit_flight--;
  if (group_commit_on && commit_flight < 0)
    tb_error("group_commit: more departures and returns of the group than picks made without a pending commit");
  if (commit_flight != 0) commit_quiet_from = cycle + 1;
endfunction

function automatic void review_departed(int wire_bytes, logic [47:0] dep_time);
  group_departure_t d;
  if (int'(m_axis_disp_tuser[127:112]) != COMMIT_GROUP || !group_commit_on) return;
  d.time_a = abs_of(dep_time);
  d.wire_bytes = wire_bytes;
  d.gen = int'(m_axis_disp_tuser[111:104]);
  commit_log.push_back(d);
endfunction

// Wire bytes of the group departing in [first, last) of absolute ticks
function automatic longint unsigned commit_bytes(longint unsigned first, longint unsigned last);
  longint unsigned bytes = 0;
  foreach (commit_log[i]) if (commit_log[i].time_a >= first && commit_log[i].time_a < last) bytes += commit_log[i].wire_bytes;
  return bytes;
endfunction

// Bytes per tick of a contract, or of the link when the group is disabled
function automatic real contract_rate(longint unsigned sustain, bit enable);
  if (!enable) return 1.0 / 64.0;
  return 65536.0 / real'(sustain);
endfunction

task automatic group_commit_step(int step, longint unsigned sustain, bit enable, ref longint unsigned old_sustain,
                                 ref bit old_enable, ref int worst_apply, ref int worst_status);
  int changes = group_gen_changes[COMMIT_GROUP];
  int old_gen = group_gen_last[COMMIT_GROUP];
  longint unsigned issued, responded, status_cycle, start, switch_cycle;
  longint unsigned issued_abs, switch_abs, before_bytes, around_bytes;
  real expected_before, expected_around, share_before, share_around;
  logic [31:0] data;
  string what = $sformatf("group_commit step %0d", step);

  commit_group(COMMIT_GROUP, sustain, RATE_FASTEST, COMMIT_BURST, enable);
  while (wr_pending.size() > 0) @(posedge clk);
  issued = wr_issued[wr_issued.size()-1].issued;
  issued_abs = issued * TICKS_PER_CYCLE;
  wait_writes();
  responded = cycle;

  // GROUP_STATUS until the commit shows applied
  start = cycle;
  status_cycle = 0;
  while (status_cycle == 0 && cycle - start < 2 * COMMIT_SPACING) begin
    read_group_status(COMMIT_GROUP, data, what);
    if (data[0] == 1'b0 && int'(data[15:8]) == ((old_gen + 1) & 255)) status_cycle = rd_r_cycle;
    else wait_cycles(20);
  end
  while (group_gen_changes[COMMIT_GROUP] == changes && cycle - start < 2 * COMMIT_SPACING) @(posedge clk);
  if (status_cycle == 0 || group_gen_changes[COMMIT_GROUP] == changes) begin
    tb_error($sformatf("%s: commit not applied within %0d cycles of its write response (GROUP_STATUS %08x)", what,
                       2 * COMMIT_SPACING, data));
    return;
  end
  switch_cycle = group_gen_change_cycle[COMMIT_GROUP];
  if (int'(switch_cycle - issued) > worst_apply) worst_apply = int'(switch_cycle - issued);
  if (int'(status_cycle - responded) > worst_status) worst_status = int'(status_cycle - responded);
  $display("INFO %s: write handshake in cycle %0d, recorded %0d, recorded and earlier commands gone from %0d, applied %0d, response %0d, first command under generation %0d in cycle %0d, GROUP_STATUS applied by cycle %0d",
           what, issued, commit_record_cycle, commit_apply_from, commit_apply_cycle, responded,
           group_gen_last[COMMIT_GROUP], switch_cycle, status_cycle);
  if (commit_apply_cycle < commit_record_cycle)
    tb_error($sformatf("%s: GROUP_STATUS shows the commit applied and the limiter applied none since the record", what));

  // delivered rate before the commit and from the commit to a window after the switch
  wait_cycles(COMMIT_WINDOW + 100);
  switch_abs = 0;
  foreach (commit_log[i])
    if (switch_abs == 0 && commit_log[i].gen == group_gen_last[COMMIT_GROUP]) switch_abs = commit_log[i].time_a;
  if (switch_abs < issued_abs) switch_abs = issued_abs;
  before_bytes = commit_bytes(issued_abs - COMMIT_WINDOW * TICKS_PER_CYCLE, issued_abs);
  around_bytes = commit_bytes(issued_abs, switch_abs + COMMIT_WINDOW * TICKS_PER_CYCLE);
  expected_before = contract_rate(old_sustain, old_enable) * real'(COMMIT_WINDOW * TICKS_PER_CYCLE);
  expected_around = contract_rate(old_sustain, old_enable) * real'(switch_abs - issued_abs) +
      contract_rate(sustain, enable) * real'(COMMIT_WINDOW * TICKS_PER_CYCLE);
  share_before = 100.0 * real'(before_bytes) / expected_before;
  share_around = 100.0 * real'(around_bytes) / expected_around;
  $display("MEASURE group_commit_step_%0d rate share %0.2f %% before the commit, %0.2f %% from the commit to %0d cycles after the switch",
           step, share_before, share_around, COMMIT_WINDOW);
  if (share_before < COMMIT_RATE_SHARE)
    tb_error($sformatf("%s: group delivered %0.2f %% of its contract before the commit", what, share_before));
  if (share_around < COMMIT_RATE_SHARE)
    tb_error($sformatf("%s: group delivered %0.2f %% of its contracts across the commit", what, share_around));
  old_sustain = sustain;
  old_enable = enable;
endtask

task automatic test_group_commit_traffic();
  longint unsigned stop_at;
  longint unsigned sustain_now = 64'd640 << 16;
  bit enable_now = 1;
  int worst_apply = 0;
  int worst_status = 0;
  longint unsigned plan_sustain[COMMIT_STEPS] = '{64'd512 << 16, 64'd1280 << 16, 64'd1280 << 16, 64'd640 << 16,
                                                 64'd512 << 16, 64'd1280 << 16};
  bit plan_enable[COMMIT_STEPS] = '{1, 1, 0, 1, 1, 1};
  bring_up();
  commit_group(COMMIT_GROUP, sustain_now, RATE_FASTEST, COMMIT_BURST, 1'b1);
  for (int q = COMMIT_FIRST_QUEUE; q < COMMIT_FIRST_QUEUE + COMMIT_QUEUES; q++)
    setup_queue(q, 10000.0, 200000.0, 2 * wire_of(64), q % NC, COMMIT_GROUP, 8);
  wait_writes();
  group_commit_on = 1;
  stop_at = cycle + (COMMIT_STEPS + 1) * COMMIT_SPACING + 4 * COMMIT_WINDOW;
  fork
    feed_backlog(COMMIT_FIRST_QUEUE, COMMIT_QUEUES, 4, 64, stop_at);
  join_none
  wait_cycles(COMMIT_WINDOW);
  for (int step = 0; step < COMMIT_STEPS; step++) begin
    wait_cycles(COMMIT_SPACING - COMMIT_WINDOW);
    group_commit_step(step, plan_sustain[step], plan_enable[step], sustain_now, enable_now, worst_apply, worst_status);
  end
  group_commit_on = 0;
  $display("MEASURE group_commit_apply worst %0d cycles from the write handshake to the first command under the new generation, GROUP_STATUS applied %0d cycles after the write response",
           worst_apply, worst_status);
  $display("MEASURE group_commit_bound worst %0d cycles from the record and the commands picked before it to the switch, bound %0d",
           commit_worst_quiet, GROUP_COMMIT_BOUND);
  if (commit_worst_quiet < 0) tb_error("group_commit: no commit of the group seen applied");
  wait_cycles(200);
  end_of_test();
endtask

// HOOKS
function automatic void review_presented();
  group_sample_presented();
endfunction

function automatic void review_cycle();
  access_cycle();
  group_commit_cycle();
  group_sample_enqueued();
endfunction

task automatic run_review_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_counter_load": test_counter_load();
    "top_pause_limits": test_pause_limits();
    "top_group_commit_traffic": test_group_commit_traffic();
    default: found = 1'b0;
  endcase
endtask

// OVER-RATE GROUPS OF SHORT BURSTS AND RANDOM GROUP TRAFFIC

// ROUND-ROBIN FEED OF ONE FRAME PER CYCLE
// Each cycle the next queue of first .. first + count - 1 that holds fewer
// than depth descriptors gets one frame. The feed runs just after the rising
// edge, when the monitor has counted the handshake of that edge, and counts
// a descriptor still waiting on the enqueue stream against its queue.
int group_feed_next = 0;

task automatic group_feed(int first, int count, int depth, int len);
  group_feed_next = 0;
  while (!feed_stop) begin
    @(posedge clk);
    #0.5;
    if (enq_list.size() == 0 && outstanding_total() + 1 < count * depth) begin
      int waiting = (s_axis_enq_tvalid && !enq_hs) ? int'(s_axis_enq_tdata[15:0]) : -1;
      for (int tries = 0; tries < count; tries++) begin
        int q = first + group_feed_next;
        group_feed_next = (group_feed_next + 1) % count;
        if (!queue_busy[q] && outstanding[q] + in_list[q] + int'(q == waiting) < depth) begin
          push_desc(q, len);
          break;
        end
      end
    end
  end
endtask

// OVER-RATE GROUPS WITH 64-BYTE BURSTS
// Groups 0 to groups - 1 are enabled at group_mbps and each holds 16 queues of
// queue_mbps, class (queue mod 4) and depth limit 4. Frames of 64 bytes are
// offered one per cycle, and the link must stay at 99.5 % and 297.6 Mpps over
// the window.
localparam int BURST64_QUEUES = 16;
localparam int BURST64_DEPTH = 4;

task automatic group_burst64(string name, int groups, real group_mbps, real queue_mbps, int warm_up, int window);
  bring_up();
  park_reset_counts();
  for (int g = 0; g < groups; g++) begin
    commit_group(g, interval_for_mbps(group_mbps), RATE_FASTEST, 2000, 1'b1);
    while (wr_pending.size() > 32) @(posedge clk);
  end
  for (int g = 0; g < groups; g++)
    park_queues(g * BURST64_QUEUES, BURST64_QUEUES, g, interval_for_mbps(queue_mbps), RATE_FASTEST, 1000, 0, 4,
                BURST64_DEPTH);
  park_lead_on = 1;
  feed_stop = 0;
  fork
    group_feed(0, groups * BURST64_QUEUES, BURST64_DEPTH, 64);
  join_none
  wait_cycles(warm_up);
  start_measure();
  wait_cycles(window);
  stop_measure(name, 1, 1);
  park_summary(name);
  end_of_test();
  park_lead_on = 0;
endtask

// RANDOM GROUP TRAFFIC WITH RELEASE LEAD AND LOOKAHEAD WRITES
// 8 to 48 queues in 1 to 6 groups, some of them enabled, carry frames of 64
// to 9,216 bytes. Queue and group commits change contracts but never a
// queue's group or class, nor a group's enable, while pauses, global stop,
// a slow TREADY and writes of RELEASE_LEAD and LOOKAHEAD come at random.
// LOOKAHEAD never falls below RELEASE_LEAD, and RELEASE_LEAD stays at
// 120,000 ticks or more.
localparam longint unsigned RANDOM_LEAD_MIN = 120000;
localparam longint unsigned RANDOM_LEAD_MAX = 4000000;
localparam longint unsigned RANDOM_LOOKAHEAD_SPAN = 2000000;  // above the larger of R and 240,000

int random_queues[$];
int random_limit[NQ];
int random_groups[$];
bit random_enabled[NG];
longint unsigned random_lead_tb = 160000;
longint unsigned random_lookahead_tb = 240000;
int random_lead_writes = 0;
int random_lookahead_writes = 0;
int random_queue_commits = 0;
int random_group_commits = 0;
int random_slow_phases = 0;

// Frames of 64 to 9,216 bytes, weighted toward short ones so that the run
// sees many departures
function automatic int random_len();
  int r = $urandom_range(99);
  if (r < 50) return 64;
  if (r < 75) return 65 + $urandom_range(1453);
  if (r < 90) return 1519 + $urandom_range(7696);
  return 9216;
endfunction

task automatic random_feed();
  int next = 0;
  while (!feed_stop) begin
    @(posedge clk);
    #0.5;
    if (enq_list.size() == 0) begin
      int waiting = (s_axis_enq_tvalid && !enq_hs) ? int'(s_axis_enq_tdata[15:0]) : -1;
      for (int tries = 0; tries < random_queues.size(); tries++) begin
        int q = random_queues[next];
        next = (next + 1) % random_queues.size();
        if (!queue_busy[q] && outstanding[q] + in_list[q] + int'(q == waiting) < random_limit[q]) begin
          push_desc(q, random_len());
          break;
        end
      end
    end
  end
endtask

function automatic real random_mbps(real low, real high);
  return low * (high / low) ** (real'($urandom_range(1000)) / 1000.0);
endfunction

task automatic random_queue_contract(int q, int g, int cls);
  real sustain = random_mbps(2000.0, 50000.0);
  real peak = $urandom_range(1) ? sustain : random_mbps(sustain, 200000.0);
  int unsigned burst = $urandom_range(3) == 0 ? 0 : $urandom_range(30000);
  commit_queue(q, interval_for_mbps(sustain), interval_for_mbps(peak), burst, cls, g, 1'b1, random_limit[q]);
endtask

task automatic random_group_contract(int g);
  real sustain = random_mbps(20000.0, 150000.0);
  real peak = $urandom_range(1) ? sustain : random_mbps(sustain, 200000.0);
  commit_group(g, interval_for_mbps(sustain), interval_for_mbps(peak), 2000 + $urandom_range(60000),
               random_enabled[g]);
endtask

// A write is in effect by four cycles after its response, so the second
// write of a pair waits for that and LOOKAHEAD >= RELEASE_LEAD holds
// throughout.
task automatic random_global_write(logic [15:0] address, longint unsigned value);
  reg_write(address, 32'(value));
  while (cycle <= last_b_cycle + 4) @(posedge clk);
endtask

task automatic random_lead_pair(longint unsigned lead, longint unsigned lookahead);
  if (lead > random_lookahead_tb) begin
    random_global_write(REG_LOOKAHEAD, lookahead);
    random_global_write(REG_RELEASE_LEAD, lead);
  end else begin
    random_global_write(REG_RELEASE_LEAD, lead);
    if (lookahead != random_lookahead_tb) random_global_write(REG_LOOKAHEAD, lookahead);
  end
  if (lead != random_lead_tb) random_lead_writes++;
  if (lookahead != random_lookahead_tb) random_lookahead_writes++;
  random_lead_tb = lead;
  random_lookahead_tb = lookahead;
endtask

task automatic random_lead_event();
  longint unsigned lead, lookahead, floor;
  lead = RANDOM_LEAD_MIN + longint'($urandom_range(32'(RANDOM_LEAD_MAX - RANDOM_LEAD_MIN)));
  if ($urandom_range(3) == 0) lead = 160000;
  lookahead = random_lookahead_tb;
  if ($urandom_range(1) || lookahead < lead) begin
    floor = lead > 240000 ? lead : 240000;
    lookahead = floor + longint'($urandom_range(32'(RANDOM_LOOKAHEAD_SPAN)));
  end
  random_lead_pair(lead, lookahead);
  $display("INFO cycle %0d: RELEASE_LEAD %0d and LOOKAHEAD %0d in effect from cycle %0d at the latest", cycle, lead,
           lookahead, last_b_cycle + 4);
endtask

task automatic random_slow_ready();
  random_slow_phases++;
  set_backpressure(20 + $urandom_range(60), 100);
  wait_cycles(100 + $urandom_range(1500));
  set_backpressure(100, 100);
endtask

task automatic group_random_lead(string name, int run_cycles);
  int queue_count = 8 + $urandom_range(40);
  int group_count = 1 + $urandom_range(5);
  int cls_of[NQ];
  int group_of[NQ];
  longint unsigned stop_at;
  bit any_enabled = 0;
  bring_up();
  park_reset_counts();
  random_queues.delete();
  random_groups.delete();
  random_lead_tb = 160000;
  random_lookahead_tb = 240000;
  watchdog_cycles = 400000;

  // groups, at least one enabled
  while (random_groups.size() < group_count) begin
    int g = 1 + $urandom_range(NG - 2);
    bit taken = 0;
    foreach (random_groups[i]) if (random_groups[i] == g) taken = 1;
    if (taken) continue;
    random_groups.push_back(g);
    random_enabled[g] = $urandom_range(2) != 0;
    any_enabled |= random_enabled[g];
  end
  if (!any_enabled) random_enabled[random_groups[0]] = 1;
  foreach (random_groups[i]) random_group_contract(random_groups[i]);
  wait_writes();

  // queues
  while (random_queues.size() < queue_count) begin
    int q = $urandom_range(NQ - 1);
    bit taken = 0;
    foreach (random_queues[i]) if (random_queues[i] == q) taken = 1;
    if (taken) continue;
    random_queues.push_back(q);
    random_limit[q] = 4 + $urandom_range(4);
    group_of[q] = random_groups[$urandom_range(random_groups.size() - 1)];
    cls_of[q] = $urandom_range(NC - 1);
    random_queue_contract(q, group_of[q], cls_of[q]);
    while (wr_pending.size() > 32) @(posedge clk);
  end
  wait_writes();
  begin
    int enabled_count = 0;
    foreach (random_groups[i]) enabled_count += int'(random_enabled[random_groups[i]]);
    $display("INFO %s: %0d queues in %0d groups, %0d of them enabled", name, queue_count, group_count,
             enabled_count);
  end

  park_lead_on = 1;
  feed_stop = 0;
  stop_at = cycle + longint'(run_cycles);
  fork
    random_feed();
    random_pauses(stop_at, 2500, 400, 1);
  join_none
  $display("INFO %s: traffic from cycle %0d, simulation time %0t", name, cycle, $time);
  start_measure();

  // events
  while (cycle < stop_at) begin
    int pick = $urandom_range(99);
    wait_cycles(50 + $urandom_range(600));
    if (pick < 35) begin
      int q = random_queues[$urandom_range(random_queues.size() - 1)];
      random_queue_contract(q, group_of[q], cls_of[q]);
      random_queue_commits++;
    end else if (pick < 55) begin
      int g = random_groups[$urandom_range(random_groups.size() - 1)];
      random_group_contract(g);
      random_group_commits++;
      $display("INFO cycle %0d: commit of group %0d written", cycle, g);
    end else if (pick < 85) random_lead_event();
    else random_slow_ready();
  end
  stop_measure(name, 0, 0);
  feed_stop = 1;
  random_lead_pair(160000, 240000);
  $display("MEASURE %s_events %0d RELEASE_LEAD writes, %0d LOOKAHEAD writes, %0d queue commits, %0d group commits, %0d slow TREADY phases",
           name, random_lead_writes, random_lookahead_writes, random_queue_commits, random_group_commits,
           random_slow_phases);
  report({name, "_departures"}, real'(total_departed), "", ">=", 200.0);
  report({name, "_release_lead_writes"}, real'(random_lead_writes), "", ">=", 10.0);
  park_summary(name);
  end_of_test(2000000);
  park_lead_on = 0;
endtask

task automatic run_group_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_park_s3_burst64": group_burst64("park_s3_burst64", NG, 400.0, 30.0, 20000, 60000);
    "top_park_s3_burst64_small": group_burst64("park_s3_burst64_small", 64, 3200.0, 240.0, 8000, 15000);
    "top_group_random_lead": group_random_lead("group_random_lead", 40000);
    "top_group_random_lead_wrap": group_random_lead("group_random_lead_wrap", 40000);
    default: found = 1'b0;
  endcase
endtask

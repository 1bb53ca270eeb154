// OVER-RATE GROUPS OF SHORT BURSTS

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

task automatic run_group_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_park_s3_burst64": group_burst64("park_s3_burst64", NG, 400.0, 30.0, 20000, 60000);
    "top_park_s3_burst64_small": group_burst64("park_s3_burst64_small", 64, 3200.0, 240.0, 8000, 15000);
    default: found = 1'b0;
  endcase
endtask

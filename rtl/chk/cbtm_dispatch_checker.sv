// Stamp floors, load check, feedback credit and pause reaction of the dispatch unit.
module cbtm_dispatch_checker
  import cbtm_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input time_t                          now,
    input logic         [     LEAD_W-1:0] lookahead,
    input logic         [NUM_CLASSES-1:0] class_paused,
    input logic                           stop,
    input logic                           disp_valid,
    input logic                           disp_ready,
    input time_t                          stamp,
    input time_t                          eligible,
    input class_t                         cls,
    input group_t                         group,
    input logic                           group_enable,
    input logic                           fb_valid,
    input logic                           release_credit,
    input logic                           upd_valid,        // state write of an enabled group
    input group_t                         upd_group,
    input time_t                          upd_eligible,
    input logic                           update_valid,     // departure update on the port
    input logic                           rsp_valid,
    input logic                           rsp_pending,
    input queue_t                         pop_queue,
    input queue_t                         entry_queue,
    input queue_t                         entry_queue_out,  // queue of the presented command
    input handle_t                        handle_out,
    input logic                           pop_compare,
    input logic                           picked_valid,
    input logic                           picked_ready,
    input sched_entry_t                   picked_data,
    input logic                           pop_valid,
    input logic                           return_valid,
    input logic                           return_ready,
    input return_t                        return_data,
    input logic                           next_valid,
    input logic                           chain,            // registered copy of chain_match
    input logic                           chain_match
);

  localparam int CUTOFF = 16;
  localparam int AGE_W = 5;
  localparam logic [AGE_W-1:0] LAST_AGE = AGE_W'(CUTOFF - 1);

  localparam int LOOKUP_LATENCY = 3;

  function automatic logic beyond(time_t x, time_t reference, logic [LEAD_W-1:0] limit);
    time_t d;
    d = x - reference;
    return d < AHEAD_WINDOW && d > TIME_W'(limit);
  endfunction

  function automatic logic not_before(time_t x, time_t y, time_t reference);
    time_t dx;
    time_t dy;
    dx = x - reference;
    dy = y - reference;
    return {dx < AHEAD_WINDOW, dx} >= {dy < AHEAD_WINDOW, dy};
  endfunction

  // NEW PRESENTATION
  logic fresh;
  logic shown;
  logic taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shown <= 1'b0;
      taken <= 1'b0;
    end else begin
      shown <= disp_valid;
      taken <= disp_valid && disp_ready;
    end
  end

  assign fresh = disp_valid && (!shown || taken);

  assert property (@(posedge clk) disable iff (!rst_n) fresh |-> not_before(stamp, now, now))
  else $error("stamp behind now at presentation");
  assert property (@(posedge clk) disable iff (!rst_n) fresh |-> not_before(stamp, eligible, now))
  else $error("stamp earlier than the queue's eligible time");

  // GROUP FLOOR
  // A shadow of each group's E follows the write-backs. The write of a
  // departure lands two cycles after it, so a presentation in either of the
  // two cycles after the departure is checked again when that write arrives.
  time_t shadow_eligible[NUM_GROUPS];
  logic shadow_valid[NUM_GROUPS];
  logic recent_valid;
  group_t recent_group;
  time_t recent_stamp;
  time_t recent_load_now;
  logic [LEAD_W-1:0] recent_lookahead;
  time_t load_now;
  logic [LEAD_W-1:0] load_lookahead;

  // A command is loaded in the cycle before its presentation, and the
  // lookahead rule holds at that load.
  always_ff @(posedge clk) begin
    load_now <= now;
    load_lookahead <= lookahead;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        shadow_valid[g] <= 1'b0;
      end
      recent_valid <= 1'b0;
    end else begin
      if (upd_valid) begin
        shadow_valid[upd_group]    <= 1'b1;
        shadow_eligible[upd_group] <= upd_eligible;
        if (recent_valid && recent_group == upd_group) begin
          assert (not_before(recent_stamp, upd_eligible, now))
          else $error("stamp earlier than the group's eligible time of an earlier departure");
          assert (!beyond(upd_eligible, recent_load_now, recent_lookahead))
          else $error("command presented with its group's eligible time beyond the lookahead");
        end
        if (fresh && group_enable && group == upd_group) begin
          assert (not_before(stamp, upd_eligible, now))
          else $error("stamp earlier than the group's eligible time of an earlier departure");
          assert (!beyond(upd_eligible, load_now, load_lookahead))
          else $error("command presented with its group's eligible time beyond the lookahead");
        end
      end
      if (fresh && group_enable && shadow_valid[group]) begin
        assert (not_before(stamp, shadow_eligible[group], now))
        else $error("stamp earlier than the group's eligible time");
        assert (!beyond(shadow_eligible[group], load_now, load_lookahead))
        else $error("command presented with its group's eligible time beyond the lookahead");
      end
      recent_valid <= fresh && group_enable;
      recent_group <= group;
      recent_stamp <= stamp;
      recent_load_now <= load_now;
      recent_lookahead <= load_lookahead;
    end
  end

  // FEEDBACK CREDIT
  localparam int OUTSTANDING_W = $clog2(FEEDBACK_DEPTH + 2);
  localparam logic [OUTSTANDING_W-1:0] DEPTH_COUNT = OUTSTANDING_W'(FEEDBACK_DEPTH);

  logic [OUTSTANDING_W-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(fb_valid) - OUTSTANDING_W'(release_credit);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= DEPTH_COUNT)
  else $error("more feedbacks outstanding than the queue state table holds");
  assert property (@(posedge clk) disable iff (!rst_n) !(outstanding == '0 && release_credit && !fb_valid))
  else $error("credit returned with no feedback outstanding");

  // PAUSE AND STOP REACTION
  // Ages count cycles of the registered masks, which rise one cycle after the
  // inputs, so an age of CUTOFF - 1 is the 16th cycle after the input rose.
  logic [AGE_W-1:0] pause_age[NUM_CLASSES];
  logic [AGE_W-1:0] stop_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pause_age[c] <= '0;
      end
      stop_age <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pause_age[c] <= !class_paused[c] ? '0 : (pause_age[c] == '1 ? '1 : pause_age[c] + 1'b1);
      end
      stop_age <= !stop ? '0 : (stop_age == '1 ? '1 : stop_age + 1'b1);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fresh && class_paused[cls] |-> pause_age[cls] < LAST_AGE)
  else $error("command of a paused class presented too late into the pause");
  assert property (@(posedge clk) disable iff (!rst_n) fresh && stop |-> stop_age < LAST_AGE)
  else $error("command presented too late into a stop");

  // PICK HANDSHAKE
  // The scheduler presents a peek at its current best entry, which can change
  // or be withdrawn until it is taken, so no hold rule applies here. Dispatch
  // samples it only in the handshake cycle.
  assert property (@(posedge clk) disable iff (!rst_n) picked_valid && picked_ready |-> !$isunknown(
      picked_data
  ))
  else $error("pick taken with unknown data");
  assert property (@(posedge clk) disable iff (!rst_n)
      picked_valid && picked_ready |-> !class_paused[picked_data.entry.cls])
  else $error("entry of a paused class taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      picked_valid && picked_ready && picked_data.desc.valid |-> !pop_valid)
  else $error("entry with a carried descriptor popped again");

  // DEPARTURE UPDATES
  // Every handshake, of an enabled group or not, is reported two cycles later.
  logic [1:0] handshake_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handshake_line <= '0;
    end else begin
      handshake_line <= {handshake_line[0], disp_valid && disp_ready};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) update_valid == handshake_line[1])
  else $error("departure update not sent exactly two cycles after the handshake");

  // WAITING COMMITS
  // The lookup answers three cycles after the pick, and its pending flag is
  // kept per queue, because a queue has one pick in flight at most.
  logic lookup_line[LOOKUP_LATENCY];
  queue_t lookup_queue[LOOKUP_LATENCY];
  logic pending_seen[NUM_QUEUES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LOOKUP_LATENCY; i++) begin
        lookup_line[i] <= 1'b0;
      end
    end else begin
      lookup_line[0] <= picked_valid && picked_ready;
      for (int i = 1; i < LOOKUP_LATENCY; i++) begin
        lookup_line[i] <= lookup_line[i-1];
      end
    end
    lookup_queue[0] <= picked_data.entry.queue;
    for (int i = 1; i < LOOKUP_LATENCY; i++) begin
      lookup_queue[i] <= lookup_queue[i-1];
    end
    if (rsp_valid) begin
      pending_seen[lookup_queue[LOOKUP_LATENCY-1]] <= rsp_pending;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == lookup_line[LOOKUP_LATENCY-1])
  else $error("group lookup not answered three cycles after the pick");

  // The command presented in the cycle of a load into the return register
  logic    shown_before;
  queue_t  shown_queue;
  handle_t shown_handle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shown_before <= 1'b0;
    end else begin
      shown_before <= disp_valid;
    end
    shown_queue  <= entry_queue_out;
    shown_handle <= handle_out;
  end

  // RETURN
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid |-> return_data.item.desc.valid
      && return_data.item.desc.rsp.queue == return_data.item.entry.queue)
  else $error("returned entry without its own descriptor");

  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> !$isunknown(return_data))
  else $error("returned entry is unknown while valid");
  // A new return is loaded in the cycle its class is seen paused, or its
  // group seen not ready.
  logic [NUM_CLASSES-1:0] paused_before;
  logic                   return_fresh;
  logic                   return_shown;
  logic                   return_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused_before <= '0;
      return_shown  <= 1'b0;
      return_taken  <= 1'b0;
    end else begin
      paused_before <= class_paused;
      return_shown  <= return_valid;
      return_taken  <= return_valid && return_ready;
    end
  end

  assign return_fresh = return_valid && (!return_shown || return_taken);

  assert property (@(posedge clk) disable iff (!rst_n)
      return_fresh && !return_data.bounce |-> paused_before[return_data.item.entry.cls])
  else $error("entry returned while its class was not paused");
  assert property (@(posedge clk) disable iff (!rst_n)
      return_fresh && return_data.bounce |-> pending_seen[return_data.item.entry.queue]
      || beyond(
      return_data.group_eligible, load_now, load_lookahead
  ))
  else $error("entry bounced with no waiting commit and its group within the lookahead");
  assert property (@(posedge clk) disable iff (!rst_n)
      return_fresh && shown_before |-> return_data.item.entry.queue != shown_queue
      || return_data.item.desc.rsp.handle != shown_handle)
  else $error("presented command sent back");

  // The exact E_g of a bounce is never earlier than the last one written
  // back for the group.
  assert property (@(posedge clk) disable iff (!rst_n)
      return_fresh && return_data.bounce && !pending_seen[return_data.item.entry.queue]
      && shadow_valid[return_data.item.entry.group]
      |-> not_before(
      return_data.group_eligible, shadow_eligible[return_data.item.entry.group], load_now
  ))
  else $error("bounce with E_g earlier than the group's written state");

  // Bounce count, reported at the end of a run
  longint unsigned bounces;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bounces <= 0;
    end else if (return_fresh && return_data.bounce) begin
      bounces <= bounces + 1;
    end
  end

  final begin
    $display("%m: %0d bounces at the load", bounces);
  end

  // POP ORDER
  assert property (@(posedge clk) disable iff (!rst_n) pop_compare |-> pop_queue == entry_queue)
  else $error("pop response does not belong to the next command");

  // GROUP MATCH COPY
  assert property (@(posedge clk) disable iff (!rst_n) next_valid |-> chain == chain_match)
  else $error("registered group match differs from the group compare");

endmodule

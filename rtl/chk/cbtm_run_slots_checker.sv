// Slot ownership, counts and handshakes of the run slots.
module cbtm_run_slots_checker
  import cbtm_pkg::*;
#(
    parameter int OUT_W = 4,
    parameter int KEYS = 4,
    parameter int KEYED_W = 5
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic      [      RUN_SLOTS-1:0]              active,
    input logic      [      RUN_SLOTS-1:0]              stopping,
    input queue_t    [      RUN_SLOTS-1:0]              queue,
    input logic      [RUN_SLOTS*OUT_W-1:0]              outstanding,
    input logic                                         alloc_valid,
    input run_slot_t                                    alloc_slot,
    input logic                                         pick,
    input run_slot_t                                    pick_slot,
    input logic                                         pick_head_valid,
    input logic                                         depart_valid,
    input run_slot_t                                    depart_slot,
    input logic                                         handback_valid,
    input run_slot_t                                    handback_slot,
    input logic                                         end_valid,
    input logic                                         end_ready,
    input run_slot_t                                    end_slot,
    input logic                                         read_valid,
    input logic                                         read_ready,
    input logic                                         read_rsp_valid,
    input logic                                         pick_rsp_valid,
    input run_slot_t                                    pick_rsp_slot,
    input logic      [      RUN_SLOTS-1:0][KEYED_W-1:0] keyed,
    input time_t                                        now,
    input logic                                         best_valid,
    input time_t                                        best_due,
    input time_t                                        rank_offset
);

  localparam int MOST_OUTSTANDING = 9;  // eight picked commands and the presented one
  localparam time_t STEP = TIME_W'(TICKS_PER_CYCLE);

  // DUE DATE OF THE BEST OFFER
  assert property (@(posedge clk) disable iff (!rst_n)
      best_valid |-> best_due == now - STEP + rank_offset)
  else $error("best_due is not the ranked offset from now - STEP");

  function automatic logic [OUT_W-1:0] count_of(run_slot_t s);
    return outstanding[int'(s)*OUT_W+:OUT_W];
  endfunction

  // ONE SLOT PER QUEUE
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < RUN_SLOTS; s++) begin
        for (int t = s + 1; t < RUN_SLOTS; t++) begin
          assert (!(active[s] && active[t] && queue[s] == queue[t]))
          else $error("queue %0d holds run slots %0d and %0d", queue[s], s, t);
        end
        assert (count_of(run_slot_t'(s)) <= OUT_W'(unsigned'(MOST_OUTSTANDING)))
        else $error("run slot %0d has %0d packets outstanding", s, count_of(run_slot_t'(s)));
        // The key FIFO holds every entry keyed from the head on
        assert (!active[s] || $signed(keyed[s]) <= $signed(KEYED_W'(KEYS)))
        else $error("run slot %0d keyed %0d entries ahead", s, keyed[s]);
      end
    end
  end

  // ALLOCATION, PICKS, DEPARTURES, HAND-BACKS AND ENDS
  // These are checked in a clocked block, because Verilator 5.052 loses the
  // sampled copy of a port that it inlines from the parent.
  logic end_waiting;
  logic read_taken_1;
  logic read_taken_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_waiting  <= 1'b0;
      read_taken_1 <= 1'b0;
      read_taken_2 <= 1'b0;
    end else begin
      end_waiting  <= end_valid && !end_ready;
      read_taken_1 <= read_valid && read_ready;
      read_taken_2 <= read_taken_1;

      assert (!alloc_valid || !active[alloc_slot])
      else $error("run slot %0d allocated while in use", alloc_slot);
      assert (!pick || (active[pick_slot] && !stopping[pick_slot] && pick_head_valid))
      else $error("run slot %0d picked while not running or without a head", pick_slot);
      assert (!pick_rsp_valid || active[pick_rsp_slot])
      else $error("pop response for free run slot %0d", pick_rsp_slot);
      assert (!depart_valid || (active[depart_slot] && count_of(depart_slot) != '0))
      else $error("departure of run slot %0d with nothing outstanding", depart_slot);
      assert (!handback_valid || (stopping[handback_slot] && count_of(
          handback_slot
      ) == OUT_W'(1'b1)))
      else $error("run slot %0d handed back an entry with others outstanding", handback_slot);
      assert (!(depart_valid && handback_valid && depart_slot == handback_slot))
      else $error("run slot %0d departed and handed back in one cycle", depart_slot);
      assert (!end_valid || (stopping[end_slot] && count_of(end_slot) == '0))
      else $error("run-end op of slot %0d with packets outstanding", end_slot);
      assert (!end_waiting || end_valid)
      else $error("run-end op withdrawn before it was taken");
      assert (!read_taken_2 || read_rsp_valid)
      else $error("descriptor read not answered two cycles after its handshake");
      assert (!$isunknown({alloc_valid, pick, depart_valid, handback_valid, end_valid, read_valid}))
      else $error("run slot control is unknown");
    end
  end

endmodule

// Descriptor store rules: conservation, ownership, queue depth and pop timing.
module cbtm_desc_store_checker
  import cbtm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     sys_ready,
    input logic     init_done,
    input logic     enq_ready,
    input logic     pop_req_valid,
    input logic     pop_req_ready,
    input queue_t   pop_req_queue,
    input logic     pop_rsp_valid,
    input pop_rsp_t pop_rsp,
    input count_t   in_use,

    // Admission, outputs and free list
    input logic act_push,
    input logic act_push_ready,
    input logic rej_push,
    input logic rej_push_ready,
    input logic drop_push,
    input logic drop_push_ready,
    input logic drop_taken,
    input logic [2:0] drop_count,
    input logic accept,
    input queue_t accept_queue,
    input desc_t alloc_desc,
    input logic free_valid,
    input desc_t free_desc,
    input count_t fresh,
    input count_t stored,
    input logic reading,
    input logic [1:0] spare_count
);

  localparam count_t ALL_DESCRIPTORS = COUNT_W'(NUM_DESCRIPTORS);
  localparam int RSP_LATENCY = 2;

  logic pop_fire;
  count_t linked;
  count_t pool_free;
  count_t depth[NUM_QUEUES];
  logic linked_map[NUM_DESCRIPTORS];
  count_t pop_depth;
  logic fire_pipe[RSP_LATENCY];
  logic last_pipe[RSP_LATENCY];
  queue_t queue_pipe[RSP_LATENCY];

  assign pop_fire = pop_req_valid && pop_req_ready;
  assign pool_free = (ALL_DESCRIPTORS - fresh) + stored + COUNT_W'(reading) + COUNT_W'(spare_count);

  // An enqueue admitted in this cycle was handshaken in the previous one, so it
  // is ahead of a pop handshaken now.
  assign pop_depth = depth[pop_req_queue] + COUNT_W'(accept && (accept_queue == pop_req_queue));

  // SHADOW STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      linked <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        depth[q] <= '0;
      end
      for (int d = 0; d < NUM_DESCRIPTORS; d++) begin
        linked_map[d] <= 1'b0;
      end
    end else begin
      linked <= linked + COUNT_W'(accept) - COUNT_W'(free_valid);
      if (free_valid) begin
        linked_map[free_desc] <= 1'b0;
      end
      if (accept) begin
        linked_map[alloc_desc] <= 1'b1;
      end
      if (accept && pop_fire && (accept_queue == pop_req_queue)) begin
        depth[accept_queue] <= depth[accept_queue];
      end else begin
        if (accept) begin
          depth[accept_queue] <= depth[accept_queue] + 1'b1;
        end
        if (pop_fire) begin
          depth[pop_req_queue] <= depth[pop_req_queue] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RSP_LATENCY; i++) begin
        fire_pipe[i] <= 1'b0;
      end
    end else begin
      fire_pipe[0] <= pop_fire;
      for (int i = 1; i < RSP_LATENCY; i++) begin
        fire_pipe[i] <= fire_pipe[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    last_pipe[0]  <= (pop_depth == count_t'(1));
    queue_pipe[0] <= pop_req_queue;
    for (int i = 1; i < RSP_LATENCY; i++) begin
      last_pipe[i]  <= last_pipe[i-1];
      queue_pipe[i] <= queue_pipe[i-1];
    end
  end

  // CONSERVATION
  assert property (@(posedge clk) disable iff (!rst_n) pool_free + linked == ALL_DESCRIPTORS)
  else $error("free and linked descriptors do not add up to NUM_DESCRIPTORS");

  // A pop is counted out at its handshake and reaches the free list a cycle later
  assert property (@(posedge clk) disable iff (!rst_n) in_use == linked - COUNT_W'(free_valid))
  else $error("in-use count differs from the linked count");

  // OWNERSHIP
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> linked_map[free_desc])
  else $error("descriptor freed while not linked");

  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> !linked_map[alloc_desc] || (free_valid && (free_desc == alloc_desc)))
  else $error("descriptor allocated while linked");

  // OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n) act_push |-> act_push_ready)
  else $error("activation lost: output FIFO full");

  assert property (@(posedge clk) disable iff (!rst_n) rej_push |-> rej_push_ready)
  else $error("reject lost: output FIFO full");

  assert property (@(posedge clk) disable iff (!rst_n) drop_push |-> drop_push_ready)
  else $error("drop event lost: drop FIFO full");

  // Rejects of a queue in range owed to the counters
  count_t drops_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops_owed <= '0;
    end else begin
      drops_owed <= drops_owed + COUNT_W'(drop_push) - COUNT_W'(drop_taken);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) drops_owed == COUNT_W'(drop_count))
  else $error("drop FIFO holds %0d drops, %0d owed", drop_count, drops_owed);

  // FREE LIST
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (fresh != ALL_DESCRIPTORS) || (spare_count != '0) || free_valid)
  else $error("enqueue admitted with no descriptor to hand out");

  assert property (@(posedge clk) disable iff (!rst_n)
      (spare_count == '0) |-> (stored == '0) && !reading)
  else $error("prefetch buffer empty while the free FIFO holds descriptors");

  // POP
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> pop_depth != '0)
  else $error("pop of an empty queue");

  assert property (@(posedge clk) disable iff (!rst_n) pop_rsp_valid == fire_pipe[RSP_LATENCY-1])
  else $error("pop response not exactly %0d cycles after the request", RSP_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_rsp_valid |-> (pop_rsp.queue == queue_pipe[RSP_LATENCY-1])
                        && (pop_rsp.last == last_pipe[RSP_LATENCY-1]))
  else $error("pop response queue or last flag wrong");

  assert property (@(posedge clk) disable iff (!rst_n) pop_rsp_valid |-> !$isunknown(pop_rsp))
  else $error("pop response unknown");

  // RESET AND SWEEP
  assert property (@(posedge clk) disable iff (!rst_n) sys_ready |-> init_done)
  else $error("system ready before the descriptor store sweep ended");

  assert property (@(posedge clk) disable iff (!rst_n) !sys_ready |-> !enq_ready && !pop_req_ready)
  else $error("transfer accepted before the system is ready");

endmodule

// Formal harness for the descriptor store at the CBTM_FORMAL size.
module cbtm_desc_store_formal
  import cbtm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         ready_gate,     // holds off sys_ready after the sweep
    input logic         enq_valid,
    input logic [2:0]   enq_field,      // queue number, 4 to 7 out of range
    input logic         enq_long,       // length past LEN_MAX
    input logic         mark,           // the enqueue of this cycle carries the next token
    input logic         rej_ready,
    input logic         act_ready,
    input logic         drop_ready,
    input logic         pop_valid,
    input queue_t       pop_queue,
    input logic         commit_valid,
    input desc_commit_t commit,
    input count_t       shared_limit,
    input queue_t       tracked_queue
);

  localparam count_t ALL_DESCRIPTORS = COUNT_W'(NUM_DESCRIPTORS);
  localparam handle_t FIRST_HANDLE = 32'd1;
  localparam handle_t SECOND_HANDLE = 32'd2;
  localparam handle_t OTHER_HANDLE = 32'd0;

  typedef enum logic [1:0] {
    WAITING,
    OFFERED,
    INSIDE,
    GONE
  } token_state_e;

  // DUT
  cbtm_axis_if #(
      .DATA_W(64),
      .USER_W(1)
  ) enq ();
  cbtm_axis_if #(
      .DATA_W(64),
      .USER_W(1)
  ) rej ();
  cbtm_act_if act ();
  cbtm_pop_if pop ();
  cbtm_cfg_if cfg ();
  cbtm_time_if tm ();
  cbtm_count_if cnt ();

  handle_t       enq_handle;
  logic   [15:0] enq_queue;
  logic   [15:0] enq_len;

  assign enq_queue = 16'(enq_field);
  assign enq_len = enq_long ? 16'(LEN_MAX + 1) : 16'(LEN_MIN);

  assign enq.tvalid = enq_valid;
  assign enq.tdata = {enq_handle, enq_len, enq_queue};
  assign enq.tuser = '0;
  assign rej.tready = rej_ready;
  assign act.ready = act_ready;
  assign cnt.drop_ready = drop_ready;
  assign pop.req_valid = pop_valid;
  assign pop.req_queue = pop_queue;
  // Only the shared limit of the global settings reaches the store's control
  always_comb begin
    cfg.global_cfg = '0;
    cfg.global_cfg.shared_limit = shared_limit;
  end


  assign cfg.sys_ready = cfg.desc_init_done && ready_gate;
  assign cfg.desc_commit_valid = commit_valid;
  assign cfg.desc_commit = commit;
  assign tm.now = '0;
  assign tm.class_paused = '0;
  assign tm.stop = 1'b0;

  cbtm_desc_store u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .enq  (enq),
      .rej  (rej),
      .act  (act),
      .pop  (pop),
      .cfg  (cfg),
      .tm   (tm),
      .cnt  (cnt)
  );

  // INTERNAL PROBES
  logic           accept;
  queue_t         accept_queue;
  handle_t        accept_handle;
  desc_t          alloc_desc;
  logic           free_valid;
  desc_t          free_desc;
  count_t         pool_free;
  logic           enq_fire;
  logic           pop_fire;
  logic           offered_now;

  assign accept = u_dut.e1_accept;
  assign accept_queue = u_dut.e1_queue;
  assign accept_handle = u_dut.e1_handle;
  assign alloc_desc = u_dut.e1_desc;
  assign free_valid = u_dut.p1_valid;
  assign free_desc = u_dut.p1_desc;
  assign pool_free = (ALL_DESCRIPTORS - u_dut.u_free.fresh) + u_dut.u_free.stored
                   + COUNT_W'(u_dut.u_free.reading) + COUNT_W'(u_dut.u_free.spare_count);
  assign enq_fire = enq.tvalid && enq.tready;
  assign pop_fire = pop.req_valid && pop.req_ready;
  assign offered_now = u_dut.e1_enq_valid;

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  logic   [QUEUE_W-1:0] tracked_held;

  always_ff @(posedge clk) begin
    tracked_held <= tracked_queue;
  end

  always_comb begin
    if (started) begin
      assume (tracked_queue == tracked_held);
    end
  end

  // SHADOW STATE
  // Per-queue depth and the set of linked descriptors, kept from the
  // admission and free probes. An enqueue admitted in this cycle was
  // handshaken a cycle earlier, so it is ahead of a pop handshaken now.
  count_t depth          [NUM_QUEUES];
  logic   linked_map     [NUM_DESCRIPTORS];
  count_t linked;
  count_t depth_sum;
  count_t pop_depth;

  assign pop_depth = depth[pop_queue] + COUNT_W'(accept && (accept_queue == pop_queue));

  always_comb begin
    depth_sum = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      depth_sum = depth_sum + depth[q];
    end
  end

  // The pop client only asks for a queue that holds a descriptor
  always_comb begin
    assume (!pop_valid || (pop_depth != '0));
  end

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
      for (int q = 0; q < NUM_QUEUES; q++) begin
        depth[q] <= depth[q] + COUNT_W'(accept && (accept_queue == queue_t'(q)))
                  - COUNT_W'(pop_fire && (pop_queue == queue_t'(q)));
      end
    end
  end

  // TRACKED TOKENS
  // Two enqueues on the tracked queue carry handles 1 and 2, every other
  // enqueue carries handle 0. A token rejected at admission may be offered
  // again later.
  token_state_e first_state;
  token_state_e second_state;
  count_t       first_ahead;
  count_t       second_ahead;
  logic         first_offer;
  logic         second_offer;
  logic         first_in;
  logic         second_in;
  logic         first_pop;
  logic         second_pop;
  logic         tracked_pop;

  assign first_offer = enq_fire && mark && (first_state == WAITING)
                    && (enq_queue == 16'(tracked_queue));
  assign second_offer = enq_fire && mark && (first_state == INSIDE || first_state == GONE)
                     && (second_state == WAITING) && (enq_queue == 16'(tracked_queue));
  assign first_in = accept && (accept_handle == FIRST_HANDLE);
  assign second_in = accept && (accept_handle == SECOND_HANDLE);
  assign tracked_pop = pop_fire && (pop_queue == tracked_queue);

  // A token admitted now is taken by a pop in the same cycle when nothing is ahead
  assign first_pop = tracked_pop && (((first_state == INSIDE) && (first_ahead == '0))
                                  || (first_in && (depth[tracked_queue] == '0)));
  assign second_pop = tracked_pop && (((second_state == INSIDE) && (second_ahead == '0))
                                   || (second_in && (depth[tracked_queue] == '0)));

  always_comb begin
    if (first_offer) begin
      enq_handle = FIRST_HANDLE;
    end else if (second_offer) begin
      enq_handle = SECOND_HANDLE;
    end else begin
      enq_handle = OTHER_HANDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_state  <= WAITING;
      second_state <= WAITING;
      first_ahead  <= '0;
      second_ahead <= '0;
    end else begin
      if (first_offer) begin
        first_state <= OFFERED;
      end else if (first_state == OFFERED) begin
        if (!first_in) begin
          first_state <= WAITING;
        end else if (first_pop) begin
          first_state <= GONE;
        end else begin
          first_state <= INSIDE;
          first_ahead <= depth[tracked_queue] - COUNT_W'(tracked_pop);
        end
      end else if (first_pop) begin
        first_state <= GONE;
      end else if (first_state == INSIDE) begin
        first_ahead <= first_ahead - COUNT_W'(tracked_pop);
      end

      if (second_offer) begin
        second_state <= OFFERED;
      end else if (second_state == OFFERED) begin
        if (!second_in) begin
          second_state <= WAITING;
        end else if (second_pop) begin
          second_state <= GONE;
        end else begin
          second_state <= INSIDE;
          second_ahead <= depth[tracked_queue] - COUNT_W'(tracked_pop);
        end
      end else if (second_pop) begin
        second_state <= GONE;
      end else if (second_state == INSIDE) begin
        second_ahead <= second_ahead - COUNT_W'(tracked_pop);
      end
    end
  end

  // Pop results come back two cycles after the request
  logic   [1:0] fire_pipe;
  logic   [1:0] first_pipe;
  logic   [1:0] second_pipe;
  logic   [1:0] last_pipe;
  queue_t       queue_pipe  [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fire_pipe   <= '0;
      first_pipe  <= '0;
      second_pipe <= '0;
    end else begin
      fire_pipe   <= {fire_pipe[0], pop_fire};
      first_pipe  <= {first_pipe[0], first_pop};
      second_pipe <= {second_pipe[0], second_pop};
    end
  end

  always_ff @(posedge clk) begin
    last_pipe     <= {last_pipe[0], pop_depth == count_t'(1)};
    queue_pipe[0] <= pop_queue;
    queue_pipe[1] <= queue_pipe[0];
  end

  // DROP BALANCE
  // Rejects of a queue in range owed to the counters and not yet taken
  count_t drops_owed;
  logic   rej_in_range;

  assign rej_in_range = u_dut.e1_reject && u_dut.e1_range_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops_owed <= '0;
    end else begin
      drops_owed <= drops_owed + COUNT_W'(rej_in_range) - COUNT_W'(cnt.drop_valid && drop_ready);
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      // conservation
      ap_conserve : assert (pool_free + linked == ALL_DESCRIPTORS);
      ap_in_use : assert (cfg.desc_in_use == depth_sum);

      // ownership
      ap_free_linked : assert (!free_valid || linked_map[free_desc]);
      ap_alloc_unlinked : assert (!accept || !linked_map[alloc_desc]
                                  || (free_valid && (free_desc == alloc_desc)));

      // pop responses
      ap_rsp_timing : assert (pop.rsp_valid == fire_pipe[1]);
      ap_rsp_queue : assert (!pop.rsp_valid || (pop.rsp.queue == queue_pipe[1]));
      ap_rsp_last : assert (!pop.rsp_valid || (pop.rsp.last == last_pipe[1]));

      // tracked tokens leave exactly once and in order
      ap_first_once : assert (!pop.rsp_valid
                              || ((pop.rsp.handle == FIRST_HANDLE) == first_pipe[1]));
      ap_second_once : assert (!pop.rsp_valid
                               || ((pop.rsp.handle == SECOND_HANDLE) == second_pipe[1]));
      ap_order : assert (!second_pop || (first_state == GONE) || first_pop);
      ap_first_inside : assert ((first_state != INSIDE)
                                || (first_ahead < depth[tracked_queue]));

      // drop events
      ap_drop_room : assert (!rej_in_range || u_dut.drop_in_ready);
      ap_drop_balance : assert (drops_owed == COUNT_W'(u_dut.drop_count));
    end
  end

endmodule

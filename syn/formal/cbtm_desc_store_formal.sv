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
    input logic         pop_release,
    input desc_t        pop_link,       // taken as the head's link unless the head is last
    input logic         read_valid,
    input logic         read_urgent,
    input run_slot_t    read_slot,
    input run_number_t  read_run,
    input desc_t        read_desc,
    input more_t        read_behind,    // held to what the client may know by an assumption
    input logic         commit_valid,
    input desc_commit_t commit,
    input count_t       shared_limit,
    input queue_t       tracked_queue,
    input logic         dep_valid,      // departure report of a popped descriptor
    input queue_t       dep_queue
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
  assign cnt.dep_valid = dep_valid;
  assign cnt.dep_queue = dep_queue;
  assign cnt.dep_wire = '0;
  assign pop.req_valid = pop_valid;
  assign pop.req_queue = pop_queue;
  assign pop.req_kind = pop_release ? POP_RELEASE : POP_HEAD;
  assign pop.req_link = pop_link;
  assign pop.read_valid = read_valid;
  assign pop.read_urgent = read_urgent;
  assign pop.read_slot = read_slot;
  assign pop.read_run = read_run;
  assign pop.read_desc = read_desc;
  assign pop.read_behind = read_behind;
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
  logic           read_fire;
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
  assign read_fire = pop.read_valid && pop.read_ready;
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

  // SHADOW LISTS
  // An enqueue admitted in this cycle was handshaken a cycle earlier, so it is
  // ahead of a pop handshaken now.
  count_t  linked;
  count_t  depth_sum;
  logic    free_linked;
  logic    alloc_linked;
  count_t  pop_depth;
  desc_t   pop_head;
  handle_t pop_handle;
  len_t    pop_len;
  desc_t   pop_next;
  len_t    pop_next_len;
  handle_t read_handle;
  len_t    read_len;
  logic    read_linked;
  logic    read_has_next;
  desc_t   read_next;
  len_t    read_next_len;
  logic    read_has_second;
  desc_t   read_second;
  logic    read_link_hit;
  logic    read_second_hit;
  count_t  tracked_depth;
  logic    read1_valid;
  run_slot_t read1_slot;
  run_number_t read1_run;
  desc_t   read1_desc;
  more_t   read1_behind;

  cbtm_desc_store_shadow u_shadow (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (accept),
      .accept_queue (accept_queue),
      .accept_desc  (alloc_desc),
      .accept_handle(accept_handle),
      .accept_len   (u_dut.e1_len),
      .pop_fire     (pop_fire),
      .pop_queue    (pop_queue),
      .free_valid   (free_valid),
      .free_desc    (free_desc),
      .read_desc    (read1_desc),
      .probe_queue  (tracked_queue),
      .linked       (linked),
      .depth_sum    (depth_sum),
      .free_linked  (free_linked),
      .accept_linked(alloc_linked),
      .pop_depth    (pop_depth),
      .pop_head     (pop_head),
      .pop_handle   (pop_handle),
      .pop_len      (pop_len),
      .pop_next     (pop_next),
      .pop_next_len (pop_next_len),
      .read_handle  (read_handle),
      .read_len     (read_len),
      .read_linked  (read_linked),
      .read_has_next(read_has_next),
      .read_next    (read_next),
      .read_next_len(read_next_len),
      .read_has_second(read_has_second),
      .read_second  (read_second),
      .read_link_hit(read_link_hit),
      .read_second_hit(read_second_hit),
      .probe_depth  (tracked_depth)
  );

  // The pop client only asks for a queue that holds a descriptor, gives the
  // head's link with a release, reads a descriptor of a queue, and offers no
  // head pop in a cycle the store flags for a waiting urgent read.
  always_comb begin
    assume (!pop_valid || (pop_depth != '0));
    assume (!(pop_valid && !pop_release && pop.head_stall));
    assume (!(pop_valid && pop_release && (pop_depth > count_t'(1))) || (pop_link == pop_next));
    assume (!read1_valid || read_linked);
  end

`ifdef CBTM_SECOND_LINK
  // The client counts only descriptors that are behind the one it reads
  always_comb begin
    assume (!read1_valid || (read1_behind == '0) || read_has_next);
    assume (!read1_valid || (read1_behind <= more_t'(1)) || read_has_second);
  end
`endif

  // DEPARTURES
  // Popped descriptors not yet reported departed, per queue. A report only
  // comes for a queue with one outstanding.
  count_t outstanding[NUM_QUEUES];
  count_t outstanding_sum;
  count_t tracked_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        outstanding[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        outstanding[q] <= outstanding[q] + COUNT_W'(pop_fire && (pop_queue == queue_t'(q)))
                        - COUNT_W'(dep_valid && (dep_queue == queue_t'(q)));
      end
    end
  end

  always_comb begin
    outstanding_sum = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      outstanding_sum = outstanding_sum + outstanding[q];
    end
  end

  always_comb begin
    assume (!dep_valid || (outstanding[dep_queue] != '0));
  end

  // Depth limit of the tracked queue, zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_limit <= '0;
    end else if (cfg.desc_commit_valid && cfg.desc_commit_ready
                 && (cfg.desc_commit.queue == tracked_queue)) begin
      tracked_limit <= cfg.desc_commit.limit;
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
                                  || (first_in && (tracked_depth == '0)));
  assign second_pop = tracked_pop && (((second_state == INSIDE) && (second_ahead == '0))
                                   || (second_in && (tracked_depth == '0)));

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
          first_ahead <= tracked_depth - COUNT_W'(tracked_pop);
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
          second_ahead <= tracked_depth - COUNT_W'(tracked_pop);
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
  logic   [1:0] release_pipe;
  queue_t       queue_pipe  [2];
  desc_t        head_pipe;
  desc_t        link_pipe   [2];
  more_t        more_pipe   [2];
  count_t       depth_after;
  logic         read2_valid;
  run_slot_t    read2_slot;
  handle_t      read2_handle;
  logic         read2_has_next;
  desc_t        read2_next;
  run_number_t  read2_run;
  logic         read2_has_second;
  desc_t        read2_second;
  logic         read2_link_valid;
  logic         read2_second_valid;

  assign depth_after = pop_depth - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fire_pipe   <= '0;
      first_pipe  <= '0;
      second_pipe <= '0;
      read1_valid <= 1'b0;
      read2_valid <= 1'b0;
    end else begin
      fire_pipe   <= {fire_pipe[0], pop_fire};
      first_pipe  <= {first_pipe[0], first_pop};
      second_pipe <= {second_pipe[0], second_pop};
      read1_valid <= read_fire;
      read2_valid <= read1_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_pipe     <= {last_pipe[0], pop_depth == count_t'(1)};
    release_pipe  <= {release_pipe[0], pop_release};
    queue_pipe[0] <= pop_queue;
    queue_pipe[1] <= queue_pipe[0];
    head_pipe     <= pop_head;
    link_pipe[0]  <= pop_release ? pop_link : pop_next;
    link_pipe[1]  <= link_pipe[0];
    more_pipe[0]  <= (depth_after > count_t'(MORE_MAX)) ? more_t'(MORE_MAX)
                                                         : MORE_W'(depth_after);
    more_pipe[1]  <= more_pipe[0];
    read1_slot    <= read_slot;
    read1_run     <= read_run;
    read1_desc    <= read_desc;
    read1_behind  <= read_behind;
    read2_slot    <= read1_slot;
    read2_run     <= read1_run;
    read2_handle  <= read_handle;
    read2_has_next <= read_has_next;
    read2_next    <= read_next;
    read2_has_second <= read_has_second;
    read2_second  <= read_second;
    read2_link_valid <= (read1_behind != '0) || read_link_hit || read_second_hit;
    read2_second_valid <= (read1_behind > more_t'(1)) || read_second_hit;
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

  // SECOND LINK PROPERTIES
  // These run as a task of their own, so that each task keeps a cone of
  // logic that the bounded engine gets through within its time-out.
`ifdef CBTM_SECOND_LINK
  always_comb begin
    if (started && rst_n) begin
      ap_read_run : assert (!pop.read_rsp_valid || (pop.read_rsp.run == read2_run));
      ap_read_second : assert (!pop.read_rsp_valid || !read2_has_second
                               || (pop.read_rsp.second_link == read2_second));
      ap_read_link_valid : assert (!pop.read_rsp_valid
                                   || (pop.read_rsp.link_valid == read2_link_valid));
      ap_read_second_valid : assert (!pop.read_rsp_valid
                                     || (pop.read_rsp.second_valid == read2_second_valid));
      ap_read_valid_sound : assert (!pop.read_rsp_valid
                                    || ((!pop.read_rsp.link_valid || read2_has_next)
                                        && (!pop.read_rsp.second_valid || read2_has_second)));
    end
  end
`else
  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      // conservation
      ap_conserve : assert (pool_free + linked == ALL_DESCRIPTORS);
      ap_in_use : assert (cfg.desc_in_use == depth_sum + outstanding_sum);

      // depth limit, counting popped descriptors until their departure
      ap_limit_accept : assert (!(accept && (accept_queue == tracked_queue))
                                || (tracked_depth + outstanding[tracked_queue] < tracked_limit));
      ap_limit_reject : assert (!(u_dut.e1_reject && (u_dut.e1_reason == REJ_QUEUE_LIMIT)
                                  && (accept_queue == tracked_queue))
                                || (tracked_depth + outstanding[tracked_queue] >= tracked_limit));

      // ownership
      ap_free_linked : assert (!free_valid || free_linked);
      ap_free_head : assert (!free_valid || (free_desc == head_pipe));
      ap_alloc_unlinked : assert (!accept || !alloc_linked
                                  || (free_valid && (free_desc == alloc_desc)));

      // pop responses
      ap_rsp_timing : assert (pop.rsp_valid == fire_pipe[1]);
      ap_rsp_queue : assert (!pop.rsp_valid || (pop.rsp.queue == queue_pipe[1]));
      ap_rsp_last : assert (!pop.rsp_valid || (pop.rsp.last == last_pipe[1]));
      ap_rsp_released : assert (!pop.rsp_valid || (pop.rsp_released == release_pipe[1]));
      ap_rsp_more : assert (!pop.rsp_valid || (pop.rsp_more == more_pipe[1]));
      ap_rsp_link : assert (!pop.rsp_valid || pop.rsp.last || (pop.rsp_link == link_pipe[1]));

      // reads
      ap_read_gap : assert (!read_fire || !pop_fire || pop_release);
      ap_read_timing : assert (pop.read_rsp_valid == read2_valid);
      ap_read_record : assert (!pop.read_rsp_valid || ((pop.read_rsp.slot == read2_slot)
                                                       && (pop.read_rsp.handle == read2_handle)));
      ap_read_link : assert (!pop.read_rsp_valid || !read2_has_next
                             || (pop.read_rsp.link == read2_next));

      // tracked tokens leave exactly once and in order, and a release hides the handle
      ap_first_once : assert (!pop.rsp_valid || ((pop.rsp.handle == FIRST_HANDLE)
                                                 == (first_pipe[1] && !release_pipe[1])));
      ap_second_once : assert (!pop.rsp_valid || ((pop.rsp.handle == SECOND_HANDLE)
                                                  == (second_pipe[1] && !release_pipe[1])));
      ap_order : assert (!second_pop || (first_state == GONE) || first_pop);
      ap_first_inside : assert ((first_state != INSIDE)
                                || (first_ahead < tracked_depth));

      // drop events
      ap_drop_room : assert (!rej_in_range || u_dut.drop_in_ready);
      ap_drop_balance : assert (drops_owed == COUNT_W'(u_dut.drop_count));
    end
  end
`endif

endmodule

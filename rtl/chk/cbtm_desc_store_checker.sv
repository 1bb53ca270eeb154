// Descriptor store rules: conservation, ownership, queue contents and pop and read timing.
module cbtm_desc_store_checker
  import cbtm_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      sys_ready,
    input logic      init_done,
    input logic      enq_ready,
    input logic      pop_req_valid,
    input logic      pop_req_ready,
    input logic      head_stall,
    input pop_kind_e pop_req_kind,
    input queue_t    pop_req_queue,
    input desc_t     pop_req_link,
    input logic      pop_rsp_valid,
    input pop_rsp_t  pop_rsp,
    input logic      pop_rsp_released,
    input desc_t     pop_rsp_link,
    input more_t     pop_rsp_more,
    input logic      read_valid,
    input logic      read_urgent,
    input logic      read_ready,
    input run_slot_t read_slot,
    input run_number_t read_run,
    input desc_t     read_desc,
    input more_t     read_behind,
    input logic      read_rsp_valid,
    input read_rsp_t read_rsp,
    input count_t    in_use,
    input logic      dep_valid,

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
    input handle_t accept_handle,
    input len_t accept_len,
    input logic free_valid,
    input desc_t free_desc,
    input logic head_read,
    input logic ahead_read,
    input count_t fresh,
    input count_t stored,
    input logic reading,
    input logic [1:0] spare_count
);

  localparam count_t ALL_DESCRIPTORS = COUNT_W'(NUM_DESCRIPTORS);
  localparam count_t MORE_CAP = COUNT_W'(MORE_MAX);
  localparam int RSP_LATENCY = 2;

  typedef struct packed {
    queue_t  queue;
    logic    is_release;
    logic    last;
    desc_t   head;
    handle_t handle;
    len_t    len;
    desc_t   link;
    len_t    next_len;
    more_t   more;
  } pop_exp_t;

  typedef struct packed {
    run_slot_t   slot;
    run_number_t run;
    desc_t       desc;
    more_t       behind;
  } read_req_t;

  logic      pop_fire;
  logic      read_fire;
  logic      is_release;
  count_t    pool_free;
  count_t    linked;
  count_t    depth_sum;
  logic      free_linked;
  logic      alloc_linked;
  count_t    pop_depth;
  desc_t     pop_head;
  handle_t   pop_handle;
  len_t      pop_len;
  desc_t     pop_next;
  len_t      pop_next_len;
  handle_t   read_handle;
  len_t      read_len;
  logic      read_linked;
  logic      read_has_next;
  desc_t     read_next;
  len_t      read_next_len;
  logic      read_has_second;
  desc_t     read_second;
  logic      read_link_hit;
  logic      read_second_hit;
  count_t    depth_after;
  count_t    accept_depth;
  pop_exp_t  pop_exp;
  logic      pop_pipe_valid [RSP_LATENCY];
  pop_exp_t  pop_pipe       [RSP_LATENCY];
  logic      read1_valid;
  read_req_t read1;
  logic      read2_valid;
  read_rsp_t read2_exp;
  logic      read2_has_next;
  logic      read2_has_second;

  assign pop_fire = pop_req_valid && pop_req_ready;
  assign read_fire = read_valid && read_ready;
  assign is_release = (pop_req_kind == POP_RELEASE);
  assign pool_free = (ALL_DESCRIPTORS - fresh) + stored + COUNT_W'(reading) + COUNT_W'(spare_count);

  // SHADOW LISTS
  cbtm_desc_store_shadow u_shadow (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (accept),
      .accept_queue (accept_queue),
      .accept_desc  (alloc_desc),
      .accept_handle(accept_handle),
      .accept_len   (accept_len),
      .pop_fire     (pop_fire),
      .pop_queue    (pop_req_queue),
      .free_valid   (free_valid),
      .free_desc    (free_desc),
      .read_desc    (read1.desc),
      .probe_queue  (accept_queue),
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
      .probe_depth  (accept_depth)
  );

  // EXPECTED RESPONSES
  assign depth_after = pop_depth - 1'b1;

  always_comb begin
    pop_exp.queue = pop_req_queue;
    pop_exp.is_release = is_release;
    pop_exp.last = (depth_after == '0);
    pop_exp.head = pop_head;
    pop_exp.handle = is_release ? '0 : pop_handle;
    pop_exp.len = is_release ? '0 : pop_len;
    pop_exp.link = is_release ? pop_req_link : pop_next;
    pop_exp.next_len = (is_release || pop_exp.last) ? '0 : pop_next_len;
    pop_exp.more = (depth_after > MORE_CAP) ? more_t'(MORE_MAX) : MORE_W'(depth_after);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RSP_LATENCY; i++) begin
        pop_pipe_valid[i] <= 1'b0;
      end
      read1_valid <= 1'b0;
      read2_valid <= 1'b0;
    end else begin
      pop_pipe_valid[0] <= pop_fire;
      for (int i = 1; i < RSP_LATENCY; i++) begin
        pop_pipe_valid[i] <= pop_pipe_valid[i-1];
      end
      read1_valid <= read_fire;
      read2_valid <= read1_valid;
    end
  end

  always_ff @(posedge clk) begin
    pop_pipe[0] <= pop_exp;
    for (int i = 1; i < RSP_LATENCY; i++) begin
      pop_pipe[i] <= pop_pipe[i-1];
    end
    read1 <= '{slot: read_slot, run: read_run, desc: read_desc, behind: read_behind};
    read2_exp <= '{
        slot: read1.slot,
        run: read1.run,
        handle: read_handle,
        len: read_len,
        link: read_next,
        next_len: read_next_len,
        link_valid: (read1.behind != '0) || read_link_hit || read_second_hit,
        second_link: read_second,
        second_valid: (read1.behind > more_t'(1)) || read_second_hit
    };
    read2_has_next <= read_has_next;
    read2_has_second <= read_has_second;
  end

  // CONSERVATION
  // Descriptors popped and not yet reported departed stay in use
  count_t outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(pop_fire) - COUNT_W'(dep_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) dep_valid |-> outstanding != '0)
  else $error("departure reported with no descriptor popped");

  assert property (@(posedge clk) disable iff (!rst_n) pool_free + linked == ALL_DESCRIPTORS)
  else $error("free and linked descriptors do not add up to NUM_DESCRIPTORS");

  // A pop reaches the free list a cycle after its handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      in_use == linked - COUNT_W'(free_valid) + outstanding)
  else $error("in-use count differs from the linked and outstanding counts");

  assert property (@(posedge clk) disable iff (!rst_n) in_use == depth_sum + outstanding)
  else $error("in-use count differs from the queue depths and outstanding pops");

  // OWNERSHIP
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free_linked)
  else $error("descriptor freed while not linked");

  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> !alloc_linked || (free_valid && (free_desc == alloc_desc)))
  else $error("descriptor allocated while linked");

  assert property (@(posedge clk) disable iff (!rst_n) free_valid == pop_pipe_valid[0])
  else $error("free not one cycle after the pop handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> (free_desc == pop_pipe[0].head))
  else $error("freed descriptor %0d is not the queue's head %0d", free_desc, pop_pipe[0].head);

  // OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n) act_push |-> act_push_ready)
  else $error("activation lost: output FIFO full");

  assert property (@(posedge clk) disable iff (!rst_n) act_push == (accept && (accept_depth == '0)))
  else $error("activation differs from an admission to an empty queue");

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

  // POP CLIENT
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> pop_depth != '0)
  else $error("pop of an empty queue");

  // The last descriptor has no link to give, so its release link is not checked
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_fire && is_release && (pop_depth > count_t'(1)) |-> (pop_req_link == pop_next))
  else
    $error(
        "release of queue %0d gives link %0d, the head's link is %0d",
        pop_req_queue,
        pop_req_link,
        pop_next
    );

  // POP RESPONSES
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_rsp_valid == pop_pipe_valid[RSP_LATENCY-1])
  else $error("pop response not exactly %0d cycles after the request", RSP_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_rsp_valid |-> (pop_rsp.queue == pop_pipe[RSP_LATENCY-1].queue)
                        && (pop_rsp.last == pop_pipe[RSP_LATENCY-1].last)
                        && (pop_rsp_released == pop_pipe[RSP_LATENCY-1].is_release)
                        && (pop_rsp_more == pop_pipe[RSP_LATENCY-1].more))
  else $error("pop response queue, last flag, release flag or more wrong");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_rsp_valid |-> (pop_rsp.handle == pop_pipe[RSP_LATENCY-1].handle)
                        && (pop_rsp.len == pop_pipe[RSP_LATENCY-1].len)
                        && (pop_rsp.next_len == pop_pipe[RSP_LATENCY-1].next_len))
  else $error("pop response record differs from the queue's head");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_rsp_valid && !pop_rsp.last |-> (pop_rsp_link == pop_pipe[RSP_LATENCY-1].link))
  else $error("pop response link %0d, expected %0d", pop_rsp_link, pop_pipe[RSP_LATENCY-1].link);

  assert property (@(posedge clk) disable iff (!rst_n) pop_rsp_valid |-> !$isunknown(
      {pop_rsp, pop_rsp_released, pop_rsp_more}
  ))
  else $error("pop response unknown");

  // READS
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire |-> !(pop_fire && (pop_req_kind == POP_HEAD)))
  else $error("read taken with a head pop");

  assert property (@(posedge clk) disable iff (!rst_n) !(head_read && ahead_read))
  else $error("head pop and read on the record RAMs in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) read1_valid |-> read_linked)
  else $error("read of descriptor %0d, which is in no queue", read1.desc);

  assert property (@(posedge clk) disable iff (!rst_n) read_rsp_valid == read2_valid)
  else $error("read response not exactly 2 cycles after the read");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_rsp_valid |-> (read_rsp.slot == read2_exp.slot) && (read_rsp.run == read2_exp.run)
                         && (read_rsp.handle == read2_exp.handle) && (read_rsp.len == read2_exp.len))
  else $error("read response slot, run or record wrong");

  // The client may count only descriptors that are behind at the RAM access
  assert property (@(posedge clk) disable iff (!rst_n)
      read1_valid && (read1.behind != '0) |-> read_has_next)
  else $error("read of descriptor %0d claims a descriptor behind it, none is", read1.desc);

  assert property (@(posedge clk) disable iff (!rst_n)
      read1_valid && (read1.behind > more_t'(1)) |-> read_has_second)
  else $error("read of descriptor %0d claims two descriptors behind it, fewer are", read1.desc);

  assert property (@(posedge clk) disable iff (!rst_n)
      read_rsp_valid |-> (read_rsp.link_valid == read2_exp.link_valid)
                         && (read_rsp.second_valid == read2_exp.second_valid))
  else
    $error(
        "read response valid bits %0d %0d, expected %0d %0d",
        read_rsp.link_valid,
        read_rsp.second_valid,
        read2_exp.link_valid,
        read2_exp.second_valid
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      read_rsp_valid && read_rsp.link_valid |-> read2_has_next)
  else $error("read response marks a link valid with no descriptor behind");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_rsp_valid && read_rsp.second_valid |-> read2_has_second)
  else $error("read response marks a second link valid with fewer than two behind");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_rsp_valid && read2_has_second |-> (read_rsp.second_link == read2_exp.second_link))
  else
    $error(
        "read response second link %0d, expected %0d", read_rsp.second_link, read2_exp.second_link
    );

  // A link is defined once a descriptor is behind, written up to the read's RAM cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      read_rsp_valid && read2_has_next |-> (read_rsp.link == read2_exp.link)
                                           && (read_rsp.next_len == read2_exp.next_len))
  else $error("read response link %0d, expected %0d", read_rsp.link, read2_exp.link);

  // An urgent read that waited is taken in the next cycle, which is flagged
  // on head_stall and carries no head pop
  logic urgent_waited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      urgent_waited <= 1'b0;
    end else begin
      urgent_waited <= read_valid && read_urgent && !read_ready && sys_ready;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) head_stall == urgent_waited)
  else $error("head_stall does not follow the urgent read that waited");

  assert property (@(posedge clk) disable iff (!rst_n)
      urgent_waited && read_valid && sys_ready |-> read_ready)
  else $error("an urgent read waited two cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_stall |-> !(pop_req_valid && pop_req_kind == POP_HEAD))
  else $error("head pop offered while head_stall is high");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_req_valid && sys_ready |-> pop_req_ready)
  else $error("pop request refused after the sweep");

  // RESET AND SWEEP
  assert property (@(posedge clk) disable iff (!rst_n) sys_ready |-> init_done)
  else $error("system ready before the descriptor store sweep ended");

  assert property (@(posedge clk) disable iff (!rst_n)
      !sys_ready |-> !enq_ready && !pop_req_ready && !read_ready)
  else $error("transfer accepted before the system is ready");

endmodule

// Reference lists of the descriptor store, shared by its checker and its formal harness.
module cbtm_desc_store_shadow
  import cbtm_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    accept,         // admitted now, handshaken in the previous cycle
    input  queue_t  accept_queue,
    input  desc_t   accept_desc,
    input  handle_t accept_handle,
    input  len_t    accept_len,
    input  logic    pop_fire,       // handshaken now, ordered after the admission
    input  queue_t  pop_queue,
    input  logic    free_valid,
    input  desc_t   free_desc,
    input  desc_t   read_desc,      // a read in the cycle of its RAM access
    input  queue_t  probe_queue,
    output count_t  linked,
    output count_t  depth_sum,
    output logic    free_linked,
    output logic    accept_linked,
    output count_t  pop_depth,      // before the pop
    output desc_t   pop_head,
    output handle_t pop_handle,
    output len_t    pop_len,
    output desc_t   pop_next,       // meaningful when pop_depth exceeds one
    output len_t    pop_next_len,
    output handle_t read_handle,
    output len_t    read_len,
    output logic    read_linked,
    output logic    read_has_next,
    output desc_t   read_next,
    output len_t    read_next_len,
    output logic    read_has_second,
    output desc_t   read_second,
    output logic    read_link_hit,  // its link is written in this cycle
    output logic    read_second_hit,  // its second link is written in this cycle
    output count_t  probe_depth
);

  count_t  depth                                                     [     NUM_QUEUES];
  desc_t   head                                                      [     NUM_QUEUES];
  desc_t   tail                                                      [     NUM_QUEUES];
  desc_t   tail_before                                               [     NUM_QUEUES];
  logic    linked_map                                                [NUM_DESCRIPTORS];
  handle_t rec_handle                                                [NUM_DESCRIPTORS];
  len_t    rec_len                                                   [NUM_DESCRIPTORS];
  logic    has_next                                                  [NUM_DESCRIPTORS];
  desc_t   next                                                      [NUM_DESCRIPTORS];
  len_t    next_len                                                  [NUM_DESCRIPTORS];
  logic    has_second                                                [NUM_DESCRIPTORS];
  desc_t   second                                                    [NUM_DESCRIPTORS];

  logic    accept_links;  // the admission goes behind a queue's tail
  logic    accept_seconds;  // ... and two places behind the tail before it
  logic    pop_here;
  logic    pop_behind;

  // LOOKUPS
  assign accept_links = accept && (depth[accept_queue] != '0);
  assign accept_seconds = accept && (depth[accept_queue] > count_t'(1));
  assign pop_here = accept && (accept_queue == pop_queue);
  assign pop_behind = pop_here && (depth[pop_queue] == count_t'(1));
  assign read_link_hit = accept_links && (tail[accept_queue] == read_desc);
  assign read_second_hit = accept_seconds && (tail_before[accept_queue] == read_desc);

  assign pop_depth = depth[pop_queue] + COUNT_W'(pop_here);
  assign pop_head = (depth[pop_queue] == '0) ? accept_desc : head[pop_queue];
  assign pop_handle = (depth[pop_queue] == '0) ? accept_handle : rec_handle[pop_head];
  assign pop_len = (depth[pop_queue] == '0) ? accept_len : rec_len[pop_head];
  assign pop_next = pop_behind ? accept_desc : next[pop_head];
  assign pop_next_len = pop_behind ? accept_len : next_len[pop_head];

  assign read_handle = rec_handle[read_desc];
  assign read_len = rec_len[read_desc];
  assign read_linked = linked_map[read_desc];
  assign read_has_next = has_next[read_desc] || read_link_hit;
  assign read_next = read_link_hit ? accept_desc : next[read_desc];
  assign read_next_len = read_link_hit ? accept_len : next_len[read_desc];
  assign read_has_second = has_second[read_desc] || read_second_hit;
  assign read_second = read_second_hit ? accept_desc : second[read_desc];

  assign free_linked = linked_map[free_desc];
  assign accept_linked = linked_map[accept_desc];
  assign probe_depth = depth[probe_queue];

  always_comb begin
    depth_sum = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      depth_sum = depth_sum + depth[q];
    end
  end

  // CONTROL STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      linked <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        depth[q] <= '0;
      end
      for (int d = 0; d < NUM_DESCRIPTORS; d++) begin
        linked_map[d] <= 1'b0;
        has_next[d]   <= 1'b0;
        has_second[d] <= 1'b0;
      end
    end else begin
      linked <= linked + COUNT_W'(accept) - COUNT_W'(free_valid);
      if (accept) begin
        has_next[accept_desc]   <= 1'b0;
        has_second[accept_desc] <= 1'b0;
      end
      if (accept_links) begin
        has_next[tail[accept_queue]] <= 1'b1;
      end
      if (accept_seconds) begin
        has_second[tail_before[accept_queue]] <= 1'b1;
      end
      if (free_valid) begin
        linked_map[free_desc] <= 1'b0;
      end
      if (accept) begin
        linked_map[accept_desc] <= 1'b1;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        depth[q] <= depth[q] + COUNT_W'(accept && (accept_queue == queue_t'(q)))
                  - COUNT_W'(pop_fire && (pop_queue == queue_t'(q)));
      end
    end
  end

  // LISTS
  // The pop is applied after the admission, so it moves a head that the
  // admission has just set.
  always_ff @(posedge clk) begin
    if (accept) begin
      rec_handle[accept_desc] <= accept_handle;
      rec_len[accept_desc] <= accept_len;
      tail[accept_queue] <= accept_desc;
      tail_before[accept_queue] <= tail[accept_queue];
      if (accept_seconds) begin
        second[tail_before[accept_queue]] <= accept_desc;
      end
      if (accept_links) begin
        next[tail[accept_queue]] <= accept_desc;
        next_len[tail[accept_queue]] <= accept_len;
      end else begin
        head[accept_queue] <= accept_desc;
      end
    end
    if (pop_fire && (pop_depth > count_t'(1))) begin
      head[pop_queue] <= pop_next;
    end
  end

endmodule

// Checkers bound to the scheduler and its class heaps.
bind cbtm_sched cbtm_sched_checker u_sched_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .ins_valid   (ins.valid),
    .ins_ready   (ins.ready),
    .ins_queue   (ins.data.entry.queue),
    .ins_class   (ins.data.entry.cls),
    .ins_tie     (ins.data.tie),
    .picked_valid(picked.valid),
    .picked_ready(picked.ready),
    .picked_data (picked.data.entry),
    .class_paused(tm.class_paused),
    .heap_insert (heap_insert),
    .heap_extract(heap_extract),
    .root_valid  (root_valid),
    .root_due    (root_due),
    .root_tie    (root_tie)
);

// The picked channel is a peek interface, so the stream handshake checker is
// not bound to it. The scheduler checker holds its rules.

bind cbtm_sched_heap cbtm_sched_heap_checker #(
    .LEVELS(LEVELS)
) u_heap_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .extract        (extract),
    .root_valid     (root_valid),
    .leaf_insert    (stage_op[LEVELS-1] == OP_INSERT),
    .leaf_full      (stage_held[LEVELS-1] == 2'd2),
    .root_full      (root_held == 2'd2),
    .root_delete    (stage_op[0] == OP_DELETE),
    .root_write     (write_en[0]),
    .root_key       (root.item[0].key),
    .root_second_key(root.item[1].key),
    .next_root_key  (write_node[0].item[0].key),
    .write_en       (write_en),
    .write_held     (write_held),
    .write_node     (write_node),
    .next_op        (next_op),
    .next_item      (next_item)
);

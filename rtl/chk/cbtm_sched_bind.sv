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
    .clk             (clk),
    .rst_n           (rst_n),
    .extract         (extract),
    .root_valid      (root_valid),
    .leaf_insert     (stage_op[LEVELS-1] == OP_INSERT),
    .leaf_full       (stage_held[LEVELS-1] == 2'd2),
    .root_held       (root_held),
    .root_keys       ({root_item[3].key, root_item[2].key, root_item[1].key, root_item[0].key}),
    .root_delete     (stage_op[0] == OP_DELETE),
    .next_root_key   (root_write_item[0].key),
    .root_last_key   (root_write_item[3].key),
    .root_next_op    (next_op[0]),
    .root_carried_key(next_item[0].key),
    .write_en        (write_en),
    .stage_op        (stage_op),
    .stage_held      (stage_held),
    .write_node      (write_node),
    .next_op         (next_op),
    .next_item       (next_item)
);

// Checkers bound to the timing wheel.
bind cbtm_wheel cbtm_wheel_checker #(
    .NUM_NODES(NUM_NODES)
) u_wheel_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ins_valid          (ins.valid),
    .ins_ready          (ins.ready),
    .ins_node           (NODE_W'(ins.data.queue)),
    .ins_node_valid     (32'(ins.data.queue) < unsigned'(NUM_NODES)),
    .released_valid     (released.valid),
    .released_ready     (released.ready),
    .released_node      (NODE_W'(released.data.queue)),
    .released_eligible  (released.data.eligible),
    .now                (tm.now),
    .release_lead       (cfg.global_cfg.release_lead),
    .scan_release       (release_valid),
    .scan_slot          (release_slot),
    .scan_point         (scan_point),
    .scan_word_index    (u_scan.word_index),
    .scan_word_bits     (u_scan.word_bits),
    .scan_bitmap_word   (u_scan.bitmap[u_scan.word_index]),
    .scan_summary       (u_scan.summary),
    .scan_jump          (u_scan.jump_target || u_scan.jump_commit),
    .scan_jump_words    (u_scan.jump_target ? u_scan.target_words : {1'b0, u_scan.insert_ahead}),
    .scan_commit        (commit),
    .scan_commit_word   (u_scan.insert_word),
    .stage0_valid       (stage0_valid),
    .stage0_point       (stage0_entry.eligible[cbtm_pkg::TIME_W-1:cbtm_pkg::WHEEL_SLOT_SHIFT]),
    .stage0_to_level0   (stage0_to_level0),
    .stage0_to_level1   (stage0_to_level1),
    .stage0_to_level2   (stage0_to_level2),
    .level1_insert_valid(level1_take_cascade || level1_take_direct),
    .level1_from_cascade(level1_take_cascade),
    .level2_cascade_slot(level2_cascade_slot),
    .level1_point       (level1_point),
    .level2_point       (level2_point),
    .level0_from_cascade(level0_take_cascade),
    .level1_cascade_slot(level1_cascade_ebits),
    .level1_cascade_late(level1_cascade_late),
    .list_valid         (list_valid),
    .list_stored        (u_drain.u_lists.stored)
);

bind cbtm_wheel cbtm_handshake_checker #(
    .WIDTH($bits(cbtm_pkg::entry_t))
) u_ins_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ins.valid),
    .ready(ins.ready),
    .data (ins.data)
);

bind cbtm_wheel cbtm_handshake_checker #(
    .WIDTH($bits(cbtm_pkg::entry_t))
) u_released_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(released.valid),
    .ready(released.ready),
    .data (released.data)
);

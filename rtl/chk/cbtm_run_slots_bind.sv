// Checker bound to the run slots.
bind cbtm_run_slots cbtm_run_slots_checker #(
    .KEYS   (RUN_KEYS),
    .KEYED_W($bits(slot_keyed[0]))
) u_run_slots_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .active         (run.active),
    .stopping       (slot_stopping),
    .queue          (run.queue),
    .outstanding    (slot_out_flat),
    .alloc_valid    (alloc_valid),
    .alloc_slot     (alloc_slot),
    .pick           (pick),
    .pick_slot      (best_slot),
    .pick_head_valid(head_valid[best_slot]),
    .depart_valid   (depart_valid),
    .depart_slot    (depart_slot),
    .handback_valid (handback_valid),
    .handback_slot  (handback_slot),
    .end_valid      (end_valid),
    .end_ready      (end_ready),
    .end_slot       (end_slot),
    .read_valid     (read_valid),
    .read_ready     (read_ready),
    .read_rsp_valid (read_rsp_valid),
    .pick_rsp_valid (pick_rsp_valid),
    .pick_rsp_slot  (pick_rsp_slot),
    .keyed          (slot_keyed),
    .now            (now),
    .best_valid     (best_valid),
    .best_due       (best_due),
    .rank_offset    (TIME_W'($unsigned(rank_due)))
);

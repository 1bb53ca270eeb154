// Checkers bound to the dispatch unit.
bind cbtm_dispatch cbtm_dispatch_checker u_dispatch_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .now           (tm.now),
    .lookahead     (cfg.global_cfg.lookahead),
    .class_paused  (tm.class_paused),
    .stop          (tm.stop),
    .disp_valid    (disp.tvalid),
    .disp_ready    (disp.tready),
    .stamp         (stamp),
    .eligible      (out_entry.eligible),
    .cls           (out_entry.cls),
    .group         (out_entry.group),
    .group_enable  (u_stamp.cur.enable),
    .fb_valid      (fb.valid),
    .release_credit(fb.release_credit),
    .upd_valid     (written_valid),
    .upd_group     (grp.upd_group),
    .upd_eligible  (grp.upd_eligible),
    .update_valid  (grp.upd_valid),
    .rsp_valid     (grp.rsp_valid),
    .rsp_pending   (grp.rsp_pending),
    .pop_queue     (u_command.pop_head.queue),
    .entry_queue   (u_command.command_head.pick.entry.queue),
    .entry_queue_out(out_entry.queue),
    .handle_out    (out_handle),
    .pop_compare   (u_command.pop_take),
    .picked_valid  (fire),
    .picked_ready  (1'b1),
    .picked_data   (pick_data),
    .pop_valid     (pop.req_valid),
    .return_valid  (returned.valid),
    .return_ready  (returned.ready),
    .return_data   (returned.data),
    .next_valid    (next_valid),
    .chain         (u_stamp.chain),
    .chain_match   (u_stamp.chain_match)
);

bind cbtm_dispatch cbtm_handshake_checker #(
    .WIDTH(256)
) u_disp_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(disp.tvalid),
    .ready(disp.tready),
    .data ({disp.tdata, disp.tuser})
);

bind cbtm_dispatch cbtm_handshake_checker #(
    .WIDTH($bits(cbtm_pkg::queue_t))
) u_pop_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(pop.req_valid),
    .ready(pop.req_ready),
    .data (pop.req_queue)
);

bind cbtm_dispatch cbtm_handshake_checker #(
    .WIDTH($bits(cbtm_pkg::return_t))
) u_return_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(returned.valid),
    .ready(returned.ready),
    .data (returned.data)
);

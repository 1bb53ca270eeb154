// Checkers bound to the group limiter.
bind cbtm_group cbtm_group_checker u_group_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .check_valid  (grp.check_valid),
    .rsp_valid    (grp.rsp_valid),
    .hold         (grp.hold),
    .idle         (grp.idle),
    .commit_write (commit_write),
    .init_done    (init_done),
    .upd_valid    (grp.upd_valid),
    .direct_fire  (direct.valid && direct.ready),
    .released_fire(released.valid && released.ready),
    .sched_valid  (to_sched.valid)
);

bind cbtm_group cbtm_handshake_checker #(
    .WIDTH($bits(cbtm_pkg::sched_entry_t))
) u_to_sched_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(to_sched.valid),
    .ready(to_sched.ready),
    .data (to_sched.data)
);

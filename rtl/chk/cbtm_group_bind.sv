// Checkers bound to the group limiter.
bind cbtm_group cbtm_group_checker u_group_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .check_valid     (grp.check_valid),
    .check_group     (grp.check_group),
    .rsp_valid       (grp.rsp_valid),
    .commit_write    (commit_write),
    .depart_write    (depart_write),
    .applied_valid   (applied_valid),
    .applied_group   (applied_group),
    .applied_idle    (u_commit.idle[applied_group]),
    .init_done       (init_done),
    .direct_fire     (direct.valid && direct.ready),
    .released_fire   (released.valid && released.ready),
    .park_valid      (u_park.admit_go),
    .park_queue      (u_park.admit_op_queue),
    .park_list       (u_park.admit_list_5),
    .unpark_valid    (u_park.return_go),
    .unpark_queue    (u_park.return_head_5),
    .unpark_list     (u_park.return_list_5),
    .nonempty        (nonempty),
    .added_admit     (admit_added),
    .added_return    (admit_readded),
    .retired         (admit_retired),
    .arm_first_valid (u_timer.admit_push),
    .arm_first_group (u_timer.admit_group),
    .arm_second_valid(u_timer.return_push),
    .arm_second_group(u_timer.return_group),
    .fire_valid      (timer_valid),
    .fire_group      (timer_group)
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

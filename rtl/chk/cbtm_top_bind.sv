// Checkers bound to the top level.
bind cbtm_top cbtm_location_checker u_location_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .form_wheel_valid(to_wheel.valid),
    .form_wheel_ready(to_wheel.ready),
    .form_wheel_queue(to_wheel.data.queue),
    .form_group_valid(to_group.valid),
    .form_group_ready(to_group.ready),
    .form_group_queue(to_group.data.queue),
    .pick_valid      (picked.valid),
    .pick_ready      (picked.ready),
    .pick_queue      (picked.data.entry.queue),
    .return_valid    (returned.valid),
    .return_ready    (returned.ready),
    .return_queue    (returned.data.item.entry.queue),
    .feedback_valid  (fb.valid),
    .feedback_queue  (fb.data.queue)
);

// Checkers bound to the wire-time and pause unit.
bind cbtm_wire cbtm_wire_checker u_wire_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .now          (now),
    .wire_free    (wire_free),
    .wire_ahead   (wire_ahead),
    .launch_valid (wire_link.launch_valid),
    .launch_time  (wire_link.launch_time),
    .reserve_valid(wire_link.reserve_valid),
    .pending      (pending_now)
);

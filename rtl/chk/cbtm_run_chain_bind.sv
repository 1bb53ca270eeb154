// Checker bound to every run chain.
bind cbtm_run_chain cbtm_run_chain_checker u_run_chain_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .load           (load),
    .step           (step),
    .load_q         (load_q),
    .valid          (valid_q),
    .stepped        (stepped_q),
    .tau_q          (tau_q),
    .point          (point_q),
    .eligible       (eligible_q),
    .eligible_tau   (eligible_tau_q),
    .gap            (gap_q),
    .departure_bound(bound_q),
    .due_valid      (due_valid)
);

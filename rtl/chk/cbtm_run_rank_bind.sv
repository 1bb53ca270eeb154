// Checker bound to the run slot ranking.
bind cbtm_run_rank cbtm_run_rank_checker u_run_rank_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .offer       (offer),
    .cls         (cls),
    .due         (due),
    .second_offer(second_offer),
    .second_due  (second_due),
    .pick        (pick),
    .best_valid  (best_valid),
    .best_slot   (best_slot),
    .best_class  (best_class),
    .best_due    (best_due)
);

// Checker bound to every run slot ring.
bind cbtm_run_ring cbtm_run_ring_checker u_run_ring_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .finish      (finish),
    .idle        (idle),
    .pick        (pick),
    .head_valid  (head_valid),
    .depart      (depart),
    .rewind      (rewind),
    .rewind_index(rewind_index),
    .read_valid  (read_valid),
    .read_append (read_append),
    .answered    (flight_1.valid),
    .own_response(read_rsp_valid && read_rsp.slot == slot),
    .more_valid  (more_valid),
    .pops_open   (pops_open),
    .departed    (departed),
    .picked      (picked),
    .popped      (popped),
    .written     (written)
);

// Checkers bound to the descriptor store.
bind cbtm_desc_store cbtm_desc_store_checker u_desc_store_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .sys_ready     (cfg.sys_ready),
    .init_done     (cfg.desc_init_done),
    .enq_ready     (enq.tready),
    .pop_req_valid (pop.req_valid),
    .pop_req_ready (pop.req_ready),
    .head_stall    (pop.head_stall),
    .pop_req_kind  (pop.req_kind),
    .pop_req_queue (pop.req_queue),
    .pop_req_link  (pop.req_link),
    .pop_rsp_valid (pop.rsp_valid),
    .pop_rsp       (pop.rsp),
    .pop_rsp_released(pop.rsp_released),
    .pop_rsp_link  (pop.rsp_link),
    .pop_rsp_more  (pop.rsp_more),
    .read_valid    (pop.read_valid),
    .read_urgent   (pop.read_urgent),
    .read_ready    (pop.read_ready),
    .read_slot     (pop.read_slot),
    .read_run      (pop.read_run),
    .read_desc     (pop.read_desc),
    .read_behind   (pop.read_behind),
    .read_rsp_valid(pop.read_rsp_valid),
    .read_rsp      (pop.read_rsp),
    .in_use        (cfg.desc_in_use),
    .dep_valid     (cnt.dep_valid),
    .act_push      (e1_accept && e1_empty),
    .act_push_ready(act_in_ready),
    .rej_push      (e1_reject),
    .rej_push_ready(rej_in_ready),
    .drop_push      (e1_reject && e1_range_ok),
    .drop_push_ready(drop_in_ready),
    .drop_taken     (cnt.drop_valid && cnt.drop_ready),
    .drop_count     (drop_count),
    .accept        (e1_accept),
    .accept_queue  (e1_queue),
    .alloc_desc    (e1_desc),
    .accept_handle (e1_handle),
    .accept_len    (e1_len),
    .free_valid    (p1_valid),
    .free_desc     (p1_desc),
    .head_read     (p1_head),
    .ahead_read    (r1_valid),
    .fresh         (u_free.fresh),
    .stored        (u_free.stored),
    .reading       (u_free.reading),
    .spare_count   (u_free.spare_count)
);

bind cbtm_desc_store cbtm_handshake_checker #(
    .WIDTH(64)
) u_rej_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rej.tvalid),
    .ready(rej.tready),
    .data (rej.tdata)
);

bind cbtm_desc_store cbtm_handshake_checker #(
    .WIDTH($bits(cbtm_pkg::act_t))
) u_act_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(act.valid),
    .ready(act.ready),
    .data (act.data)
);

bind cbtm_desc_store cbtm_handshake_checker #(
    .WIDTH(cbtm_pkg::QUEUE_W)
) u_pop_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(pop.req_valid),
    .ready(pop.req_ready),
    .data (pop.req_queue)
);

bind cbtm_desc_store cbtm_handshake_checker #(
    .WIDTH(cbtm_pkg::QUEUE_W)
) u_drop_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cnt.drop_valid),
    .ready(cnt.drop_ready),
    .data (cnt.drop_queue)
);

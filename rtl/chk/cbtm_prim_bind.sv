// Checkers bound to the shared primitives.
bind cbtm_fifo cbtm_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count(count)
);

bind cbtm_fifo cbtm_handshake_checker #(
    .WIDTH(WIDTH)
) u_out_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data(out_data)
);

bind cbtm_skid cbtm_handshake_checker #(
    .WIDTH(WIDTH)
) u_out_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data(out_data)
);

bind cbtm_fifo_ram cbtm_fifo_ram_checker #(
    .DEPTH(DEPTH)
) u_fifo_ram_checker (
    .clk(clk),
    .rst_n(rst_n),
    .held(held),
    .read_pending(read_pending),
    .bypass(bypass),
    .ram_write(ram_write),
    .ram_read(ram_read),
    .wr_addr(wr_addr),
    .rd_addr(rd_addr),
    .ram_count(ram_count),
    .out_valid(out_valid),
    .count(count)
);

// Checker binds for the common library

bind hn_fifo hn_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .level(level)
);

bind hn_skid hn_skid_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .skid_valid_q(skid_valid_q)
);

bind hn_rr_arb hn_rr_arb_checker #(
    .N(N)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .advance(advance),
    .grant(grant)
);

bind hn_reset_sync hn_reset_sync_checker u_checker (
    .clk(clk),
    .rst_n_async(rst_n_async),
    .rst_n_sync(rst_n_sync)
);

bind hn_pointer_skid hn_pointer_skid_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .entry_valid_q(entry_valid_q),
    .write_ptr_q(write_ptr_q),
    .read_ptr_q(read_ptr_q)
);

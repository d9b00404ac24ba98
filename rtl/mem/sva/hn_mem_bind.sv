// Checker binds for the memory wrappers

bind hn_sram_sp hn_sram_sp_checker #(
    .ROWS (ROWS),
    .WIDTH(WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .write(write),
    .rdata_valid(rdata_valid),
    .sleep_req(sleep_req),
    .sleep_ack(sleep_ack),
    .awake(awake)
);

bind hn_rf_1r1w hn_rf_1r1w_checker #(
    .ROWS (ROWS),
    .WIDTH(WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .rd_valid(rd_valid)
);

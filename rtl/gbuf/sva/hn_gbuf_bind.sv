// Global buffer checker bind

bind hn_gbuf hn_gbuf_checker #(
    .PORTS(PORTS)
) u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .port_req_valid        (port_req_valid),
    .port_req_ready        (port_req_ready),
    .port_req              (port_req),
    .port_rsp_valid        (port_rsp_valid),
    .power_gbuf_sleep_req  (power_gbuf_sleep_req),
    .gbuf_power_awake      (gbuf_power_awake),
    .bank_port_grant       (bank_port_grant),
    .bank_req_valid_q1     (bank_req_valid_q1),
    .bank_sleep_ack        (bank_sleep_ack),
    .gbuf_regs_access_count(gbuf_regs_access_count)
);

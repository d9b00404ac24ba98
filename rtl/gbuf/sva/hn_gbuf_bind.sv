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
    .port_rsp_data         (port_rsp_data),
    .port_rsp_error        (port_rsp_error),
    .port_rsp_location     (port_rsp_location),
    .power_gbuf_sleep_req  (power_gbuf_sleep_req),
    .gbuf_power_awake      (gbuf_power_awake),
    .gbuf_power_bank_demand(gbuf_power_bank_demand),
    .bank_open             (bank_open),
    .bank_port_grant       (bank_port_grant),
    .bank_req_valid_q1     (bank_req_valid_q1),
    .bank_port_valid_q1    (bank_port_valid_q1),
    .bank_write_q1         (bank_write_q1),
    .bank_row_q1           (bank_row_q1),
    .bank_code_q1          (bank_code_q1),
    .bank_sleep_ack        (bank_sleep_ack),
    .bank_rdata_valid      (bank_rdata_valid),
    .bank_rdata            (bank_rdata),
    .bank_valid_q4         (bank_valid_q4),
    .bank_data_q4          (bank_data_q4),
    .bank_corrected_q4     (bank_corrected_q4),
    .bank_uncorrectable_q4 (bank_uncorrectable_q4),
    .bank_syndrome_q4      (bank_syndrome_q4),
    .bank_row_q4           (bank_row_q4),
    .clear_write           (clear_write),
    .ecc_enable_q          (ecc_enable_q),
    .inject_armed_q        (inject_armed_q),
    .inject_q              (inject_q),
    .inject_take           (inject_take),
    .gbuf_regs_access_count(gbuf_regs_access_count),
    .gbuf_regs_inject_taken(gbuf_regs_inject_taken),
    .gbuf_regs_ecc_event   (gbuf_regs_ecc_event),
    .gbuf_regs_clearing    (gbuf_regs_clearing)
);

bind hn_gbuf_ecc_report hn_gbuf_ecc_report_checker #(
    .SOURCES(SOURCES)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .source_valid   (source_valid),
    .source_fault   (source_fault),
    .pending_valid_q(pending_valid_q),
    .report_valid   (report_valid),
    .report         (report)
);

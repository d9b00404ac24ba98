// Checker binds for the networks and feeders

bind hn_router hn_router_checker #(
    .ROW        (ROW),
    .COL        (COL),
    .LOCAL_PORTS(LOCAL_PORTS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .cfg_load       (cfg_load),
    .cfg_route      (cfg_route),
    .in_valid       (in_valid),
    .in_ready       (in_ready),
    .in_flit        (in_flit),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_flit       (out_flit),
    .active_select_q(active_select_q),
    .legal_source   (legal_source),
    .active_valid_q (active_valid_q),
    .active_parity_q(active_parity_q),
    .output_sent_q  (output_sent_q),
    .input_pop      (input_pop),
    .input_done_q   (input_done_q),
    .head_valid     (head_valid),
    .head_flit      (head_flit),
    .table_switch   (table_switch)
);

bind hn_mesh hn_mesh_checker #(
    .MESH_DIM(MESH_DIM)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .cfg_valid (cfg_valid),
    .cfg_ready (cfg_ready),
    .cfg       (cfg),
    .west_valid(west_valid),
    .west_ready(west_ready),
    .east_valid(east_valid),
    .east_ready(east_ready)
);

bind hn_feeder hn_feeder_checker #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .ROW_WORDS (ROW_WORDS)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .flush              (flush),
    .start              (start),
    .busy               (busy),
    .gbuf_valid         (gbuf_valid),
    .gbuf_ready         (gbuf_ready),
    .gbuf_req           (gbuf_req),
    .rsp_valid          (rsp_valid),
    .rsp_error          (rsp_error),
    .rsp_location       (rsp_location),
    .layer_parity       (layer_parity),
    .ecc_valid          (ecc_valid),
    .ecc_fault          (ecc_fault),
    .mesh_valid         (mesh_valid),
    .mesh_ready         (mesh_ready),
    .mesh_flit          (mesh_flit),
    .delay_push         (delay_push),
    .fifo_in_ready      (fifo_in_ready),
    .delay_valid_q      (delay_valid_q),
    .delay_pad          (delay_out.pad),
    .delay_reuse        (delay_out.reuse),
    .credit_q           (credit_q),
    .walk_valid_q       (walk_valid_q),
    .issue_fire         (issue_fire),
    .head_reuse         (issue_valid & issue_head.entry.reuse),
    .head_keep          (issue_valid & issue_head.entry.keep),
    .head_waits_row     (issue_valid & credit_ok & ~row_ok),
    .row_landed_q       (row_landed_q),
    .row_free_q         (row_free_q),
    .row_write          (row_write),
    .row_read           (row_read),
    .row_write_pointer_q(row_write_pointer_q),
    .row_read_pointer_q (row_read_pointer_q),
    .row_rd_valid       (row_rd_valid)
);

bind hn_feeders hn_feeders_checker #(
    .FEEDERS(Feeders)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cmd_flush           (cmd_flush),
    .cmd_feeder_cfg_valid(cmd_feeder_cfg_valid),
    .feeder_cmd_cfg_ready(feeder_cmd_cfg_ready),
    .cmd_feeder_cfg      (cmd_feeder_cfg),
    .feeder_cmd_done     (feeder_cmd_done),
    .active_valid_q      (active_valid_q),
    .feeder_flush_q      (feeder_flush_q),
    .request_flush_q     (request_flush_q),
    .feeder_ecc_valid    (feeder_ecc_valid),
    .feeder_ecc_fault    (feeder_ecc_fault),
    .feeder_cmd_ecc_valid(feeder_cmd_ecc_valid),
    .feeder_cmd_ecc      (feeder_cmd_ecc)
);

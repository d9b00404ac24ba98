// Psum spill and reload checker binds

bind hn_psum hn_psum_checker #(
    .MESH_DIM(MESH_DIM)
) u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cmd_flush                (cmd_flush),
    .cmd_psum_cfg_valid       (cmd_psum_cfg_valid),
    .psum_cmd_cfg_ready       (psum_cmd_cfg_ready),
    .psum_cmd_done            (psum_cmd_done),
    .psum_cluster_reload_valid(psum_cluster_reload_valid),
    .cluster_psum_reload_ready(cluster_psum_reload_ready),
    .psum_cluster_reload      (psum_cluster_reload),
    .spill_gbuf_valid         (spill_gbuf_valid),
    .gbuf_spill_ready         (gbuf_spill_ready),
    .spill_gbuf_req           (spill_gbuf_req),
    .reload_gbuf_valid        (reload_gbuf_valid),
    .gbuf_reload_ready        (gbuf_reload_ready),
    .reload_gbuf_req          (reload_gbuf_req),
    .layer_start              (start_q)
);

bind hn_psum_spill hn_psum_spill_checker #(
    .MESH_DIM(MESH_DIM)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .layer_start (layer_start),
    .layer_parity(layer.layer_parity),
    .step        (step),
    .head        (head),
    .walk_active (walk_active),
    .gbuf_valid  (gbuf_valid),
    .idle        (idle)
);

bind hn_psum_reload hn_psum_reload_checker #(
    .MESH_DIM(MESH_DIM)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .words          (layer.words),
    .walk_active    (walk_active),
    .step           (step),
    .credit_level   (credit_level),
    .stored_level   (stored_level),
    .requested_count(requested_count),
    .source_count   (source_count),
    .gbuf_rsp_valid (gbuf_rsp_valid),
    .tag_valid_q    (tag_valid_q)
);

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
    .psum_cluster_spill_ready (psum_cluster_spill_ready),
    .psum_cluster_reload_valid(psum_cluster_reload_valid),
    .cluster_psum_reload_ready(cluster_psum_reload_ready),
    .psum_cluster_reload      (psum_cluster_reload),
    .spill_gbuf_valid         (spill_gbuf_valid),
    .gbuf_spill_ready         (gbuf_spill_ready),
    .spill_gbuf_req           (spill_gbuf_req),
    .reload_gbuf_valid        (reload_gbuf_valid),
    .gbuf_reload_ready        (gbuf_reload_ready),
    .reload_gbuf_req          (reload_gbuf_req),
    .entry_valid_q            (entry_valid_q),
    .done_sent_q              (done_sent_q),
    .load_ptr_q               (load_ptr_q),
    .done_ptr_q               (done_ptr_q),
    .old_ptr_q                (old_ptr_q),
    .done_fire                (done_fire),
    .retire                   (retire),
    .spill_drained            (spill_drained),
    .reload_drained           (reload_drained)
);

bind hn_psum_spill hn_psum_spill_checker #(
    .MESH_DIM(MESH_DIM)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .entry_load   (entry_load),
    .start        (start),
    .stream_parity(stream_parity),
    .step         (step),
    .head         (head),
    .walk_active  (walk_active),
    .written_q    (written_q)
);

bind hn_psum_reload hn_psum_reload_checker #(
    .MESH_DIM(MESH_DIM)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .words            (stream_words),
    .start            (start),
    .walk_active      (walk_active),
    .step             (step),
    .credit_level     (credit_level),
    .stored_level     (stored_level),
    .requested_count  (requested_count),
    .source_count     (source_count),
    .gbuf_rsp_valid   (gbuf_rsp_valid),
    .tag_valid_q      (tag_valid_q),
    .gbuf_valid       (gbuf_valid),
    .gbuf_ready       (gbuf_ready),
    .accept_parity    (req_out.tag.layer_parity),
    .gbuf_rsp_error   (gbuf_rsp_error),
    .gbuf_rsp_location(gbuf_rsp_location),
    .ecc_valid        (ecc_valid),
    .ecc_fault        (ecc_fault)
);

// Count the requests of each entry against the skid. A queued write keeps its entry bit just
// above its buffer request, and a queued read above its parity and end marker.
bind hn_psum_spill hn_psum_outstanding_checker #(
    .WIDTH    ($bits(req_out)),
    .ENTRY_BIT($bits(hn_gb_req_t))
) u_outstanding_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .count_q   (u_outstanding.count_q),
    .skid_valid(u_req_skid.entry_valid_q),
    .skid_data (u_req_skid.entry_data_q)
);

bind hn_psum_reload hn_psum_outstanding_checker #(
    .WIDTH    ($bits(req_out)),
    .ENTRY_BIT($bits(hn_gb_req_t) + 2)
) u_outstanding_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .count_q   (u_outstanding.count_q),
    .skid_valid(u_req_skid.entry_valid_q),
    .skid_data (u_req_skid.entry_data_q)
);

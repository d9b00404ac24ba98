// Post-processing checker binds

bind hn_post hn_post_checker #(
    .MESH_DIM(MESH_DIM)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_flush            (cmd_flush),
    .request_flush_q      (request_flush_q),
    .cmd_post_cfg_valid   (cmd_post_cfg_valid),
    .post_cmd_cfg_ready   (post_cmd_cfg_ready),
    .cfg_parity           (cmd_post_cfg.layer_parity),
    .slot_valid_q         (slot_valid_q),
    .cluster_post_valid   (cluster_post_valid),
    .post_cluster_ready   (post_cluster_ready),
    .cluster_post_psum    (cluster_post_psum),
    .post_gbuf_write_valid(post_gbuf_write_valid),
    .gbuf_post_write_ready(gbuf_post_write_ready),
    .post_gbuf_write_req  (post_gbuf_write_req),
    .post_gbuf_read_valid (post_gbuf_read_valid),
    .gbuf_post_read_ready (gbuf_post_read_ready),
    .post_gbuf_read_req   (post_gbuf_read_req),
    .post_cmd_done        (post_cmd_done)
);

bind hn_post_group hn_post_group_checker #(
    .MESH_DIM(MESH_DIM)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .rsp_valid        (rsp_valid),
    .rsp_error        (rsp_error),
    .rsp_location     (rsp_location),
    .read_tag_valid   (read_tag_valid_unused),
    .read_tag_live    (read_tag_out.live),
    .read_tag_parity  (read_tag_out.parity),
    .read_tag_residual(read_tag_out.reader[0]),
    .param_ecc_valid  (param_ecc_valid),
    .ecc_valid        (ecc_valid),
    .ecc_fault        (ecc_fault)
);

bind hn_post_param_cache hn_post_param_cache_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .fill_start   (fill_start),
    .fill_active  (fill_state_q == FILL_ACTIVE),
    .fill_cancel_q(fill_cancel_q),
    .fill_parity_q(fill_parity_q),
    .receive_last (receive_last),
    .layer_release(layer_release),
    .rsp_valid    (rsp_valid),
    .rsp_error    (rsp_error),
    .rsp_location (rsp_location),
    .ecc_valid    (ecc_valid),
    .ecc_fault    (ecc_fault)
);

bind hn_post_pair hn_post_pair_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .flush                (flush),
    .head_valid           (head_valid),
    .marker_only          (marker_only),
    .params_hit           (params_hit),
    .admit                (admit),
    .residual_rsp_valid   (residual_rsp_valid),
    .residual_ready_unused(residual_ready_unused),
    .meta_valid_q         (meta_valid_q),
    .meta_last_lanes      (meta_q[LANE_LATENCY-1].lane_valid),
    .result_ready_unused  (result_ready_unused),
    .lane_out_valid_unused(lane_out_valid_unused),
    .pool_valid_q         (pool_valid_q),
    .gather_ready         (gather_ready)
);

bind hn_post_gather hn_post_gather_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_pooled     (in_pair.meta.pooled),
    .in_take       (in_take),
    .marker_only   (marker_only),
    .entry_hit     (entry_hit),
    .entry_free    (entry_free),
    .entry_full    (entry_full),
    .entry_have_q  (entry_have_q),
    .entry_count_q (entry_count_q),
    .entry_needed_q(entry_needed_q),
    .in_have       (in_have),
    .drain         (drain)
);

bind hn_post_ring_fifo hn_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
);

bind hn_post_ring_fifo hn_post_ring_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_data    (in_data),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_data   (out_data),
    .write_ptr_q(write_ptr_q),
    .read_ptr_q (read_ptr_q),
    .level_q    (level_q)
);

bind hn_post_write_port hn_post_write_port_checker #(
    .MESH_DIM(MESH_DIM),
    .WIDTH   ($bits(queued_word_t))
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .queue_push     (queue_push),
    .queue_ready    (queue_ready),
    .push_word      (push_word),
    .queue_pop      (queue_pop),
    .queue_valid    (queue_valid),
    .queue_head     (queue_head),
    .slot_bank      (slot_bank),
    .queue_pick     (queue_pick),
    .request_load   (request_load),
    .request_valid_q(request_valid_q),
    .write_valid    (write_valid),
    .write_ready    (write_ready),
    .word_valid     (word_valid),
    .word_ready     (word_ready),
    .word_accepted  (word_accepted)
);

bind hn_post_head_fifo hn_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
);

bind hn_post_head_fifo hn_post_head_fifo_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .head_valid_q(head_valid_q),
    .body_count_q(body_count_q)
);

// Reset ready checker binds

// Cluster configurations on the ungated clock. The readies carry the clock enable, which rises
// only for an offer, so the first-access check takes the offers.
bind hn_top hn_reset_ready_checker #(
    .WIDTH(NC)
) u_reset_ready_cluster_cfg (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(cmd_cluster_cfg_valid),
    .ready(cluster_cmd_cfg_ready)
);

// Unit configurations, the weight ring reserve and the DMA commands. These readies do not
// wait for a valid, so it is tied high and the first-access check runs at every reset.
bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_act_mesh_cfg (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(1'b1),
    .ready(act_mesh_cmd_cfg_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_weight_mesh_cfg (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(1'b1),
    .ready(weight_mesh_cmd_cfg_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_feeder_cfg (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(1'b1),
    .ready(feeder_cmd_cfg_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_wpath_cfg (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(1'b1),
    .ready(wpath_cmd_cfg_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_wpath_reserve (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(1'b1),
    .ready(wpath_dma_reserve_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_post_cfg (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(1'b1),
    .ready(post_cmd_cfg_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_psum_cfg (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(1'b1),
    .ready(psum_cmd_cfg_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_dma_read_cmd (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(1'b1),
    .ready(dma_cmd_read_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_dma_write_cmd (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(1'b1),
    .ready(dma_cmd_write_ready)
);

// Buffer ports, which may wait for the clear after reset and a round of arbitration
bind hn_top hn_reset_ready_checker #(
    .WIDTH     (NP),
    .OPEN_LIMIT(hn_pkg::GB_ROWS + 2 * NP)
) u_reset_ready_gbuf_port (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(gbuf_port_req_valid),
    .ready(gbuf_port_req_ready)
);

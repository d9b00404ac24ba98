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

// Data streams into the networks at their edges
bind hn_top hn_reset_ready_checker #(
    .WIDTH(NF)
) u_reset_ready_act_mesh_edge (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(feeder_mesh_valid),
    .ready(mesh_feeder_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(1)
) u_reset_ready_weight_mesh_edge (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(wpath_mesh_valid),
    .ready(mesh_wpath_ready)
);

// Cluster inputs, seen from the ungated clock, because the cluster clock is stopped in reset.
// The readies carry the clock enable, which rises only for a waiting valid.
bind hn_top hn_reset_ready_checker #(
    .WIDTH(2 * NC)
) u_reset_ready_cluster_act (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(act_mesh_local_valid),
    .ready(act_mesh_local_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(NC)
) u_reset_ready_cluster_weight (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(weight_mesh_local_valid),
    .ready(weight_mesh_local_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(NC)
) u_reset_ready_cluster_chain (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(chain_in_valid),
    .ready(chain_in_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(NC)
) u_reset_ready_cluster_reload (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(psum_cluster_reload_valid),
    .ready(cluster_psum_reload_ready)
);

// Psum inputs of post-processing and spill inputs of the psum unit
bind hn_top hn_reset_ready_checker #(
    .WIDTH(NC)
) u_reset_ready_post_psum (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(cluster_post_valid),
    .ready(post_cluster_ready)
);

bind hn_top hn_reset_ready_checker #(
    .WIDTH(NC)
) u_reset_ready_psum_spill (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .valid(cluster_psum_spill_valid),
    .ready(psum_cluster_spill_ready)
);

// Testbench monitors bound into the design

bind hn_top hn_tb_axi_checker u_tb_axi_checker (.*);

// The synthesized netlist is flat, so the gate build binds the port checker alone
`ifndef HN_GATE_SIM

bind hn_pe hn_tb_pe_monitor u_tb_pe_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .act_take   (act_take),
    .act_flit   (act_flit),
    .weight_take(weight_take | preload_take),
    .weight_flit(weight_flit),
    .mac_lanes  (mac_lanes)
);

// Handshake probes on the unit boundaries of the specification, read when a job hangs
bind hn_feeders hn_tb_probe #(
    .WIDTH(1)
) u_tb_probe_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cmd_feeder_cfg_valid),
    .ready(feeder_cmd_cfg_ready)
);
bind hn_feeders hn_tb_probe #(
    .WIDTH($bits(feeder_mesh_valid))
) u_tb_probe_mesh (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(feeder_mesh_valid),
    .ready(mesh_feeder_ready)
);
bind hn_feeders hn_tb_probe #(
    .WIDTH($bits(feeder_gbuf_valid))
) u_tb_probe_gbuf (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(feeder_gbuf_valid),
    .ready(gbuf_feeder_ready)
);
bind hn_feeders hn_tb_probe #(
    .WIDTH(1),
    .NAME ("feeder_done")
) u_tb_probe_done (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(feeder_cmd_done),
    .ready(1'b1)
);
bind hn_wpath hn_tb_probe #(
    .WIDTH(1)
) u_tb_probe_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cmd_wpath_cfg_valid),
    .ready(wpath_cmd_cfg_ready)
);
bind hn_wpath hn_tb_probe #(
    .WIDTH(1)
) u_tb_probe_reserve (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(dma_wpath_reserve_valid),
    .ready(wpath_dma_reserve_ready)
);
bind hn_wpath hn_tb_probe #(
    .WIDTH(1)
) u_tb_probe_mesh (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(wpath_mesh_valid),
    .ready(mesh_wpath_ready)
);
bind hn_wpath hn_tb_probe #(
    .WIDTH(1),
    .NAME ("wpath_done")
) u_tb_probe_done (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(wpath_cmd_done),
    .ready(1'b1)
);
bind hn_mesh hn_tb_probe #(
    .WIDTH(1)
) u_tb_probe_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cfg_valid),
    .ready(cfg_ready)
);
bind hn_mesh hn_tb_probe #(
    .WIDTH($bits(west_valid))
) u_tb_probe_west (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(west_valid),
    .ready(west_ready)
);
bind hn_mesh hn_tb_probe #(
    .WIDTH($bits(local_valid))
) u_tb_probe_local (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(local_valid),
    .ready(local_ready)
);
bind hn_cluster hn_tb_probe #(
    .WIDTH(1)
) u_tb_probe_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cfg_valid),
    .ready(cfg_ready)
);
bind hn_cluster hn_tb_probe #(
    .WIDTH(2)
) u_tb_probe_act (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(act_valid),
    .ready(act_ready)
);
bind hn_cluster hn_tb_probe #(
    .WIDTH(1)
) u_tb_probe_weight (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(weight_valid),
    .ready(weight_ready)
);
bind hn_cluster hn_tb_probe #(
    .WIDTH(1)
) u_tb_probe_post (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(post_valid),
    .ready(post_ready)
);
bind hn_post hn_tb_probe #(
    .WIDTH(1)
) u_tb_probe_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cmd_post_cfg_valid),
    .ready(post_cmd_cfg_ready)
);
bind hn_post hn_tb_probe #(
    .WIDTH(1),
    .NAME ("post_done")
) u_tb_probe_done (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(post_cmd_done),
    .ready(1'b1)
);
bind hn_post hn_tb_probe #(
    .WIDTH($bits(post_gbuf_write_valid))
) u_tb_probe_write (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(post_gbuf_write_valid),
    .ready(gbuf_post_write_ready)
);
bind hn_cluster hn_tb_cluster_probe u_tb_cluster_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_valid   (cfg_valid),
    .cfg_ready   (cfg_ready),
    .cfg         (cfg),
    .act_valid   (act_valid),
    .act_ready   (act_ready),
    .act_flit    (act_flit),
    .weight_valid(weight_valid),
    .weight_ready(weight_ready),
    .weight_flit (weight_flit)
);

// Power, buffer and phase probes behind the counter and power checks
bind hn_power hn_tb_power_probe #(
    .CLUSTERS($bits(power_cluster_clk_on))
) u_tb_power_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .clock_on  (power_cluster_clk_on),
    .bank_awake(power_regs_bank_awake)
);
bind hn_gbuf hn_tb_gbuf_probe #(
    .PORTS($bits(port_req_valid))
) u_tb_gbuf_probe (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(port_req_valid),
    .ready(port_req_ready)
);
bind hn_regs hn_tb_stall_probe u_tb_stall_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .layer_active(cmd_regs_layer_active),
    .flush       (cmd_regs_flush)
);

// Steps from the doorbell to the first active lane, for the wake timing
bind hn_top hn_tb_step_probe #(
    .NAME("descriptor read issued")
) u_tb_step_desc_read (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (cmd_dma_read_valid && dma_cmd_read_ready && (cmd_dma_read_cmd.kind == DMA_READ_DESC))
);
bind hn_top hn_tb_step_probe #(
    .NAME("first read address accepted")
) u_tb_step_desc_address (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (m_axi_arvalid && m_axi_arready)
);
bind hn_top hn_tb_step_probe #(
    .NAME("first descriptor beat")
) u_tb_step_desc_first (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (dma_cmd_desc_valid)
);
bind hn_top hn_tb_step_probe #(
    .NAME  ("last descriptor beat"),
    .LATEST(1'b1)
) u_tb_step_desc_last (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (dma_cmd_desc_valid)
);
bind hn_top hn_tb_step_probe #(
    .NAME("weight read issued")
) u_tb_step_weight_read (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (cmd_dma_read_valid && dma_cmd_read_ready && (cmd_dma_read_cmd.kind == DMA_READ_WEIGHTS))
);
bind hn_top hn_tb_step_probe #(
    .NAME("first weight beat")
) u_tb_step_weight_first (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (dma_wpath_write_valid)
);
bind hn_cmd hn_tb_step_probe #(
    .NAME("validation done")
) u_tb_step_verdict (
    .clk  (clk),
    .rst_n(rst_n),
    .seen (verdict_valid)
);
bind hn_cmd hn_tb_step_probe #(
    .NAME("configuration committed")
) u_tb_step_commit (
    .clk  (clk),
    .rst_n(rst_n),
    .seen (config_commit)
);
bind hn_top hn_tb_step_probe #(
    .NAME("cluster clock enables")
) u_tb_step_clocks (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (|(cmd_power_cluster_hold & power_cluster_clk_on))
);
bind hn_top hn_tb_step_probe #(
    .NAME("banks awake")
) u_tb_step_banks (
    .clk(clk),
    .rst_n(rst_n_sync),
    .seen ((cmd_power_bank_hold != '0) && ((power_regs_bank_awake & cmd_power_bank_hold) == cmd_power_bank_hold))
);
bind hn_top hn_tb_step_probe #(
    .NAME("cluster configuration taken")
) u_tb_step_cluster_cfg (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (|(cmd_cluster_cfg_valid & cluster_cmd_cfg_ready))
);
bind hn_top hn_tb_step_probe #(
    .NAME("feeder configuration taken")
) u_tb_step_feeder_cfg (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (cmd_feeder_cfg_valid && feeder_cmd_cfg_ready)
);
bind hn_top hn_tb_step_probe #(
    .NAME("first feeder read")
) u_tb_step_feeder_read (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .seen (|(feeder_gbuf_valid & gbuf_feeder_ready))
);

`endif

// Checker binds for the weight path

bind hn_wpath hn_wpath_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cmd_flush              (cmd_flush),
    .cmd_wpath_cfg_valid    (cmd_wpath_cfg_valid),
    .wpath_cmd_cfg_ready    (wpath_cmd_cfg_ready),
    .cmd_wpath_cfg          (cmd_wpath_cfg),
    .dma_wpath_reserve_valid(dma_wpath_reserve_valid),
    .wpath_dma_reserve_ready(wpath_dma_reserve_ready),
    .dma_wpath_reserve_beats(dma_wpath_reserve_beats),
    .wpath_mesh_valid       (wpath_mesh_valid),
    .mesh_wpath_ready       (mesh_wpath_ready),
    .wpath_mesh_flit        (wpath_mesh_flit),
    .wpath_cmd_done         (wpath_cmd_done),
    .reserve_ptr_q          (reserve_ptr_q),
    .read_ptr_q             (read_ptr_q),
    .free_ptr_q             (free_ptr_q),
    .write_valid_q          (write_valid_q),
    .write_slot_q           (write_slot_q),
    .landed_q               (landed_q),
    .issue_read             (issue_read),
    .slot_landed            (slot_landed),
    .pipe_out_valid         (pipe_valid_q[1]),
    .queue_in_ready         (queue_in_ready_unused),
    .ram_rd_valid           (ram_rd_valid_unused),
    .issue_empty_q          (issue_empty_q)
);

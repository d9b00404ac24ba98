// Command processor checker binds

bind hn_cmd_scoreboard hn_cmd_scoreboard_checker u_checker (.*);

bind hn_cmd_jobs hn_cmd_jobs_checker u_checker (.*);

bind hn_cmd_phase hn_cmd_phase_checker u_checker (.*);

bind hn_cmd_tails hn_cmd_tails_checker u_checker (.*);

bind hn_cmd_slots hn_cmd_slots_checker u_checker (.*);

bind hn_cmd_decode hn_cmd_decode_checker u_checker (.*);

bind hn_cmd_wake hn_cmd_wake_checker #(.MESH_DIM(MESH_DIM)) u_checker (.*);

bind hn_cmd hn_cmd_port_checker #(.MESH_DIM(MESH_DIM)) u_checker (.*);

// Bind the configuration queue checker above the queue, because the slot of each compute start
// comes from the phase tracker
bind hn_cmd hn_cmd_config_checker u_config_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(u_config.flush),
    .commit(u_config.commit),
    .config_free(u_config.config_free),
    .feeder_handover(u_config.feeder_handover),
    .feeder_handover_slot(u_phase.compute_candidate[SLOT_W-1:0]),
    .copy_q(u_config.copy_q),
    .capture_slot_q(u_config.capture_slot_q),
    .parity_q(u_config.parity_q),
    .layer_parity_q(u_config.layer_parity_q),
    .feeder_valid_q(u_config.feeder_valid_q),
    .feeder_read_q(u_config.feeder_read_q),
    .feeder_write_q(u_config.feeder_write_q),
    .feeder_starts_q(u_config.feeder_starts_q),
    .feeder_copy_waiting_q(u_config.feeder_copy_waiting_q),
    .feeder_copy(u_config.feeder_copy),
    .feeder_entry_slot({u_config.feeder_entry_q[1].slot, u_config.feeder_entry_q[0].slot}),
    .feeder_entry_parity({
      u_config.feeder_entry_q[1].cfg.layer_parity, u_config.feeder_entry_q[0].cfg.layer_parity
    }),
    .post_valid_q(u_config.post_valid_q),
    .post_copy_waiting_q(u_config.post_copy_waiting_q),
    .post_copy(u_config.post_copy),
    .cmd_feeder_cfg_valid(u_config.cmd_feeder_cfg_valid),
    .feeder_cmd_cfg_ready(u_config.feeder_cmd_cfg_ready),
    .cmd_post_cfg_valid(u_config.cmd_post_cfg_valid)
);

// Bind the buffer error checker above the owners, because it keeps the committed parities apart
bind hn_cmd hn_cmd_ecc_checker u_ecc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear(fault_clear),
    .fault_active(fault_active),
    .commit(u_config.commit),
    .commit_slot(u_config.commit_slot),
    .parity_q(u_config.parity_q),
    .slot_used(~slot_free),
    .head_slot(head_slot),
    .handoff(slot_handoff),
    .tail_used(tail_used),
    .tail_head(tail_head),
    .retire(slot_retire),
    .layer_take(layer_take),
    .report_valid(ecc_report_valid),
    .report(ecc_report),
    .fault_set(ecc_fault_set),
    .fault(ecc_fault),
    .tail_fault_set(ecc_tail_fault_set),
    .tail_fault(ecc_tail_fault),
    .unit_done({post_cmd_done, psum_cmd_done, feeder_cmd_done}),
    .dma_cmd_write_done_valid(dma_cmd_write_done_valid),
    .dma_cmd_write_done(dma_cmd_write_done),
    .write_ecc(u_phase.write_ecc)
);

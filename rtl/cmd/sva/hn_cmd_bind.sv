// Command processor checker binds

bind hn_cmd_scoreboard hn_cmd_scoreboard_checker u_checker (.*);

bind hn_cmd_jobs hn_cmd_jobs_checker u_checker (.*);

bind hn_cmd_phase hn_cmd_phase_checker u_checker (.*);

bind hn_cmd hn_cmd_port_checker #(.MESH_DIM(MESH_DIM)) u_checker (.*);

bind hn_cmd_config hn_cmd_config_checker u_checker (
    .*,
    .feeder_entry_slot({feeder_entry_q[1].slot, feeder_entry_q[0].slot}),
    .feeder_entry_parity({feeder_entry_q[1].cfg.layer_parity, feeder_entry_q[0].cfg.layer_parity})
);

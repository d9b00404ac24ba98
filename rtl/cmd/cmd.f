rtl/cmd/hn_cmd_pkg.sv
rtl/cmd/hn_cmd_jobs.sv
rtl/cmd/hn_cmd_fetch.sv
rtl/cmd/hn_cmd_xfer_check.sv
rtl/cmd/hn_cmd_layer_check.sv
rtl/cmd/hn_cmd_cluster_walk.sv
rtl/cmd/hn_cmd_end_ids.sv
rtl/cmd/hn_cmd_map_check.sv
rtl/cmd/hn_cmd_fold_check.sv
rtl/cmd/hn_cmd_pool_check.sv
rtl/cmd/hn_cmd_feeder_check.sv
rtl/cmd/hn_cmd_lookahead_check.sv
rtl/cmd/hn_cmd_chain_check.sv
rtl/cmd/hn_cmd_route_check.sv
rtl/cmd/hn_cmd_decode.sv
rtl/cmd/hn_cmd_wake.sv
rtl/cmd/hn_cmd_config.sv
rtl/cmd/hn_cmd_ecc.sv
rtl/cmd/hn_cmd_scoreboard.sv
rtl/cmd/hn_cmd_sem.sv
rtl/cmd/hn_cmd_slots.sv
rtl/cmd/hn_cmd_tails.sv
rtl/cmd/hn_cmd_responses.sv
rtl/cmd/hn_cmd_phase.sv
rtl/cmd/hn_cmd_issue.sv
rtl/cmd/hn_cmd_records.sv
rtl/cmd/hn_cmd_fault.sv
rtl/cmd/hn_cmd.sv

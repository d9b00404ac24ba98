rtl/cmd/sva/hn_cmd_scoreboard_checker.sv
rtl/cmd/sva/hn_cmd_jobs_checker.sv
rtl/cmd/sva/hn_cmd_phase_checker.sv
rtl/cmd/sva/hn_cmd_tails_checker.sv
rtl/cmd/sva/hn_cmd_slots_checker.sv
rtl/cmd/sva/hn_cmd_port_checker.sv
rtl/cmd/sva/hn_cmd_config_checker.sv
rtl/cmd/sva/hn_cmd_ecc_checker.sv
rtl/cmd/sva/hn_cmd_decode_checker.sv
rtl/cmd/sva/hn_cmd_wake_checker.sv
rtl/cmd/sva/hn_cmd_bind.sv

`verilator_config

// The timestamp case forces the low half of the record timestamp to just below its wrap
lint_off -rule MULTIDRIVEN -file "*rtl/cmd/hn_cmd_records.sv" -match "*time_low_q*"
lint_off -rule MULTIDRIVEN -file "*dv/unit/cmd/tb_hn_cmd_units.sv" -match "*time_low_q*"

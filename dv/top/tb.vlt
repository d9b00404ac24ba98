`verilator_config

// Testbench arithmetic mixes int, longint and packed fields on purpose
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"

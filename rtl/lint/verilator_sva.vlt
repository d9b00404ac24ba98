`verilator_config

// Checkers read the asynchronous reset as a level in disable iff, which is intended
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'"

// The reset synchronizer checker samples its asynchronous input on the clock
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n_async'"

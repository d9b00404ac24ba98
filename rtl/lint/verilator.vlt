`verilator_config

// Macro stubs declare ports only, because the macros are black boxes
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/stubs/*"
lint_off -rule UNDRIVEN -file "*rtl/mem/stubs/*"

// The 64-bit word leaves 14 of the two macros' 78 output bits unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/hn_sram_sp.sv" -match "*'macro_rdata'*"


// Package constants are shared with the testbench and the register header,
// so the design alone leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/hn_pkg.sv"

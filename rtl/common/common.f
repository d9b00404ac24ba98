rtl/common/hn_fifo.sv
rtl/common/hn_skid.sv
rtl/common/hn_pointer_skid.sv
rtl/common/hn_rr_arb.sv
rtl/common/hn_clock_gate.sv
rtl/common/hn_reset_sync.sv

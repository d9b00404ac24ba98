rtl/common/sva/hn_fifo_checker.sv
rtl/common/sva/hn_skid_checker.sv
rtl/common/sva/hn_pointer_skid_checker.sv
rtl/common/sva/hn_rr_arb_checker.sv
rtl/common/sva/hn_reset_sync_checker.sv
rtl/common/sva/hn_common_bind.sv
rtl/common/sva/hn_reset_ready_checker.sv

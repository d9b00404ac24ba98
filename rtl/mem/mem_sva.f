rtl/mem/sva/hn_sram_sp_checker.sv
rtl/mem/sva/hn_rf_1r1w_checker.sv
rtl/mem/sva/hn_mem_bind.sv

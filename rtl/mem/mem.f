rtl/mem/hn_sram_sp.sv
rtl/mem/hn_rf_1r1w.sv

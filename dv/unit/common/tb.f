-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/mem/mem.f
-f rtl/mem/mem_sva.f
-f rtl/mem/models.f
dv/unit/common/tb_hn_stream_unit.sv
dv/unit/common/tb_hn_rr_arb_unit.sv
dv/unit/common/tb_hn_sram_sp_unit.sv
dv/unit/common/tb_hn_rf_1r1w_unit.sv
dv/unit/common/tb_hn_clock_unit.sv
dv/unit/common/tb_hn_common.sv

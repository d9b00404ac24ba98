rtl/hn_pkg.sv
dv/model/hn_ecc_model_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/mem/mem.f
-f rtl/mem/mem_sva.f
-f rtl/mem/models.f
-f rtl/gbuf/gbuf.f
-f rtl/gbuf/gbuf_sva.f
dv/unit/dma/tb_hn_gbuf.sv

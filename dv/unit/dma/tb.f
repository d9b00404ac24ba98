rtl/hn_pkg.sv
dv/model/hn_ecc_model_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/mem/mem.f
-f rtl/mem/mem_sva.f
-f rtl/mem/models.f
-f rtl/dma/dma.f
-f rtl/dma/dma_sva.f
-f rtl/gbuf/gbuf.f
-f rtl/gbuf/gbuf_sva.f
dv/unit/dma/tb_hn_dma_axi_mem.sv
dv/unit/dma/tb_hn_dma.sv

# DMA and global buffer unit testbenches

TEST_TARGETS += test-dma test-gbuf

DMA_TB_SEEDS := 1 2 3
GBUF_TB_SEEDS := 1 2 3

.PHONY: test-dma test-gbuf

test-dma:
	$(call hn_vbuild,test-dma,tb_hn_dma,-f dv/unit/dma/tb.f)
	$(call hn_vrun,test-dma,$(DMA_TB_SEEDS))

test-gbuf:
	$(call hn_vbuild,test-gbuf,tb_hn_gbuf,-f dv/unit/dma/tb_gbuf.f)
	$(call hn_vrun,test-gbuf,$(GBUF_TB_SEEDS))

# DMA and global buffer unit testbenches

TEST_TARGETS += test-dma test-gbuf

DMA_TB_SEEDS := 1 2 3
GBUF_TB_SEEDS := 1 2 3

.PHONY: test-dma test-gbuf
# The buffer error cases of the DMA testbench run only against a buffer that has error outputs
DMA_TB_DEFINES := $(if $(shell grep -l 'port_rsp_error' rtl/gbuf/hn_gbuf.sv 2>/dev/null),+define+HN_TB_GBUF_ECC)

test-dma:
	$(call hn_vbuild,test-dma,tb_hn_dma,$(DMA_TB_DEFINES) -f dv/unit/dma/tb.f)
	$(call hn_vrun,test-dma,$(DMA_TB_SEEDS))

test-gbuf:
	$(call hn_vbuild,test-gbuf,tb_hn_gbuf,-f dv/unit/dma/tb_gbuf.f)
	$(call hn_vrun,test-gbuf,$(GBUF_TB_SEEDS))

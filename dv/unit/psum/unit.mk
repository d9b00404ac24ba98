# Psum spill and reload unit testbench, in the 2x2 and the 4x4 build

TEST_TARGETS += test-psum

PSUM_TB_SEEDS := 1 2 3

.PHONY: test-psum
test-psum:
	$(call hn_vbuild,test-psum,tb_hn_psum,-f dv/unit/psum/tb.f)
	$(call hn_vrun,test-psum,$(PSUM_TB_SEEDS))
	$(call hn_vbuild,test-psum-4x4,tb_hn_psum,-GMeshDim=4 -f dv/unit/psum/tb.f)
	$(call hn_vrun,test-psum-4x4,$(PSUM_TB_SEEDS))

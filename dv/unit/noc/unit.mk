# Network, feeder and weight path tests

TEST_TARGETS += test-noc

NOC_TB_SEEDS := 1 2 3

.PHONY: test-noc
test-noc:
	$(call hn_vbuild,noc,tb_hn_noc,-f dv/unit/noc/tb.f)
	$(call hn_vrun,noc,$(NOC_TB_SEEDS))

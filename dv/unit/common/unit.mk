# Common library and memory wrapper tests

TEST_TARGETS += test-common

COMMON_TB_SEEDS := 1 2 3

.PHONY: test-common
test-common:
	$(call hn_vbuild,test-common,tb_hn_common,-f dv/unit/common/tb.f)
	$(call hn_vrun,test-common,$(COMMON_TB_SEEDS))

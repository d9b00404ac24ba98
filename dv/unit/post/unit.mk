# Post-processing and power manager unit tests

TEST_TARGETS += test-post test-power

POST_TB_SEEDS := 1 2 3
POWER_TB_SEEDS := 1 2

.PHONY: test-post test-power
test-post:
	$(call hn_vbuild,post,tb_hn_post,-f dv/unit/post/tb.f)
	$(call hn_vrun,post,$(POST_TB_SEEDS))

test-power:
	$(call hn_vbuild,power,tb_hn_power,-f dv/unit/post/tb_power.f)
	$(call hn_vrun,power,$(POWER_TB_SEEDS))

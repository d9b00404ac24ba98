# Layer generator and mapping interpreter, without the design

TEST_TARGETS += test-gen
GEN_TB_SEEDS := 1 2

.PHONY: test-gen
# The layer package carries width warnings that lint owns
test-gen: VSIM_WARN = -Wno-fatal
test-gen:
	$(call hn_vbuild,gen,tb_hn_gen,-f dv/unit/gen/tb.f)
	$(call hn_vrun,gen,$(GEN_TB_SEEDS),+seed=$$seed)

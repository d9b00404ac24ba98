# Top-level tests
#
# One simulator build per mesh size; every test runs that binary with +test=<name>.
# Each run dumps its layers, and dv/scripts/check_accumulators.py recomputes their
# accumulators with ConvInteger and NumPy before the run counts as passed.

TOP_SEED ?= 1
TOP_PYTHON ?= python3
TOP_DIR := $(SIM_DIR)/top
TOP_FILES := -f $(HN_FILES) -f $(MACRO_MODELS) -f $(HN_SVA_FILES) dv/top/tb.vlt -f dv/top/top.f
TOP_SOURCES = $(wildcard rtl/*.sv rtl/*.f rtl/*/*.sv rtl/*/*.f rtl/*/sva/*.sv rtl/*/models/*.sv) \
	$(wildcard dv/tb/*.sv dv/model/*.sv dv/top/*.sv dv/top/*.svh dv/top/top.f dv/top/tb.vlt)

TOP_TESTS := model mapping fold-mapping tiny tiny-pair 1x1 random jobs reset faults pointwise-perf idle idle-unused wake faults-more faults-fields faults-abort host mutate \
	depthwise-perf conv-access modes corners fold-corners rs-random folds-random pool pool-limits \
	preload-tiles preload-stall flow-order

# Command processor tests of the descriptor flow
TOP_TESTS += cmd-desc-order cmd-refused-wake cmd-unused-wake cmd-drain-doorbell cmd-younger-fault \
	cmd-younger-abort cmd-weight-backlog cmd-abort-retire
TOP_TESTS_2X2 := 1x1 random modes rs-random faults-fields gate

# Buffer ECC tests, on the 2x2 build because none needs the full array
TOP_TESTS_2X2 += ecc-single ecc-double ecc-review ecc-prefetch

# Write order, descriptor fetch errors and write data ahead of its address. None needs the full
# array, so they run on the 2x2 build.
TOP_TESTS_2X2 += cmd-record-hold cmd-record-order cmd-fetch-error dma-wdata-first

# The abort sweep runs on both builds, because its trials are transfer descriptors and cost
# little on either
TOP_TESTS_2X2 += cmd-abort-retire

# Lint owns warnings, so a warning does not stop the simulation build
$(TOP_DIR)/sim_top $(SIM_DIR)/top2x2/sim_top2x2: VSIM_WARN = -Wno-fatal

# Count only covergroup bins in the 4x4 build. Its 256 PEs made line coverage a quarter of its C++, and
# the unit builds and the 2x2 build, which holds every unit, reach the same lines.
$(TOP_DIR)/sim_top: VSIM_COVERAGE := $(filter --coverage-user,$(VSIM_COVERAGE))

# Keep the simulator's grouping of the C++ files here. No mutant row rebuilds these testbenches,
# so they gain nothing from the cache.
$(TOP_DIR)/sim_top $(SIM_DIR)/top2x2/sim_top2x2: VSIM_GROUPS =

$(TOP_DIR)/sim_top: $(TOP_SOURCES) $(VSIM_STAMP)
	$(call hn_vbuild,top,tb_hn_top,$(TOP_FILES))

$(SIM_DIR)/top2x2/sim_top2x2: $(TOP_SOURCES) $(VSIM_STAMP)
	$(call hn_vbuild,top2x2,tb_hn_top,-GMESH_DIM=2 $(TOP_FILES))

# Run one test: $(call top_run,BINARY,TARGET,LOGDIR[,TEST])
# TEST names the test when it is not TARGET. A run passes when it prints a summary without
# failures and its layers recompute. The layers are recomputed even when the summary counts a
# failure, so that a known failure of the test leaves no check of its layers unrun.
define top_run
	@rm -rf $(3) && mkdir -p $(3)
	@echo "$(2): running seed $(TOP_SEED)"
	@$(call hn_cover_note,$(3)/coverage.dat) true
	@$(1) +verilator+seed+$(TOP_SEED) $(VSIM_RUN_FLAGS) +test=$(subst -,_,$(or $(4),$(2))) +dump_dir=$(3) \
		$(call hn_cover_args,$(3)/coverage.dat) 2>&1 | tee $(3)/run.log
	@status=0; \
	$(TOP_PYTHON) dv/scripts/check_accumulators.py $(3) || status=1; \
	grep -E '^([A-Za-z0-9_.-]+: )?[0-9]+ passed, [0-9]+ failed' $(3)/run.log \
		| tail -n 1 | grep -Eq ' 0 failed$$' \
		|| { echo "$(2): no clean summary, see $(3)/run.log"; status=1; }; \
	exit $$status
endef

.PHONY: $(addprefix test-top-,$(TOP_TESTS)) $(addprefix test-top-2x2-,$(TOP_TESTS_2X2))

$(addprefix test-top-,$(TOP_TESTS)): test-top-%: $(TOP_DIR)/sim_top
	$(call top_run,$(TOP_DIR)/sim_top,$*,$(TOP_DIR)/$*)

$(addprefix test-top-2x2-,$(TOP_TESTS_2X2)): test-top-2x2-%: $(SIM_DIR)/top2x2/sim_top2x2
	$(call top_run,$(SIM_DIR)/top2x2/sim_top2x2,$*,$(SIM_DIR)/top2x2/$*)

TEST_TARGETS += $(addprefix test-top-,$(TOP_TESTS)) $(addprefix test-top-2x2-,$(TOP_TESTS_2X2))

# Run the 1x1 test again with every variable starting at zero and at all ones, because the
# runs above start from random values and would let a missing reset pass by chance
TOP_INIT_TESTS := 1x1-zero 1x1-ones
top_init_test = $(patsubst %-zero,%,$(patsubst %-ones,%,$(1)))

test-top-%-zero: VSIM_RUN_FLAGS = +verilator+rand+reset+0
test-top-%-ones: VSIM_RUN_FLAGS = +verilator+rand+reset+1

.PHONY: $(addprefix test-top-,$(TOP_INIT_TESTS)) $(addprefix test-top-2x2-,$(TOP_INIT_TESTS))

$(addprefix test-top-,$(TOP_INIT_TESTS)): test-top-%: $(TOP_DIR)/sim_top
	$(call top_run,$(TOP_DIR)/sim_top,$*,$(TOP_DIR)/$*,$(call top_init_test,$*))

$(addprefix test-top-2x2-,$(TOP_INIT_TESTS)): test-top-2x2-%: $(SIM_DIR)/top2x2/sim_top2x2
	$(call top_run,$(SIM_DIR)/top2x2/sim_top2x2,$*,$(SIM_DIR)/top2x2/$*,$(call top_init_test,$*))

TEST_TARGETS += $(addprefix test-top-,$(TOP_INIT_TESTS)) $(addprefix test-top-2x2-,$(TOP_INIT_TESTS))

# Stop these runs after five minutes, where the cycle watchdog cannot fire because the generator's
# constraint solving holds simulation time still. The stop counts as a failure, so raise the limit
# before such a test leaves the known-failing list.
result-test-top-rs-random result-test-top-folds-random result-test-top-2x2-rs-random: TEST_TIMEOUT = 300

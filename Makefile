# Hutton-NPU build
#
# Targets: lint, test, coverage, elab, formal, mutants, model, format-check, clean.
# Release targets, outside CI: synth, pnr, equiv, gate-sim.
# Tool versions and the tool that runs each step are listed in tools/README.rst.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

BUILD_DIR ?= build
NPROC ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_TIMEOUT ?= 600

include tools/tools.mk

# Design builds
HN_TOP := hn_top
HN_FILES := rtl/hn.f
HN_SVA_FILES := rtl/hn_sva.f
MESH_DIMS := 4 2

# Synthesis of the full build, and layout of the reduced build from one config and SDC
SYNTH_SDC := syn/hn_top.sdc
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_TOP ?= $(HN_TOP)
SYNTH_PARAMS ?= MESH_DIM=4
SYNTH_FILE_LISTS ?= $(HN_FILES)
PNR_CONFIG := syn/config.mk
PNR_REPORT := syn/pnr_report.tcl
PNR_TOP ?= $(HN_TOP)
PNR_PARAMS ?= MESH_DIM=2
PNR_NAME ?= $(PNR_TOP)
PNR_DIR ?= $(BUILD_DIR)/pnr/$(PNR_NAME)
PNR_FILE_LISTS ?= $(HN_FILES)
PNR_NETLIST = $(PNR_DIR)/$(PNR_TOP).v
PNR_RESULTS := $(PNR_DIR)/flow/results/asap7/$(PNR_TOP)_2x2/base
PNR_REPORTS := $(PNR_DIR)/flow/reports/asap7/$(PNR_TOP)_2x2/base
# Units of the 2x2 build laid out one at a time: label, top, parameters
PNR_UNITS ?= power regs wpath weight_mesh act_mesh feeders dma gbuf psum cmd cluster post
PNR_UNIT_power := hn_power MESH_DIM=2
PNR_UNIT_regs := hn_regs MESH_DIM=2
PNR_UNIT_wpath := hn_wpath
PNR_UNIT_weight_mesh := hn_mesh MESH_DIM=2 LOCAL_PORTS=1
PNR_UNIT_act_mesh := hn_mesh MESH_DIM=2 LOCAL_PORTS=2
PNR_UNIT_feeders := hn_feeders MESH_DIM=2
PNR_UNIT_dma := hn_dma
PNR_UNIT_gbuf := hn_gbuf PORTS=16
PNR_UNIT_cluster := hn_cluster
PNR_UNIT_cmd := hn_cmd MESH_DIM=2
PNR_UNIT_psum := hn_psum MESH_DIM=2
PNR_UNIT_post := hn_post MESH_DIM=2
PNR_UNITS_TABLE := $(BUILD_DIR)/pnr/units.txt
# The merged GDS is checked with KLayout. The fake macros have no GDS of their own (GDS_ALLOW_EMPTY
# in syn/config.mk), so their cells may be empty.
KLAYOUT ?= klayout
PNR_GDS_CHECK := syn/gds_check.py
PNR_GDS_EMPTY_CELLS := fake.*
# The equivalence check holds every x of the reference to all its values (held), except in the
# units named here (any). Held, the proof of the feeders ends without an answer, because it finds
# no relation between the registers; it did so both before and after the register file stopped
# indexing its single bank with an unreset flop.
PNR_UNKNOWN_feeders := any
# The gate-level test runs on the synthesized 2x2 build. HN_GATE_SIM leaves out the testbench's
# monitors that are bound into modules that synthesis flattens; the port checker stays.
GATE_SIM_DIR := $(BUILD_DIR)/gate-sim
GATE_SIM_NETLIST := $(GATE_SIM_DIR)/synth/$(HN_TOP).v
GATE_SIM_TOP ?= tb_hn_top
GATE_SIM_FILES ?= rtl/hn_pkg.sv -f $(MACRO_MODELS) -f dv/top/top.f
GATE_SIM_TEST ?= gate
# Further plusargs of the run, such as +cycle_limit=N for a short run that measures the rate
GATE_SIM_PLUSARGS ?=
# Netlist that the test runs on and the folder of its log. A copy of the netlist with a planted
# fault is run by naming it here, with a folder of its own.
GATE_SIM_RUN_NETLIST ?= $(GATE_SIM_NETLIST)
GATE_SIM_RUN_DIR ?= $(GATE_SIM_DIR)
# Checks of the gate test that must have passed in the netlist run, beside its clean summary
GATE_SIM_KNOWN_CHECKS := 'PASS: gate: every control output known after reset' \
	'PASS: gate: 0 cycles with an unknown control output'

# Library units that are linted and elaborated on their own
LIB_FILES := rtl/common/common.f rtl/mem/mem.f
LIB_SVA_FILES := rtl/common/common_sva.f rtl/mem/mem_sva.f
LIB_TOPS := hn_fifo hn_skid hn_rr_arb hn_clock_gate hn_reset_sync hn_sram_sp hn_rf_1r1w

# Synthesis keeps the clock gate as a black box, so it cannot be a top there
ELAB_LIB_TOPS := $(filter-out $(SYNTH_CLOCK_GATE),$(LIB_TOPS))

# Macro port lists for lint and synthesis, and macro models for simulation
MACRO_STUBS := rtl/mem/stubs.f
MACRO_MODELS := rtl/mem/models.f

# Lint settings; every waiver in these files carries its reason
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
VERILATOR_SVA_WAIVERS := rtl/lint/verilator_sva.vlt
SLANG_WAIVERS := rtl/lint/slang.f
VLINT_FLAGS := --lint-only --quiet -Wall $(VERILATOR_WAIVERS)
VLINT_SVA_FLAGS := $(VLINT_FLAGS) $(VERILATOR_SVA_WAIVERS)
SLANG_FLAGS := -q -Wextra -Werror -f $(SLANG_WAIVERS)

# Simulation settings shared by the test fragments
VSIM_WARN ?=
VSIM_EXTRA ?=
# Verilator's slow files hold code that runs once at time zero, so they compile without
# optimization. At -O1 they took about a fifth of the top-level build.
VSIM_OPT ?= OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0
# These testbenches simulate for seconds but compiled for minutes, so their generated C++ is
# compiled without optimization. The post-processing testbench then took 330 s of CPU against 440 s.
VSIM_OPT_QUICK := OPT_FAST=-O0 OPT_GLOBAL=-O1 OPT_SLOW=-O0
VSIM_QUICK_TARGETS := test-post test-gen test-header test-pe test-psum test-cmd-scoreboard test-cmd-flow test-cmd-rules
# Every generated C++ file compiles on its own. The simulator otherwise joins them into one file
# per build job, and a change to any module then misses the compiler cache for its whole group.
VSIM_GROUPS ?= --output-groups 0
# Every testbench counts line and branch coverage and covergroup bins, so that make coverage reads
# the runs of make test. Toggle coverage stays off. Set VSIM_COVERAGE to nothing to build without.
VSIM_COVERAGE ?= --coverage-line --coverage-user
# Loops whose body holds more than 300 statements stay loops. At the simulator's default the nested
# loops of the testbenches were unrolled into thousands of copies, most of the generated C++ (the
# cluster testbench 94 MB against 11 MB), at no gain in simulation speed.
VSIM_UNROLL ?= --unroll-stmts 300
VSIM_FLAGS = --binary $(VSIM_WARN) --timescale 1ns/1ps --assert --x-assign unique --x-initial unique \
	$(VSIM_COVERAGE) $(VSIM_UNROLL) -j $(NPROC) $(VSIM_GROUPS) $(addprefix -MAKEFLAGS ,$(VSIM_OPT) $(if $(CCACHE),OBJCACHE=$(CCACHE))) \
	$(VERILATOR_WAIVERS) $(VERILATOR_SVA_WAIVERS) $(VSIM_EXTRA)
VSIM_RUN_FLAGS ?= +verilator+rand+reset+2
SIM_DIR := $(BUILD_DIR)

# Each run writes its own coverage file beside its log and lists it under its test target, so that
# make coverage can tell a run that wrote nothing from a run that never started.
# $(call hn_cover_note,FILE) is a shell step, and $(call hn_cover_args,FILE) the run's plusarg.
COVERAGE_LISTS = $(TEST_RESULTS)/coverage
hn_cover_note = $(if $(VSIM_COVERAGE),mkdir -p $(COVERAGE_LISTS) && echo "$(1)" >> $(COVERAGE_LISTS)/$@.list && rm -f "$(1)";)
hn_cover_args = $(if $(VSIM_COVERAGE),+verilator+coverage+file+$(1))

# Rewrite this file when the coverage flags change, so that the shared builds that depend on it
# are made again rather than run without coverage
VSIM_STAMP := $(SIM_DIR)/vsim_coverage.txt
$(shell mkdir -p $(SIM_DIR) && { echo '$(VSIM_COVERAGE)' | cmp -s - $(VSIM_STAMP) || echo '$(VSIM_COVERAGE)' > $(VSIM_STAMP); })

# Compiler cache for the generated C++, kept in the build folder so it needs no home folder.
# Paths are hashed relative to the tree, so a mutant row in its own copy reuses the objects of
# the unmutated build. Set CCACHE to nothing to compile without the cache.
ifeq ($(origin CCACHE),undefined)
CCACHE := $(shell command -v ccache 2>/dev/null)
endif
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_MAXSIZE ?= 8G

# Fail unless every named file exists
need_files = for file in $(1); do \
	test -f "$$file" || { echo "$(2): missing $$file"; exit 1; }; done

# Sum the user and system time of the children from the second line of bash's times
CPU_SECONDS = NR == 2 { total = 0; for (field = 1; field <= 2; field++) { split($$field, part, /[ms]/); \
	total += part[1] * 60 + part[2] } printf "%d\n", total + 0.5 }

# Build a Verilator testbench in build/NAME, where NAME is the test target:
# $(call hn_vbuild,NAME,TOP,SOURCES)
define hn_vbuild
	@echo "$(1): building $(2)"
	@mkdir -p $(SIM_DIR)/$(1)
	$(VERILATOR) $(VSIM_FLAGS) --top-module $(2) --Mdir $(SIM_DIR)/$(1) -o sim_$(1) $(3) \
		> $(SIM_DIR)/$(1)/build.log 2>&1 || { tail -n 40 $(SIM_DIR)/$(1)/build.log; exit 1; }
endef

# Run a built testbench once per seed: $(call hn_vrun,NAME,SEEDS,PLUSARGS[,BUILD[,CASE]])
# The logs go to build/NAME. BUILD names the testbench build when it is not NAME, so that
# several targets can run one binary side by side. CASE keeps the coverage files of several
# cases of one build apart.
# A run passes only when it exits cleanly and its last summary line counts no failure. Every
# seed runs even after one has failed, so that a known failure leaves no seed unrun.
define hn_vrun
	@mkdir -p $(SIM_DIR)/$(1)
	@failed=""; \
	for seed in $(2); do \
		echo "$(1): running seed $$seed"; \
		$(call hn_cover_note,$(SIM_DIR)/$(1)/coverage$(if $(5),_$(5))_$$seed.dat) \
		status=0; \
		$(SIM_DIR)/$(or $(4),$(1))/sim_$(or $(4),$(1)) +verilator+seed+$$seed $(VSIM_RUN_FLAGS) $(3) \
			$(call hn_cover_args,$(SIM_DIR)/$(1)/coverage$(if $(5),_$(5))_$$seed.dat) \
			2>&1 | tee $(SIM_DIR)/$(1)/run_$$seed.log || status=$$?; \
		test $$status -eq 0 || echo "$(1): seed $$seed exited with status $$status"; \
		grep -E '^([A-Za-z0-9_.-]+: )?[0-9]+ passed, [0-9]+ failed' $(SIM_DIR)/$(1)/run_$$seed.log \
			| tail -n 1 | grep -Eq ' 0 failed$$' && test $$status -eq 0 \
			|| { echo "$(1): seed $$seed printed no clean summary"; failed="$$failed $$seed"; }; \
	done; \
	test -z "$$failed" || { echo "$(1): failed on seeds$$failed"; exit 1; }
endef

# Tests that fail today stay in the suite. Each line of the known-failing file holds three fields
# separated by tabs: the target, the one failure line that is known, and the reason. A listed
# target that fails counts as a known issue only when the check script finds that its runs ended
# normally and that every failure in its log is that line.
KNOWN_FAILING := dv/known_failing.txt
KNOWN_PYTHON ?= python3
KNOWN_CHECK := dv/scripts/known_failure.py
KNOWN_FORMAT_AWK := !/^\#/ && NF > 0 && (NF != 3 || $$1 == "" || $$2 == "" || $$3 == "") { \
	printf "%s:%d: expected a target, a failure line and a reason separated by tabs\n", FILENAME, FNR; bad = 1 } \
	END { exit bad }

TEST_TARGETS :=
-include $(wildcard dv/unit/*/unit.mk) dv/top/top.mk

$(VSIM_QUICK_TARGETS): VSIM_OPT = $(VSIM_OPT_QUICK)

# The psum testbench joins its rows to the buffer ports in a loop whose body passes the unroll limit,
# and the simulator then reports the ports as a combinational loop, so that build keeps the default
test-psum: VSIM_UNROLL =

.PHONY: help tools-check lint lint-lib lint-top elab elab-lib elab-top test coverage mutants model format-check clean
.PHONY: synth pnr equiv gate-sim pnr-units pnr-table

help:
	@echo "Targets: lint test coverage elab formal mutants model format-check clean"
	@echo "Also: lint-lib lint-top elab-lib elab-top, and one test-* target per test"
	@echo "Release: synth pnr equiv gate-sim pnr-units pnr-unit-LABEL pnr-table"

# Tools that no package registry serves must already be installed
tools-check:
	@for tool in $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT); do \
		$(call tool_require,$$tool,tools-check); echo "tools-check: found $$tool"; \
	done
	@$(VERILATOR) --version
	@$(SYNTH_LINT_CHECK)
	@echo "tools-check: found the synthesis linter"

# Lint: Verilator and slang on each build, one pass per target so the passes run side by side
LINT_JOBS ?= $(NPROC)
LINT_LIB_PASSES := $(addprefix lint-lib-verilator-,$(LIB_TOPS)) $(addprefix lint-lib-slang-,$(LIB_TOPS))
LINT_TOP_PASSES := $(addprefix lint-top-verilator-,$(MESH_DIMS)) $(addprefix lint-top-checkers-,$(MESH_DIMS)) \
	$(addprefix lint-top-slang-,$(MESH_DIMS))
ELAB_LIB_PASSES := $(addprefix elab-lib-,$(ELAB_LIB_TOPS))
ELAB_TOP_PASSES := $(addprefix elab-top-,$(MESH_DIMS))

.PHONY: lint-files elab-files $(LINT_LIB_PASSES) $(LINT_TOP_PASSES) $(ELAB_LIB_PASSES) $(ELAB_TOP_PASSES)

lint:
	@$(MAKE) --no-print-directory -k -j $(LINT_JOBS) --output-sync=target lint-lib lint-top

lint-lib: $(LINT_LIB_PASSES)

lint-top: $(LINT_TOP_PASSES)

lint-files:
	@$(call need_files,$(HN_FILES) $(HN_SVA_FILES) $(LIB_FILES) $(LIB_SVA_FILES) $(MACRO_STUBS) $(VERILATOR_WAIVERS) $(VERILATOR_SVA_WAIVERS) $(SLANG_WAIVERS),lint)

$(addprefix lint-lib-verilator-,$(LIB_TOPS)): lint-lib-verilator-%: lint-files
	@echo "lint: verilator $*"
	@$(VERILATOR) $(VLINT_SVA_FLAGS) --top-module $* $(addprefix -f ,$(LIB_FILES) $(MACRO_STUBS) $(LIB_SVA_FILES))

$(addprefix lint-lib-slang-,$(LIB_TOPS)): lint-lib-slang-%: lint-files
	@echo "lint: slang $*"
	@$(SLANG) $(SLANG_FLAGS) --top $* $(addprefix -f ,$(LIB_FILES) $(MACRO_STUBS) $(LIB_SVA_FILES))

$(addprefix lint-top-verilator-,$(MESH_DIMS)): lint-top-verilator-%: lint-files
	@echo "lint: verilator $(HN_TOP) MESH_DIM=$*"
	@$(VERILATOR) $(VLINT_FLAGS) --top-module $(HN_TOP) -GMESH_DIM=$* -f $(HN_FILES) -f $(MACRO_STUBS)

$(addprefix lint-top-checkers-,$(MESH_DIMS)): lint-top-checkers-%: lint-files
	@echo "lint: verilator $(HN_TOP) MESH_DIM=$* with checkers"
	@$(VERILATOR) $(VLINT_SVA_FLAGS) --top-module $(HN_TOP) -GMESH_DIM=$* \
		-f $(HN_FILES) -f $(MACRO_STUBS) -f $(HN_SVA_FILES)

$(addprefix lint-top-slang-,$(MESH_DIMS)): lint-top-slang-%: lint-files
	@echo "lint: slang $(HN_TOP) MESH_DIM=$*"
	@$(SLANG) $(SLANG_FLAGS) --top $(HN_TOP) -G MESH_DIM=$* -f $(HN_FILES) -f $(MACRO_STUBS)

# Elaboration by the synthesis linter, with clock gate and macros as black boxes
elab:
	@$(MAKE) --no-print-directory -k -j $(LINT_JOBS) --output-sync=target elab-lib elab-top

elab-lib: $(ELAB_LIB_PASSES)

elab-top: $(ELAB_TOP_PASSES)

elab-files:
	@$(SYNTH_LINT_CHECK)
	@$(call need_files,$(HN_FILES) $(LIB_FILES) $(MACRO_STUBS),elab)

$(ELAB_LIB_PASSES): elab-lib-%: elab-files
	@echo "elab: $*"
	@$(SYNTH_LINT) --top $* $(addprefix -f ,$(LIB_FILES) $(MACRO_STUBS))

$(ELAB_TOP_PASSES): elab-top-%: elab-files
	@echo "elab: $(HN_TOP) MESH_DIM=$*"
	@$(SYNTH_LINT) --top $(HN_TOP) -G MESH_DIM=$* -f $(HN_FILES) -f $(MACRO_STUBS)

# Tests: every fragment appends its targets to TEST_TARGETS. The targets run side by side, each
# into its own log, and a test that is listed in the known-failing file does not fail the step.
TEST_JOBS ?= $(NPROC)
TEST_TIMEOUT ?= 1800
TEST_RESULTS := $(BUILD_DIR)/results

# Start the longest targets first, so that short ones fill the cores at the end. The first two
# start both top-level simulator builds.
TEST_FIRST := test-top-rs-random test-top-2x2-rs-random test-cluster-folds test-cluster test-post \
	test-noc test-psum
TEST_ORDER = $(filter $(TEST_TARGETS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(TEST_TARGETS))

test:
	@test -n "$(strip $(TEST_TARGETS))" || { echo "test: no test targets registered"; exit 1; }
	@$(call need_files,$(KNOWN_FAILING) $(KNOWN_CHECK),test)
	@awk -F'\t' '$(KNOWN_FORMAT_AWK)' $(KNOWN_FAILING)
	@rm -rf $(TEST_RESULTS) && mkdir -p $(TEST_RESULTS)
	@echo "test: running $(words $(TEST_TARGETS)) targets, $(TEST_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(addprefix result-,$(TEST_ORDER)) || true
	@passed=0; failed=0; known=0; failures=""; \
	for target in $(TEST_TARGETS); do \
		result=$$(cat $(TEST_RESULTS)/$$target.result 2>/dev/null || echo missing); \
		case "$$result" in \
			passed) passed=$$((passed + 1)) ;; \
			known) known=$$((known + 1)) ;; \
			*) failed=$$((failed + 1)); failures="$$failures $$target" ;; \
		esac; \
	done; \
	test -z "$$failures" || echo "test: failing targets:$$failures"; \
	echo "test: $$(cat $(TEST_RESULTS)/*.cpu 2>/dev/null | awk '{total += $$1} END {print total + 0}') s CPU in all targets"; \
	echo "test: $$passed passed, $$failed failed, $$known failed as known issues"; \
	test $$failed -eq 0

# Run one test target into its log and record passed, known or failed, with the CPU time its
# processes used. A target that runs past TEST_TIMEOUT seconds (30 minutes unless the target sets
# its own) is stopped and counts as failed. A failing target is known only when it is listed and
# the check script accepts its log, and the script's verdict is appended to the log.
define hn_result
	@failure=$$(awk -F'\t' -v target="$(1)" '$$1 == target {print $$2}' $(KNOWN_FAILING)); \
	reason=$$(awk -F'\t' -v target="$(1)" '$$1 == target {print $$3}' $(KNOWN_FAILING)); \
	log=$(TEST_RESULTS)/$(1).log; start=$$(date +%s); status=0; known=0; \
	timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory $(1) > $$log 2>&1 || status=$$?; \
	times > $(TEST_RESULTS)/$(1).times; \
	cpu=$$(awk '$(CPU_SECONDS)' $(TEST_RESULTS)/$(1).times); echo "$$cpu" > $(TEST_RESULTS)/$(1).cpu; \
	spent="$$(( $$(date +%s) - start )) s, $$cpu s CPU"; \
	test $$status -ne 124 || echo "test: $(1) stopped after $(TEST_TIMEOUT) s" >> $$log; \
	if test $$status -ne 0 && test $$status -ne 124 && test -n "$$failure"; then \
		$(KNOWN_PYTHON) $(KNOWN_CHECK) --log $$log --failure "$$failure" > $$log.known 2>&1 && known=1 || true; \
		cat $$log.known >> $$log; \
	fi; \
	if test $$status -eq 0; then \
		echo passed > $(TEST_RESULTS)/$(1).result; \
		echo "test: $(1) passed in $$spent"; \
		test -z "$$failure" || echo "test: $(1) passes but is listed in $(KNOWN_FAILING)"; \
	elif test $$known -eq 1; then \
		echo known > $(TEST_RESULTS)/$(1).result; \
		echo "test: $(1) failed in $$spent, a known issue: $$reason"; \
	else \
		echo failed > $(TEST_RESULTS)/$(1).result; \
		tail -n 30 $$log; \
		test -z "$$failure" || echo "test: $(1) is listed in $(KNOWN_FAILING), but not for every failure in its log"; \
		echo "test: $(1) FAILED in $$spent, log in $$log"; \
	fi; \
	rm -f $$log.known
endef

# Top-level tests share one simulator build per mesh size, made once before they start
result-test-top-2x2-%: $(SIM_DIR)/top2x2/sim_top2x2
	$(call hn_result,test-top-2x2-$*)

result-test-top-%: $(TOP_DIR)/sim_top
	$(call hn_result,test-top-$*)

result-%:
	$(call hn_result,$*)

# Coverage of the runs of the last make test: every target must have left a result and every run a
# coverage file. A known failure has ended its runs normally, so it must have written its files
# too. The files are merged, and the summary applies the exclusions and the targets.
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_PYTHON ?= python3
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_SUMMARY := dv/coverage/summary.py

coverage:
	@$(call need_files,$(COVERAGE_EXCLUSIONS) $(COVERAGE_SUMMARY) $(KNOWN_FAILING),coverage)
	@command -v $(VERILATOR_COVERAGE) >/dev/null 2>&1 || { echo "coverage: $(VERILATOR_COVERAGE) not found on PATH"; exit 1; }
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@missing=0; \
	for target in $(TEST_TARGETS); do \
		test -f $(TEST_RESULTS)/$$target.result || { echo "coverage: $$target has no result, run make test first"; missing=1; continue; }; \
		test -s $(COVERAGE_LISTS)/$$target.list || { echo "coverage: $$target listed no coverage file"; missing=1; continue; }; \
		for file in $$(sort -u $(COVERAGE_LISTS)/$$target.list); do \
			if test -s "$$file"; then echo "$$file" >> $(COVERAGE_DIR)/files.txt; \
			else echo "coverage: $$target wrote no coverage file $$file"; missing=1; fi; \
		done; \
	done; \
	test $$missing -eq 0
	@echo "coverage: merging $$(wc -l < $(COVERAGE_DIR)/files.txt) coverage files"
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $$(cat $(COVERAGE_DIR)/files.txt) > $(COVERAGE_DIR)/merge.log 2>&1 \
		|| { cat $(COVERAGE_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }
	@$(COVERAGE_PYTHON) $(COVERAGE_SUMMARY) --data $(COVERAGE_DIR)/merged.dat --exclusions $(COVERAGE_EXCLUSIONS) \
		--known-failing $(KNOWN_FAILING) --covergroups dv --uncovered $(COVERAGE_DIR)/uncovered.txt

# Formal proofs on small builds, each under FORMAL_TIMEOUT seconds
FORMAL_TIMEOUT ?= 600

.PHONY: formal formal-pe-fill formal-equiv-router

formal:
	@FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) BUILD_DIR=$(BUILD_DIR) bash dv/formal/run.sh

formal-pe-fill:
	@FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) BUILD_DIR=$(BUILD_DIR) bash dv/formal/run.sh pe_fill

# Equivalence of a mutated router to the unmutated tree named by MUTANT_REFERENCE
formal-equiv-router:
	@test -n "$(MUTANT_REFERENCE)" || { echo "formal-equiv-router: MUTANT_REFERENCE is not set"; exit 1; }
	@EQUIV_TIMEOUT=$(FORMAL_TIMEOUT) EQUIV_WORK=$(BUILD_DIR)/formal/equiv_router \
		bash dv/formal/equiv.sh router $(MUTANT_REFERENCE)

# Murphi models, each run under a time limit
# Mutants of the units whose own tests pass, each in a copy of the tree
mutants:
	@bash mutants/run.sh --ci

model:
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "model: $(RUMUR) not found on PATH"; exit 1; }
	@models="$$(ls model/*.m 2>/dev/null || true)"; \
	test -n "$$models" || { echo "model: no model/*.m found"; exit 1; }; \
	mkdir -p $(BUILD_DIR)/model; \
	for source in $$models; do \
		name=$$(basename $$source .m); \
		echo "model: $$name"; \
		$(RUMUR) --output $(BUILD_DIR)/model/$$name.c $$source; \
		$(MODEL_CC) -std=c11 -O2 -mcx16 -o $(BUILD_DIR)/model/$$name \
			$(BUILD_DIR)/model/$$name.c -lpthread; \
		timeout $(MODEL_TIMEOUT) $(BUILD_DIR)/model/$$name \
			|| { echo "model: $$name failed or timed out"; exit 1; }; \
	done

# Formatting check of every SystemVerilog file
format-check:
	@files="$$(find rtl dv -name '*.sv' -o -name '*.svh' | sort)"; \
	test -n "$$files" || { echo "format-check: no sources found"; exit 1; }; \
	bad=0; \
	for file in $$files; do \
		$(VERIBLE_FORMAT) --verify $$file >/dev/null 2>&1 || { echo "format-check: $$file"; bad=1; }; \
	done; \
	test $$bad -eq 0

# Synthesis of the full build, timed at the slow corner
synth:
	@$(SYNTH_CHECK)
	@$(call need_files,$(SYNTH_FILE_LISTS) $(SYNTH_SDC) $(SYNTH_SCRIPT) $(SYNTH_LIBS),synth)
	@echo "synth: $(SYNTH_TOP) $(SYNTH_PARAMS)"
	$(call synth_run,$(SYNTH_TOP),$(SYNTH_PARAMS),$(SYNTH_FILE_LISTS),$(SYNTH_DIR))
	@cat $(SYNTH_DIR)/summary.txt
	@awk '$$1 == "worst_setup_slack_ps" && $$2 < 0 { exit 1 }' $(SYNTH_DIR)/summary.txt \
		|| { echo "synth: negative setup slack, paths in $(SYNTH_DIR)/setup_paths.rpt"; exit 1; }

# Layout of one build or unit through the flow's finish stage and its GDS merge at both corners,
# then the check of the merged GDS and the sign-off report
pnr:
	@$(SYNTH_CHECK)
	@$(PNR_CHECK)
	@command -v $(KLAYOUT) >/dev/null 2>&1 || { echo "pnr: $(KLAYOUT) not found on PATH"; exit 1; }
	@$(call need_files,$(PNR_FILE_LISTS) $(SYNTH_SDC) $(PNR_CONFIG) $(PNR_REPORT) $(PNR_GDS_CHECK),pnr)
	@echo "pnr: synthesis of $(PNR_NAME) ($(PNR_TOP) $(PNR_PARAMS))"
	@rm -f $(PNR_REPORTS)/hn_signoff.txt $(PNR_REPORTS)/hn_gds.txt $(PNR_RESULTS)/6_final.gds
	$(call synth_run,$(PNR_TOP),$(PNR_PARAMS),$(PNR_FILE_LISTS),$(PNR_DIR)/synth)
	@cat $(PNR_DIR)/synth/summary.txt
	@cmp -s $(PNR_DIR)/synth/$(PNR_TOP).v $(PNR_NETLIST) || cp $(PNR_DIR)/synth/$(PNR_TOP).v $(PNR_NETLIST)
	@echo "pnr: layout of $(PNR_NAME) to the merged GDS, log in $(PNR_DIR)/flow.log"
	$(call pnr_flow,$(PNR_CONFIG),$(PNR_DIR)/flow,$(PNR_TOP),$(PNR_NETLIST),finish) \
		> $(abspath $(PNR_DIR))/flow.log 2>&1 || { tail -n 40 $(abspath $(PNR_DIR))/flow.log; echo "pnr: layout failed"; exit 1; }
	@echo "pnr: check of the merged GDS, log in $(PNR_DIR)/gds.log"
	@$(KLAYOUT) -b -rd gds_file=$(abspath $(PNR_RESULTS))/6_final.gds -rd top_name=$(PNR_TOP) \
		-rd allow_empty='$(PNR_GDS_EMPTY_CELLS)' -rd out_file=$(abspath $(PNR_REPORTS))/hn_gds.txt -r $(PNR_GDS_CHECK) \
		> $(PNR_DIR)/gds.log 2>&1 || { tail -n 5 $(PNR_DIR)/gds.log; echo "pnr: the merged GDS is missing or empty"; }
	@echo "pnr: sign-off report"
	$(call pnr_flow,$(PNR_CONFIG),$(PNR_DIR)/flow,$(PNR_TOP),$(PNR_NETLIST),run RUN_SCRIPT=$(abspath $(PNR_REPORT))) \
		> $(abspath $(PNR_DIR))/report.log 2>&1 || { tail -n 40 $(abspath $(PNR_DIR))/report.log; echo "pnr: sign-off failed"; exit 1; }
	@cat $(PNR_REPORTS)/hn_signoff.txt

# Equivalence of the routed netlist to its RTL, after make pnr with the same PNR_NAME
equiv:
	@$(call need_files,$(PNR_RESULTS)/hn_route.v,equiv)
	@test -d $(PNR_DIR)/synth/stages || { echo "equiv: missing $(PNR_DIR)/synth/stages, run make pnr"; exit 1; }
	@rm -f $(PNR_DIR)/equiv.txt
	@$(EQUIV_RUN) $(PNR_DIR)/equiv $(PNR_TOP) $(PNR_RESULTS)/hn_route.v $(PNR_DIR)/synth/stages -- \
		$(EQUIV_REF_OPTIONS) $(addprefix -G ,$(PNR_PARAMS)) $(addprefix -f ,$(PNR_FILE_LISTS))
	@echo "equivalent" > $(PNR_DIR)/equiv.txt

# One row of the unit table from a sign-off summary; a missing line leaves a dash and fails the row
PNR_ROW_FORMAT := %-12s %-10s %8s %10s %13s %5s %8s %8s %8s %8s %8s %8s %8s %8s %7s %10s %6s\n
PNR_ROW_AWK := $$1 == "cells" { cells = $$2 } $$1 == "area_um2" { area = $$2 } \
	$$1 == "signal_nets" { nets = $$2 } $$1 == "routed_nets" { routed = $$2 } $$1 == "drc_violations" { drc = $$2 } \
	$$1 == "corner" { setup[$$2] = $$4; hold[$$2] = $$6; recovery[$$2] = $$8; removal[$$2] = $$10 } \
	$$1 == "result" { result = $$2 } \
	$$1 == "gds" { gds = ($$2 == "missing" || $$0 !~ / empty_masters 0 /) ? "no" : sprintf("%.1f", $$4 / 1e6) } \
	END { row = (result == "pass" && status == 0 && proof == "equivalent") ? "pass" : "fail"; \
	if (cells == "" || area == "" || routed == "" || drc == "") row = "fail"; \
	if (recovery["WC"] == "" || removal["WC"] == "" || recovery["BC"] == "" || removal["BC"] == "") row = "fail"; \
	if (gds == "" || gds == "no") row = "fail"; \
	printf "$(PNR_ROW_FORMAT)", unit, top, d(cells), d(area), d(routed) "/" d(nets), d(drc), d(setup["WC"]), \
	d(hold["WC"]), d(recovery["WC"]), d(removal["WC"]), d(setup["BC"]), d(hold["BC"]), d(recovery["BC"]), \
	d(removal["BC"]), d(gds), proof, row } \
	function d(value) { return value == "" ? "-" : value }

# Layout and equivalence of one unit: make pnr-unit-LABEL, with LABEL from PNR_UNITS. The unit's
# row of the table is written whether or not the steps pass.
pnr_unit_vars = PNR_NAME=$(1) PNR_TOP=$(firstword $(PNR_UNIT_$(1))) PNR_PARAMS="$(wordlist 2,9,$(PNR_UNIT_$(1)))" \
	EQUIV_UNKNOWN=$(or $(PNR_UNKNOWN_$(1)),held)
pnr-unit-%:
	@test -n "$(PNR_UNIT_$*)" || { echo "pnr-unit-$*: no unit $* (PNR_UNIT_$* is not set)"; exit 1; }
	@mkdir -p $(BUILD_DIR)/pnr/$*
	@rm -f $(BUILD_DIR)/pnr/$*/row.txt
	@status=0; \
	$(MAKE) --no-print-directory pnr $(call pnr_unit_vars,$*) || status=1; \
	$(MAKE) --no-print-directory equiv $(call pnr_unit_vars,$*) || status=1; \
	summary=$(BUILD_DIR)/pnr/$*/flow/reports/asap7/$(firstword $(PNR_UNIT_$*))_2x2/base/hn_signoff.txt; \
	test -f $$summary || summary=/dev/null; \
	proof=$$(cat $(BUILD_DIR)/pnr/$*/equiv.txt 2>/dev/null || echo unproved); \
	awk -v unit=$* -v top=$(firstword $(PNR_UNIT_$*)) -v proof=$$proof -v status=$$status \
		'$(PNR_ROW_AWK)' $$summary > $(BUILD_DIR)/pnr/$*/row.txt; \
	cat $(BUILD_DIR)/pnr/$*/row.txt; \
	exit $$status

# Every unit of PNR_UNITS in turn, then one row per unit. A unit whose layout, report or proof
# is missing or failed makes the whole target fail.
pnr-units:
	@mkdir -p $(BUILD_DIR)/pnr
	@for unit in $(PNR_UNITS); do \
		echo "pnr-units: $$unit"; \
		$(MAKE) --no-print-directory pnr-unit-$$unit > $(BUILD_DIR)/pnr/$$unit.log 2>&1 \
			&& echo "pnr-units: $$unit passed" || echo "pnr-units: $$unit failed, log in $(BUILD_DIR)/pnr/$$unit.log"; \
	done
	@$(MAKE) --no-print-directory pnr-table

# Table of the rows written so far
pnr-table:
	@{ printf '$(PNR_ROW_FORMAT)' unit top cells area_um2 routed drc setup_wc hold_wc recov_wc remov_wc \
		setup_bc hold_bc recov_bc remov_bc gds_mb equiv result; \
		for unit in $(PNR_UNITS); do \
			cat $(BUILD_DIR)/pnr/$$unit/row.txt 2>/dev/null || printf '%-12s no layout\n' $$unit; \
		done; } | tee $(PNR_UNITS_TABLE)
	@! grep -qv ' pass$$' <(tail -n +2 $(PNR_UNITS_TABLE)) || { echo "pnr-table: some units failed"; exit 1; }

# Synthesis of the 2x2 build for the gate-level test. Its timing is reported by make synth and
# does not stop the test.
$(GATE_SIM_NETLIST): $(wildcard rtl/*.sv rtl/*.f rtl/*/*.sv rtl/*/*.f) $(SYNTH_SDC) $(SYNTH_SCRIPT)
	@echo "gate-sim: synthesis of $(HN_TOP) MESH_DIM=2"
	@rm -f $@
	@$(MAKE) --no-print-directory synth SYNTH_PARAMS=MESH_DIM=2 SYNTH_DIR=$(GATE_SIM_DIR)/synth || true
	@$(call need_files,$@,gate-sim)

# One top-level test on the synthesized 2x2 build, started from X
gate-sim:
	@$(GATE_SIM_CHECK)
	@$(SYNTH_CHECK)
	@$(call need_files,$(HN_FILES) $(SYNTH_SDC) $(SYNTH_SCRIPT),gate-sim)
	@mkdir -p $(GATE_SIM_DIR) $(GATE_SIM_RUN_DIR)
	@$(MAKE) --no-print-directory $(GATE_SIM_NETLIST)
	@$(call need_files,$(GATE_SIM_RUN_NETLIST),gate-sim)
	@echo "gate-sim: $(GATE_SIM_TOP) test $(GATE_SIM_TEST) on $(GATE_SIM_RUN_NETLIST)"
	@# Give a copy of the netlist the mesh parameter that the testbench sets; it has no other use
	@sed -E '0,/^module $(HN_TOP) ?\(/s//module $(HN_TOP) #(parameter int MESH_DIM = 2) (/' \
		$(GATE_SIM_RUN_NETLIST) > $(GATE_SIM_RUN_DIR)/$(HN_TOP)_gate.v
	@grep -q '^module $(HN_TOP) #(parameter int MESH_DIM = 2)' $(GATE_SIM_RUN_DIR)/$(HN_TOP)_gate.v \
		|| { echo "gate-sim: no module $(HN_TOP) header in $(GATE_SIM_RUN_NETLIST)"; exit 1; }
	@rm -f $(GATE_SIM_RUN_DIR)/run.log
	@start=$$(date +%s); \
	$(call gate_sim_run,$(GATE_SIM_RUN_DIR)/$(HN_TOP)_gate.v,$(GATE_SIM_TOP),-G MESH_DIM=2 $(GATE_SIM_FILES),+test=$(subst -,_,$(GATE_SIM_TEST)) +dump_dir=$(GATE_SIM_RUN_DIR) $(GATE_SIM_PLUSARGS),$(GATE_SIM_RUN_DIR)/run.log); \
	echo "gate-sim: the run took $$(( $$(date +%s) - start )) s"
	@grep -E '^([A-Za-z0-9_.-]+: )?[0-9]+ passed, [0-9]+ failed' $(GATE_SIM_RUN_DIR)/run.log \
		| tail -n 1 | grep -Eq ' 0 failed$$' \
		|| { echo "gate-sim: no clean summary, see $(GATE_SIM_RUN_DIR)/run.log"; exit 1; }
	@$(if $(filter gate,$(GATE_SIM_TEST)),for check in $(GATE_SIM_KNOWN_CHECKS); do \
		grep -qxF "$$check" $(GATE_SIM_RUN_DIR)/run.log \
			|| { echo "gate-sim: no line '$$check' in $(GATE_SIM_RUN_DIR)/run.log"; exit 1; }; done)
	@grep -E '^([A-Za-z0-9_.-]+: )?[0-9]+ passed, [0-9]+ failed' $(GATE_SIM_RUN_DIR)/run.log | tail -n 1
	@echo "gate-sim: $(GATE_SIM_TEST) passed"

clean:
	rm -rf $(BUILD_DIR)

# Synthesis, layout, simulation and equivalence tool settings
#
# The Makefile includes this file. Every command line of the four external
# tools is written here, so that a change of tools touches this folder only.

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# Modules that synthesis keeps as black boxes
SYNTH_CLOCK_GATE := hn_clock_gate
SYNTH_MACROS := fakeram7_2048x39 fakeregfile_128x64

# Fail at once when a tool is not installed
tool_require = command -v $(1) >/dev/null 2>&1 || { echo "$(2): $(1) not found on PATH"; exit 1; }

# Synthesis linter: latches, loops, undriven and multiply driven nets are refused
SYNTH_LINT_CHECK = $(call tool_require,$(GATESYN),elab)
SYNTH_LINT = $(GATESYN) lint --rules chip --no-latches \
	--blackbox $(SYNTH_CLOCK_GATE) \
	$(addprefix --blackbox ,$(SYNTH_MACROS))

# Second simulator: run a testbench file list with a seed
# Example: make sim-poppy POPPY_TOP=tb_hn_common POPPY_FILES="-f dv/unit/common/tb.f"
POPPY_TOP ?=
POPPY_FILES ?=
POPPY_SEED ?= 1
POPPY_FLAGS ?= --seed $(POPPY_SEED) --timescale 1ns/1ps
POPPY_BUILD_DIR := $(BUILD_DIR)/poppy

.PHONY: sim-poppy
sim-poppy:
	@$(call tool_require,$(POPPY),sim-poppy)
	@test -n "$(POPPY_TOP)" || { echo "sim-poppy: set POPPY_TOP"; exit 1; }
	@test -n "$(POPPY_FILES)" || { echo "sim-poppy: set POPPY_FILES"; exit 1; }
	@mkdir -p $(POPPY_BUILD_DIR)
	$(POPPY) sim $(POPPY_FLAGS) --top $(POPPY_TOP) $(POPPY_FILES) \
		2>&1 | tee $(POPPY_BUILD_DIR)/$(POPPY_TOP).log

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

# Cell libraries of the slow corner, standard cells first because the first library sets the time
# unit, then the macros
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_LIBS := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# The layout platform bars these cells, so synthesis does too
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Synthesis script, run on one build: $(call synth_run,TOP,PARAMS,FILE_LISTS,OUT_DIR)
# The clock gate wrapper takes the platform's gate cell in synthesis.
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_DEFINES := HN_SYNTH_ASAP7_ICG
SYNTH_THREADS ?= $(NPROC)
SYNTH_PATHS ?= 20
SYNTH_RESET := rst_n
SYNTH_KEEP_MODULES ?= 0
SYNTH_CHECK = $(call tool_require,$(GATESYN),synth)
define synth_run
	@mkdir -p $(4)
	@HN_SYNTH_TOP='$(1)' HN_SYNTH_PARAMS='$(2)' HN_SYNTH_FILE_LISTS='$(3)' HN_SYNTH_OUT='$(4)' \
	HN_SYNTH_LIBS='$(SYNTH_LIBS)' HN_SYNTH_DONT_USE='$(SYNTH_DONT_USE)' HN_SYNTH_SDC='$(SYNTH_SDC)' \
	HN_SYNTH_DEFINES='$(SYNTH_DEFINES)' HN_SYNTH_THREADS='$(SYNTH_THREADS)' HN_SYNTH_PATHS='$(SYNTH_PATHS)' HN_SYNTH_RESET='$(SYNTH_RESET)' \
	HN_SYNTH_KEEP_MODULES='$(SYNTH_KEEP_MODULES)' \
	$(GATESYN) --run-record $(4)/run.json $(SYNTH_SCRIPT) > $(4)/synth.log 2>&1 \
		|| { tail -n 40 $(4)/synth.log; echo "synth: $(1) failed, log in $(4)/synth.log"; exit 1; }
endef

# Layout: the stock flow runs with laypnr as its OpenROAD and takes the synthesized netlist.
# $(call pnr_flow,CONFIG,WORK_DIR,TOP,NETLIST,TARGETS)
PNR_CHECK = $(call tool_require,$(LAYPNR),pnr); test -f $(FLOW_HOME)/Makefile \
	|| { echo "pnr: no flow at $(FLOW_HOME)"; exit 1; }
PNR_EXE = $(shell command -v $(LAYPNR))
define pnr_flow
	@mkdir -p $(2)
	@cd $(2) && env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES -u MAKELEVEL \
		make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
		PNR_TOP=$(3) PNR_NETLIST=$(abspath $(4)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NPROC) $(5)
endef

# Equivalence of the routed netlist to the RTL, guided by the synthesis stages. EQUIV_UNKNOWN is
# held (an x of the reference must match whatever value it takes) or any (it matches anything).
EQUIV_UNKNOWN ?= held
equiv_golden_x = $(if $(filter any,$(1)),dont_care,$(if $(filter held,$(1)),free,invalid))
EQUIV_RUN = GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQCHECK_GOLDEN_X=$(call equiv_golden_x,$(EQUIV_UNKNOWN)) \
	tools/eqcheck.sh
EQUIV_REF_OPTIONS = $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix -D ,$(SYNTH_DEFINES))

# Gate-level simulation of a synthesized netlist in Poppy, from X, with the platform's cell models
# and without their timing. $(call gate_sim_run,NETLIST,TB_TOP,TB_FILES,PLUSARGS,LOG) is one shell
# command, so that a recipe can time it.
ASAP7_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_SEED ?= 1
GATE_SIM_THREADS ?= $(NPROC)
GATE_SIM_CHECK = $(call tool_require,$(POPPY),gate-sim)
define gate_sim_run
	$(POPPY) sim --top $(2) --seed $(GATE_SIM_SEED) --threads $(GATE_SIM_THREADS) --build-threads $(GATE_SIM_THREADS) \
		--timescale 1ns/1ps -nospecify -D HN_GATE_SIM \
		$(addprefix -v ,$(ASAP7_CELL_MODELS)) $(1) $(3) $(4) > $(5) 2>&1 \
		|| { tail -n 40 $(5); echo "gate-sim: the simulation failed, log in $(5)"; exit 1; }
endef

# Synthesis of each unit on its own, one at a time, and a table of cells, registers, area and
# slack per unit. SYNTH_UNITS names some of them; by default all run.
SYNTH_UNITS_DIR ?= $(BUILD_DIR)/synth_units
SYNTH_UNITS ?=

.PHONY: synth-units
synth-units:
	@$(SYNTH_CHECK)
	@MAKE='$(MAKE)' tools/synth_units.sh $(SYNTH_UNITS_DIR) $(SYNTH_UNITS)

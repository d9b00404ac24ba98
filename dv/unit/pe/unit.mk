# Processing element and cluster tests

TEST_TARGETS += test-pe test-cluster test-cluster-folds

PE_TB_SEEDS := 1 2 3 4 5 6
CLUSTER_TB_SEEDS := 1 2 3
CLUSTER_CASE_SEEDS := 1 2

# Cases of the cluster testbench; set either list on the command line to run fewer
CLUSTER_CASES := random skip port trailing parity stride preload fallback disable
CLUSTER_FOLD_CASES := chain reload spill both fmaps flush preload_flush

# Run cluster cases from the shared build: $(call cluster_run,NAME,CASES)
# The random case takes three seeds and every other case two.
define cluster_case
	$(call hn_vrun,$(1),$(if $(filter random,$(2)),$(CLUSTER_TB_SEEDS),$(CLUSTER_CASE_SEEDS)),+seed=$$seed +case=$(2),pe_cluster,$(2))
endef
define newline


endef
cluster_run = $(foreach case,$(2),$(call cluster_case,$(1),$(case))$(newline))

# One cluster build serves every cluster target. Under make test it is built once before the
# targets start, so that they run side by side without building it twice.
CLUSTER_SIM := $(SIM_DIR)/pe_cluster/sim_pe_cluster
CLUSTER_SOURCES = $(wildcard rtl/hn_pkg.sv rtl/common/*.sv rtl/common/*.f rtl/common/sva/*.sv \
	rtl/cluster/*.sv rtl/cluster/*.f rtl/cluster/sva/*.sv dv/unit/pe/tb_cluster.f dv/unit/pe/tb_hn_cluster.sv)

# Coverage points keep the simulator from splitting the ready signals of a PE column's psum chain,
# which it then reports as a combinational loop (UNOPTFLAT, a simulation speed warning). The
# synthesis linter finds no loop in the same RTL, so a warning does not stop this build.
$(CLUSTER_SIM): VSIM_WARN = -Wno-fatal

$(CLUSTER_SIM): $(CLUSTER_SOURCES) $(VSIM_STAMP)
	$(call hn_vbuild,pe_cluster,tb_hn_cluster,-f dv/unit/pe/tb_cluster.f)

result-test-cluster result-test-cluster-folds: $(CLUSTER_SIM)

.PHONY: test-pe test-cluster test-cluster-folds test-cluster-all
test-pe:
	$(call hn_vbuild,pe,tb_hn_pe,-f dv/unit/pe/tb.f)
	$(call hn_vrun,pe,$(PE_TB_SEEDS),+seed=$$seed)

# Whole clusters: switch, sequencer, PEs and output stage
test-cluster: $(CLUSTER_SIM)
	$(call cluster_run,pe_cluster,$(CLUSTER_CASES))

# Chains, reload, spill, several fmaps and flush, as a target of its own so both halves run at once
test-cluster-folds: $(CLUSTER_SIM)
	$(call cluster_run,pe_cluster_folds,$(CLUSTER_FOLD_CASES))

# Every cluster case in one target, for the mutant rows of the cluster
test-cluster-all: $(CLUSTER_SIM)
	$(call cluster_run,pe_cluster_all,$(CLUSTER_CASES) $(CLUSTER_FOLD_CASES))

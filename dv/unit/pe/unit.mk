# Processing element and cluster tests

TEST_TARGETS += test-pe test-cluster test-cluster-folds

PE_TB_SEEDS := 1 2 3 4 5 6
CLUSTER_TB_SEEDS := 1 2 3
CLUSTER_CASE_SEEDS := 1 2

# Cases of the cluster testbench; set either list on the command line to run fewer
CLUSTER_CASES := random skip port trailing parity stride
CLUSTER_FOLD_CASES := chain reload spill both fmaps flush

# Run cluster cases from one build: $(call cluster_run,NAME,CASES)
# The random case takes three seeds and every other case two.
define cluster_case
	$(call hn_vrun,$(1),$(if $(filter random,$(2)),$(CLUSTER_TB_SEEDS),$(CLUSTER_CASE_SEEDS)),+seed=$$seed +case=$(2))
endef
define newline


endef
cluster_run = $(foreach case,$(2),$(call cluster_case,$(1),$(case))$(newline))

.PHONY: test-pe test-cluster test-cluster-folds test-cluster-all
test-pe:
	$(call hn_vbuild,pe,tb_hn_pe,-f dv/unit/pe/tb.f)
	$(call hn_vrun,pe,$(PE_TB_SEEDS),+seed=$$seed)

# Whole clusters: switch, sequencer, PEs and output stage
test-cluster:
	$(call hn_vbuild,pe_cluster,tb_hn_cluster,-f dv/unit/pe/tb_cluster.f)
	$(call cluster_run,pe_cluster,$(CLUSTER_CASES))

# Chains, reload, spill, several fmaps and flush, in a build of their own so both halves run at once
test-cluster-folds:
	$(call hn_vbuild,pe_cluster_folds,tb_hn_cluster,-f dv/unit/pe/tb_cluster.f)
	$(call cluster_run,pe_cluster_folds,$(CLUSTER_FOLD_CASES))

# Every cluster case from a single build, for the mutant rows of the cluster
test-cluster-all:
	$(call hn_vbuild,pe_cluster_all,tb_hn_cluster,-f dv/unit/pe/tb_cluster.f)
	$(call cluster_run,pe_cluster_all,$(CLUSTER_CASES) $(CLUSTER_FOLD_CASES))

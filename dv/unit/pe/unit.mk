# Processing element and cluster tests

TEST_TARGETS += test-pe test-cluster test-cluster-folds

PE_TB_SEEDS := 1 2 3 4 5 6
CLUSTER_TB_SEEDS := 1 2 3
CLUSTER_CASE_SEEDS := 1 2

.PHONY: test-pe test-cluster test-cluster-folds test-cluster-all
test-pe:
	$(call hn_vbuild,pe,tb_hn_pe,-f dv/unit/pe/tb.f)
	$(call hn_vrun,pe,$(PE_TB_SEEDS),+seed=$$seed)

# Whole clusters: switch, sequencer, PEs and output stage
test-cluster:
	$(call hn_vbuild,pe_cluster,tb_hn_cluster,-f dv/unit/pe/tb_cluster.f)
	$(call hn_vrun,pe_cluster,$(CLUSTER_TB_SEEDS),+seed=$$seed)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=skip)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=port)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=trailing)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=parity)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=stride)

# Chains, reload, spill, several fmaps and flush, in a build of their own so both halves run at once
test-cluster-folds:
	$(call hn_vbuild,pe_cluster_folds,tb_hn_cluster,-f dv/unit/pe/tb_cluster.f)
	$(call hn_vrun,pe_cluster_folds,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=chain)
	$(call hn_vrun,pe_cluster_folds,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=reload)
	$(call hn_vrun,pe_cluster_folds,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=spill)
	$(call hn_vrun,pe_cluster_folds,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=both)
	$(call hn_vrun,pe_cluster_folds,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=fmaps)
	$(call hn_vrun,pe_cluster_folds,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=flush)

# Every cluster case, for the mutant rows of the cluster
test-cluster-all: test-cluster test-cluster-folds

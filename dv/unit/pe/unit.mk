# Processing element and cluster tests

TEST_TARGETS += test-pe test-cluster

PE_TB_SEEDS := 1 2 3 4 5 6
CLUSTER_TB_SEEDS := 1 2 3
CLUSTER_CASE_SEEDS := 1 2

.PHONY: test-pe test-cluster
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
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=chain)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=reload)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=spill)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=both)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=fmaps)
	$(call hn_vrun,pe_cluster,$(CLUSTER_CASE_SEEDS),+seed=$$seed +case=flush)

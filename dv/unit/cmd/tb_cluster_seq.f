rtl/hn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/cluster/cluster.f
-f rtl/cluster/cluster_sva.f
dv/unit/cmd/tb_hn_cluster_seq.sv

rtl/hn_pkg.sv
-f rtl/cluster/cluster.f
-f rtl/cluster/cluster_sva.f
dv/unit/pe/tb_hn_pe.sv

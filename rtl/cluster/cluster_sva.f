rtl/cluster/sva/hn_pe_checker.sv
rtl/cluster/sva/hn_cluster_switch_checker.sv
rtl/cluster/sva/hn_cluster_out_checker.sv
rtl/cluster/sva/hn_cluster_checker.sv
rtl/cluster/sva/hn_cluster_bind.sv

rtl/cluster/hn_cluster_pkg.sv
rtl/cluster/hn_pe_fetch.sv
rtl/cluster/hn_pe_mac.sv
rtl/cluster/hn_pe.sv
rtl/cluster/hn_cluster_seq.sv
rtl/cluster/hn_cluster_switch.sv
rtl/cluster/hn_cluster_out.sv
rtl/cluster/hn_cluster.sv

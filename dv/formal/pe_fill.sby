[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top hn_formal_pe_fill hn_pkg.sv hn_cluster_pkg.sv hn_pe_mac.sv hn_pe_fetch.sv hn_pe.sv hn_formal_pe_fill.sv
prep -top hn_formal_pe_fill

[files]
../../rtl/hn_pkg.sv
../../rtl/cluster/hn_cluster_pkg.sv
../../rtl/cluster/hn_pe_mac.sv
../../rtl/cluster/hn_pe_fetch.sv
../../rtl/cluster/hn_pe.sv
hn_formal_pe_fill.sv

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top hn_formal_psum_order hn_pkg.sv hn_psum_pkg.sv hn_rr_arb.sv hn_pointer_skid.sv hn_psum_walk.sv hn_psum_stream.sv hn_psum_outstanding.sv hn_psum_spill.sv hn_psum_reload.sv hn_gbuf_ecc_report.sv hn_psum.sv hn_formal_psum_order.sv
prep -top hn_formal_psum_order
flatten
memory_map
opt -full

[files]
../../rtl/hn_pkg.sv
../../rtl/psum/hn_psum_pkg.sv
../../rtl/common/hn_rr_arb.sv
../../rtl/common/hn_pointer_skid.sv
../../rtl/psum/hn_psum_walk.sv
../../rtl/psum/hn_psum_stream.sv
../../rtl/psum/hn_psum_outstanding.sv
../../rtl/psum/hn_psum_spill.sv
../../rtl/psum/hn_psum_reload.sv
../../rtl/gbuf/hn_gbuf_ecc_report.sv
../../rtl/psum/hn_psum.sv
hn_formal_psum_order.sv

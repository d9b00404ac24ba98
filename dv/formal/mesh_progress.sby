[tasks]
invariants
bound

[options]
mode prove
invariants: depth 2
bound: depth 12

[engines]
smtbmc bitwuzla

[script]
invariants: read_slang --top hn_formal_mesh -G PROGRESS=1 -G CHECK_BOUND=0 hn_pkg.sv hn_noc_fifo.sv hn_router.sv hn_mesh.sv hn_formal_mesh.sv
bound: read_slang --top hn_formal_mesh -G PROGRESS=1 -G CHECK_BOUND=1 hn_pkg.sv hn_noc_fifo.sv hn_router.sv hn_mesh.sv hn_formal_mesh.sv
prep -top hn_formal_mesh
flatten
memory_map
opt -full

[files]
../../rtl/hn_pkg.sv
../../rtl/noc/hn_noc_fifo.sv
../../rtl/noc/hn_router.sv
../../rtl/noc/hn_mesh.sv
hn_formal_mesh.sv

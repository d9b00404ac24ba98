[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top hn_formal_mesh -G PROGRESS=1 hn_pkg.sv hn_noc_fifo.sv hn_router.sv hn_mesh.sv hn_formal_mesh.sv
prep -top hn_formal_mesh

[files]
../../rtl/hn_pkg.sv
../../rtl/noc/hn_noc_fifo.sv
../../rtl/noc/hn_router.sv
../../rtl/noc/hn_mesh.sv
hn_formal_mesh.sv

[tasks]
r00
r01
r10
r11

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
r00: read_slang --top hn_formal_router -G ROW=0 -G COL=0 -G PROGRESS=1 hn_pkg.sv hn_noc_fifo.sv hn_router.sv hn_formal_router.sv
r01: read_slang --top hn_formal_router -G ROW=0 -G COL=1 -G PROGRESS=1 hn_pkg.sv hn_noc_fifo.sv hn_router.sv hn_formal_router.sv
r10: read_slang --top hn_formal_router -G ROW=1 -G COL=0 -G PROGRESS=1 hn_pkg.sv hn_noc_fifo.sv hn_router.sv hn_formal_router.sv
r11: read_slang --top hn_formal_router -G ROW=1 -G COL=1 -G PROGRESS=1 hn_pkg.sv hn_noc_fifo.sv hn_router.sv hn_formal_router.sv
prep -top hn_formal_router
flatten
memory_map
opt -full

[files]
../../rtl/hn_pkg.sv
../../rtl/noc/hn_noc_fifo.sv
../../rtl/noc/hn_router.sv
hn_formal_router.sv

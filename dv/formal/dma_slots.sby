[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top hn_formal_dma_slots hn_pkg.sv hn_dma_pkg.sv hn_dma_slots.sv hn_formal_dma_slots.sv
prep -top hn_formal_dma_slots
flatten
memory_map
opt -full

[files]
../../rtl/hn_pkg.sv
../../rtl/dma/hn_dma_pkg.sv
../../rtl/dma/hn_dma_slots.sv
hn_formal_dma_slots.sv

rtl/dma/hn_dma_pkg.sv
rtl/dma/hn_dma_walk.sv
rtl/dma/hn_dma_split.sv
rtl/dma/hn_dma_land.sv
rtl/dma/hn_dma_slots.sv
rtl/dma/hn_dma_read.sv
rtl/dma/hn_dma_write.sv
rtl/dma/hn_dma_wdata.sv
rtl/dma/hn_dma.sv

rtl/dma/sva/hn_dma_checker.sv
rtl/dma/sva/hn_dma_slots_checker.sv
rtl/dma/sva/hn_dma_wdata_checker.sv
rtl/dma/sva/hn_dma_bind.sv
rtl/dma/sva/hn_dma_slots_bind.sv
rtl/dma/sva/hn_dma_wdata_bind.sv

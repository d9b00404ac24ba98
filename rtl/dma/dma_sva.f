rtl/dma/sva/hn_dma_checker.sv
rtl/dma/sva/hn_dma_bind.sv

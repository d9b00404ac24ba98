// DMA checker bind

bind hn_dma hn_dma_checker u_checker (.*);

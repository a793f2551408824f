// Proof properties of the DMA ring ordering, bound into every instance for simulation
bind bk_host_dma bk_host_dma_checker u_formal_checker (.*);

// The DMA engine with the ring ordering proof's properties bound in
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_host_dma_ring.sv
rtl/bk_host_dma.sv
formal/host_dma/bk_host_dma_checker.sv
formal/host_dma/bk_host_dma_bind.sv

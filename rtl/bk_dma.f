// DMA engine with the package it uses
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_host_dma_ring.sv
rtl/bk_host_dma.sv

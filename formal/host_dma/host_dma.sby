[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30
timeout 1800

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top bk_host_dma_formal bk_pkg.sv bk_reset_stage.sv bk_host_dma_ring.sv bk_host_dma.sv bk_host_dma_formal.sv
prep -top bk_host_dma_formal
memory_map

[files]
../../rtl/bk_pkg.sv
../../rtl/bk_reset_stage.sv
../../rtl/bk_host_dma_ring.sv
../../rtl/bk_host_dma.sv
../../formal/host_dma/bk_host_dma_formal.sv

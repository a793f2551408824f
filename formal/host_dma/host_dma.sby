[tasks]
prove
meeting
cover

[options]
prove: mode prove
prove: depth 6
meeting: mode prove
cover: mode cover
cover: depth 30
timeout 1800

[engines]
prove: smtbmc yices
meeting: abc pdr
cover: smtbmc yices

[script]
read_slang --top bk_host_dma_formal bk_pkg.sv bk_host_dma_ring.sv bk_host_dma.sv bk_host_dma_formal.sv
prep -top bk_host_dma_formal
memory_map
meeting: chformal -assume -remove c:*m_no_rise_at_response
meeting: chformal -assert -remove c:* c:*a_advance_by_one %d

[files]
../../rtl/bk_pkg.sv
../../rtl/bk_host_dma_ring.sv
../../rtl/bk_host_dma.sv
../../formal/host_dma/bk_host_dma_formal.sv

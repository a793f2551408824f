[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock on
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bk_async_fifo_formal bk_pkg.sv bk_sync.sv bk_reset_sync.sv bk_async_fifo.sv bk_async_fifo_formal.sv
prep -top bk_async_fifo_formal
memory_map

[files]
../../rtl/bk_pkg.sv
../../rtl/bk_sync.sv
../../rtl/bk_reset_sync.sv
../../rtl/bk_async_fifo.sv
../../formal/async_fifo/bk_async_fifo_formal.sv

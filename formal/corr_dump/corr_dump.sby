[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bk_corr_dump_formal bk_pkg.sv bk_ram_1r1w.sv bk_corr_dump_fifo.sv bk_corr_dump_arb.sv bk_corr_dump_formal.sv
prep -top bk_corr_dump_formal
memory_map

[files]
../../rtl/bk_pkg.sv
../../rtl/bk_ram_1r1w.sv
../../rtl/bk_corr_dump_fifo.sv
../../rtl/bk_corr_dump_arb.sv
../../formal/corr_dump/bk_corr_dump_formal.sv

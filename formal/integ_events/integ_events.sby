[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 1800

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top bk_integ_events_formal bk_pkg.sv bk_ram_1r1w.sv bk_integ_events.sv bk_integ_events_formal.sv
prep -top bk_integ_events_formal
memory_map

[files]
../../rtl/bk_pkg.sv
../../rtl/bk_ram_1r1w.sv
../../rtl/bk_integ_events.sv
../../formal/integ_events/bk_integ_events_formal.sv

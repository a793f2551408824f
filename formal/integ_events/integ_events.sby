[tasks]
prove
valid
valid_host
cover

[options]
prove: mode prove
valid: mode prove
valid_host: mode prove
cover: mode cover
cover: depth 24
timeout 1800

[engines]
prove: abc pdr
valid: abc pdr
valid_host: abc pdr
cover: smtbmc yices

[script]
read_slang --top bk_integ_events_formal bk_pkg.sv bk_ram_1r1w.sv bk_integ_events.sv bk_integ_events_formal.sv
prep -top bk_integ_events_formal
memory_map
prove: chformal -remove c:a_valid_when_held c:m_pops_apart
valid: chformal -remove c:a_* c:a_valid_when_held %d c:m_pops_apart
valid_host: chformal -remove c:a_* c:a_valid_when_held %d
cover: chformal -remove c:m_pops_apart

[files]
../../rtl/bk_pkg.sv
../../rtl/bk_ram_1r1w.sv
../../rtl/bk_integ_events.sv
../../formal/integ_events/bk_integ_events_formal.sv

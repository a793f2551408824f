[tasks]
prove
bounded
cover

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 56
cover: mode cover
cover: depth 40
timeout 1800

[engines]
prove: abc pdr
bounded: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top bk_acqq_formal bk_pkg.sv bk_acq_pkg.sv bk_ram_1r1w.sv bk_acqq_fifo.sv bk_acqq_requests.sv bk_acqq_build.sv bk_acqq_handoff.sv bk_acqq.sv bk_acqq_formal.sv
prep -top bk_acqq_formal
memory_map
prove: chformal -remove c:a_cancel_recorded c:a_handoff_recorded c:a_handoff_to_target c:a_no_cancelled_handoff c:a_software_in_order
bounded: chformal -assert -remove c:a_* c:a_cancel_recorded c:a_handoff_recorded c:a_handoff_to_target c:a_no_cancelled_handoff c:a_software_in_order %d

[files]
../../rtl/bk_pkg.sv
../../rtl/bk_acq_pkg.sv
../../rtl/bk_ram_1r1w.sv
../../rtl/bk_acqq_fifo.sv
../../rtl/bk_acqq_requests.sv
../../rtl/bk_acqq_build.sv
../../rtl/bk_acqq_handoff.sv
../../rtl/bk_acqq.sv
../../formal/acq_queue/bk_acqq_formal.sv

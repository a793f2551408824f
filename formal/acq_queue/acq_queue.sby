[tasks]
prove
bounded
cover

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 30
cover: mode cover
cover: depth 40
timeout 3600

[engines]
prove: abc pdr
bounded: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top bk_acqq_formal bk_pkg.sv bk_reset_stage.sv bk_acq_pkg.sv bk_ram_1r1w.sv bk_acqq_fifo.sv bk_acqq_requests.sv bk_acqq_build.sv bk_acqq_handoff_free.sv bk_acqq.sv bk_acqq_formal.sv
cutpoint w:dut.u_handoff.finish_now w:dut.u_handoff.free_apply_index w:dut.u_handoff.free_lane_rate
prep -top bk_acqq_formal
memory_map
prove: chformal -remove c:a_cancel_recorded c:a_handoff_recorded c:a_handoff_to_target c:a_no_cancelled_handoff c:a_software_in_order
bounded: chformal -assert -remove c:a_software_only_queued c:a_level c:a_push_while_room c:a_reacq_only_owed c:a_one_job c:a_record_per_job c:a_alternate c:*l_generation_copy c:*l_requested_owed c:l_state_legal c:l_running_state c:l_last_reacq c:l_handoff_computing c:l_pending_slot c:l_hold_before

[files]
../../rtl/bk_pkg.sv
../../rtl/bk_reset_stage.sv
../../rtl/bk_acq_pkg.sv
../../rtl/bk_ram_1r1w.sv
../../rtl/bk_acqq_fifo.sv
../../rtl/bk_acqq_requests.sv
../../rtl/bk_acqq_build.sv
../../formal/acq_queue/bk_acqq_handoff_free.sv
../../rtl/bk_acqq.sv
../../formal/acq_queue/bk_acqq_formal.sv

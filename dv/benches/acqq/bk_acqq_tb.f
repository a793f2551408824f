rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_acq_pkg.sv
rtl/bk_corr_pkg.sv
rtl/bk_ram_1rw_macros.sv
rtl/bk_ram_1rw.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1r1w.sv
rtl/bk_snap_replay.sv
rtl/bk_snap.sv
rtl/bk_acq_pe.sv
rtl/bk_acq_token.sv
rtl/bk_acq_head.sv
rtl/bk_acq_results.sv
rtl/bk_acq.sv
rtl/bk_acqq_fifo.sv
rtl/bk_acqq_requests.sv
rtl/bk_acqq_build.sv
rtl/bk_acqq_handoff.sv
rtl/bk_acqq.sv
dv/benches/acqq/bk_acqq_tb.sv

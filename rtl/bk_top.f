// Product sources in compile order
rtl/bk_pkg.sv
rtl/bk_integ_pkg.sv
rtl/bk_lock_cn0_pkg.sv
rtl/bk_acq_pkg.sv
rtl/bk_sync.sv
rtl/bk_reset_sync.sv
rtl/bk_reset_copies.sv
rtl/bk_reset_stage.sv
rtl/bk_ram_1rw_macros.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1rw.sv
rtl/bk_ram_1r1w.sv
rtl/bk_async_fifo.sv
rtl/bk_fe_write.sv
rtl/bk_fe_read.sv
rtl/bk_fe_timer.sv
rtl/bk_fe_dc.sv
rtl/bk_fe_blank.sv
rtl/bk_fe_window.sv
rtl/bk_fe_events.sv
rtl/bk_fe.sv
rtl/bk_corr_pkg.sv
rtl/bk_code_lane.sv
rtl/bk_code_acq.sv
rtl/bk_code.sv
rtl/bk_corr_config.sv
rtl/bk_corr_check.sv
rtl/bk_corr_apply.sv
rtl/bk_corr_dump_fifo.sv
rtl/bk_corr_dump_arb.sv
rtl/bk_corr_events.sv
rtl/bk_corr_tables.sv
rtl/bk_corr_end.sv
rtl/bk_corr_retire.sv
rtl/bk_corr_lane.sv
rtl/bk_corr.sv
rtl/bk_loop_norm.sv
rtl/bk_loop_disc.sv
rtl/bk_loop_gains.sv
rtl/bk_loop_mac.sv
rtl/bk_loop_sum.sv
rtl/bk_loop_filter.sv
rtl/bk_cordic.sv
rtl/bk_loop.sv
rtl/bk_lock_part.sv
rtl/bk_lock_nav.sv
rtl/bk_lock.sv
rtl/bk_integ_status.sv
rtl/bk_integ_head.sv
rtl/bk_integ_tail.sv
rtl/bk_integ_writer.sv
rtl/bk_integ_band.sv
rtl/bk_integ_events.sv
rtl/bk_integ.sv
rtl/bk_meas_epoch.sv
rtl/bk_meas_build.sv
rtl/bk_meas.sv
rtl/bk_host_dma_ring.sv
rtl/bk_host_dma.sv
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
rtl/bk_host_regs_pkg.sv
rtl/bk_host_tables.sv
rtl/bk_host_slot.sv
rtl/bk_host_regs_bus.sv
rtl/bk_host_regs_global.sv
rtl/bk_host_regs_dma.sv
rtl/bk_host_regs_acq.sv
rtl/bk_host_regs.sv
rtl/bk_glue.sv
rtl/bk_top.sv

// Lock detector and integrity manager under the bench top
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_integ_pkg.sv
rtl/bk_lock_cn0_pkg.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1r1w.sv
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
dv/benches/integ/bk_integ_tb.sv

rtl/bk_pkg.sv
rtl/bk_sync.sv
rtl/bk_reset_sync.sv
rtl/bk_reset_stage.sv
rtl/bk_async_fifo.sv
rtl/bk_fe_write.sv
rtl/bk_fe_read.sv
rtl/bk_fe_timer.sv
rtl/bk_fe_dc.sv
rtl/bk_fe_blank.sv
rtl/bk_fe_window.sv
rtl/bk_fe_events.sv
rtl/bk_fe.sv
dv/benches/fe/bk_fe_tb.sv

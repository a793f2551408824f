// Integrity manager with the package and RAM wrapper it uses
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_integ_pkg.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1r1w.sv
rtl/bk_integ_status.sv
rtl/bk_integ_head.sv
rtl/bk_integ_tail.sv
rtl/bk_integ_writer.sv
rtl/bk_integ_band.sv
rtl/bk_integ_events.sv
rtl/bk_integ.sv

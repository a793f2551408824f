// Correlator and code unit with the package and wrappers they use
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_ram_1rw_macros.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1rw.sv
rtl/bk_ram_1r1w.sv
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

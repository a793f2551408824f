// Capture and replay with the package and wrappers they use
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_acq_pkg.sv
rtl/bk_corr_pkg.sv
rtl/bk_ram_1rw_macros.sv
rtl/bk_ram_1rw.sv
rtl/bk_snap_replay.sv
rtl/bk_snap.sv

// Measurement unit with the package and RAM wrapper it uses
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1r1w.sv
rtl/bk_meas_epoch.sv
rtl/bk_meas_build.sv
rtl/bk_meas.sv

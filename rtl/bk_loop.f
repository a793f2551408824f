// Loop processor sources in compile order
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1r1w.sv
rtl/bk_cordic.sv
rtl/bk_loop_norm.sv
rtl/bk_loop_disc.sv
rtl/bk_loop_mac.sv
rtl/bk_loop_gains.sv
rtl/bk_loop_sum.sv
rtl/bk_loop_filter.sv
rtl/bk_loop.sv

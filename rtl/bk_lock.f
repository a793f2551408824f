// Lock detector with the package and RAM wrapper it uses
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_integ_pkg.sv
rtl/bk_lock_cn0_pkg.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1r1w.sv
rtl/bk_lock_part.sv
rtl/bk_lock_nav.sv
rtl/bk_lock.sv

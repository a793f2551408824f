// Package and shared wrappers
rtl/bk_pkg.sv
rtl/bk_sync.sv
rtl/bk_reset_sync.sv
rtl/bk_reset_copies.sv
rtl/bk_reset_stage.sv
rtl/bk_ram_1rw_macros.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1rw.sv
rtl/bk_ram_1r1w.sv
rtl/bk_async_fifo.sv

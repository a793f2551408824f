// Acquisition chain with the package and wrappers it uses
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_acq_pkg.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1r1w.sv
rtl/bk_acq_pe.sv
rtl/bk_acq_token.sv
rtl/bk_acq_head.sv
rtl/bk_acq_results.sv
rtl/bk_acq.sv

// Acquisition job queue with the package and wrappers it uses
rtl/bk_pkg.sv
rtl/bk_reset_stage.sv
rtl/bk_acq_pkg.sv
rtl/bk_ram_1r1w_macros.sv
rtl/bk_ram_1r1w.sv
rtl/bk_acqq_fifo.sv
rtl/bk_acqq_requests.sv
rtl/bk_acqq_build.sv
rtl/bk_acqq_handoff.sv
rtl/bk_acqq.sv

// The async FIFO with the proof's properties bound in
rtl/bk_pkg.sv
rtl/bk_sync.sv
rtl/bk_reset_sync.sv
rtl/bk_async_fifo.sv
formal/async_fifo/bk_async_fifo_checker.sv
formal/async_fifo/bk_async_fifo_bind.sv

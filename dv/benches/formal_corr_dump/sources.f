// Lane dump FIFOs and arbiter with the dump proof's properties bound in
rtl/bk_pkg.sv
rtl/bk_ram_1r1w.sv
rtl/bk_corr_dump_fifo.sv
rtl/bk_corr_dump_arb.sv
formal/corr_dump/bk_corr_dump_fifo_checker.sv
formal/corr_dump/bk_corr_dump_arb_checker.sv
formal/corr_dump/bk_corr_dump_bind.sv
dv/benches/formal_corr_dump/bk_corr_dump_tb.sv

// Proof properties of the dump FIFOs and their arbiter, bound in for simulation
bind bk_corr_dump_fifo bk_corr_dump_fifo_checker #(
    .DEPTH (DEPTH),
    .dump_t(dump_t)
) u_formal_checker (.*);

bind bk_corr_dump_arb bk_corr_dump_arb_checker #(
    .LANES (LANES),
    .dump_t(dump_t)
) u_formal_checker (.*);

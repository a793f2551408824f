// Proof properties of the lane entries, bound into every lane for simulation
bind bk_corr_lane bk_corr_entries_checker #(
    .SLOTS_PER_LANE(SLOTS_PER_LANE)
) u_formal_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flags       (flags),
    .entry_write (entry_write),
    .config_we   (config_we),
    .config_waddr(config_waddr),
    .config_wdata(config_wdata),
    .r4          (r4),
    .r7_dump     (r7_dump),
    .flag_update (flag_update)
);

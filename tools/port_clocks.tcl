# Flow hook of tools/pnr.sh: the virtual clock of bk_fe's sample port takes the arrival of fe_clk at
# its registers as source latency, at every step from here on (kept in the layout database). The core
# ports count from a register's clock pin (syn/constraints.sdc), so other units have nothing to align.
align_virtual_clocks -follow

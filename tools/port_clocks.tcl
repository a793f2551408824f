# Flow hook of tools/pnr.sh: the virtual clocks of a unit's port delays take the arrival of the clock
# at its registers as source latency, at every step from here on (kept in the layout database)
align_virtual_clocks -follow

`verilator_config

// Signals that the chain-harness tests read or drive from Python. The rest of the design stays
// private, so the simulator can inline and fold it.

// Harness ports
public_flat_rw -module "bk_chain_tb" -var "*"

// Late update count, read beside LATE_UPDATE_COUNT
public_flat_rw -module "bk_corr" -var "late_count"

// RAM words, where parity faults are planted
public_flat_rw -module "bk_ram_1rw" -var "mem"
public_flat_rw -module "bk_ram_1r1w" -var "mem"

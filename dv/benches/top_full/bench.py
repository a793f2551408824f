"""Full-size chain bench: bk_top at 28 slots per lane, for the update latency with all 112 slots."""

BENCH = {
    "toplevel": "bk_chain_tb",
    "filelist": "rtl/bk_top.f",
    "extra_sources": ["../../bk_player.sv", "../top_chain/bk_chain_tb.sv"],
    "parameters": {"SLOTS_PER_LANE": 28},
    "test_module": "test_top_full",
    "defines": {},
    "public": "../top_chain/bk_chain_tb.vlt",
    "long_tests": ["update_latency"],
    "python_paths": ["../top_chain"],
    "timeout": 1500,
}

"""Top-level tracking bench: bk_top at 4 slots per lane in the chain harness, for slips, blockage and symbols."""

BENCH = {
    "toplevel": "bk_chain_tb",
    "filelist": "rtl/bk_top.f",
    "extra_sources": ["../../bk_player.sv", "../top_chain/bk_chain_tb.sv"],
    "parameters": {"SLOTS_PER_LANE": 4},
    "test_module": "test_top_track",
    "defines": {},
    "public": "../top_chain/bk_chain_tb.vlt",
    "python_paths": ["../top_chain"],
    "long_tests": ["nav_secondary_128", "relative_phase_long"],
    "timeout": 5400,
}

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
    "long_tests": [
        "nav_secondary_128", "relative_phase_long", "nav_secondary_128_short", "nav_secondary_10",
        "band_check_step", "band_check_coast", "slip_master_antenna", "half_cycle_wrap",
        "data_edge_in_integration", "restart_mark_start", "restart_mark_sixteen", "slip_sizes",
    ],
    "timeout": 5400,
}

"""Top-level chain bench: bk_top at 4 slots per lane with the player and the chain port log."""

BENCH = {
    "toplevel": "bk_chain_tb",
    "filelist": "rtl/bk_top.f",
    "extra_sources": ["../../bk_player.sv", "bk_chain_tb.sv"],
    "parameters": {"SLOTS_PER_LANE": 4},
    "test_module": "test_top_chain",
    "defines": {},
    "public": "bk_chain_tb.vlt",
    "long_tests": ["slave_relock", "pair_track"],
    "timeout": 3600,
}

"""Top-level acquisition and handoff tests: bk_top at 4 slots per lane in the chain harness."""

BENCH = {
    "toplevel": "bk_chain_tb",
    "public": "../top_chain/bk_chain_tb.vlt",
    "filelist": "rtl/bk_top.f",
    "extra_sources": ["../../bk_player.sv", "../top_chain/bk_chain_tb.sv"],
    "parameters": {"SLOTS_PER_LANE": 4},
    "test_module": "test_top_acq",
    "defines": {},
    "python_paths": ["../top_chain"],
    "long_tests": [
        "recovery_long_integration", "acq_handoff_long_integration", "acq_capture_if", "recovery_setting_satellite",
        "acq_handoff_gold",
    ],
    "timeout": 3600,
}

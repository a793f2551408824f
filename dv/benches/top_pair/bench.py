"""Top-level pair test: bk_top at 4 slots per lane, checked at the correlator's dump output."""

BENCH = {
    "toplevel": "bk_top",
    "filelist": "rtl/bk_top.f",
    "parameters": {"SLOTS_PER_LANE": 4},
    "test_module": "test_top_pair",
    "defines": {},
    "python_paths": ["../corr"],
}

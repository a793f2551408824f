"""Lock detector and integrity manager bench: bk_lock and bk_integ against the model."""

BENCH = {
    "toplevel": "bk_integ_tb",
    "filelist": "dv/benches/integ/bk_integ_tb.f",
    "parameters": {},
    "test_module": "test_integ",
    "defines": {},
    "python_paths": ["../loop"],
    "timeout": 1800,
    "long_tests": ["integ_blockage_40", "integ_false_flags_45"],
}

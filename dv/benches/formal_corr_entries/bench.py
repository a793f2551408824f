"""The correlator bench's scenarios with the lane entry proof's checker bound into every lane."""

BENCH = {
    "toplevel": "bk_corr",
    "filelist": "dv/benches/formal_corr_entries/sources.f",
    "parameters": {},
    "test_module": "test_formal_corr_entries",
    "defines": {},
    "python_paths": ["../corr"],
    "timeout": 900,
}

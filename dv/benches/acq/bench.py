"""Acquisition chain bench: bk_acq at the test size with stand-ins for the replay and code sources."""

BENCH = {
    "toplevel": "bk_acq_tb",
    "filelist": "rtl/bk_acq.f",
    "extra_sources": ["bk_acq_tb.sv"],
    "parameters": {},
    "test_module": "test_acq",
    "defines": {},
    "python_paths": ["../loop"],
    "timeout": 600,
}

"""Acquisition path bench: bk_acqq with bk_snap and bk_acq at the test size, against the model."""

BENCH = {
    "toplevel": "bk_acqq_tb",
    "filelist": "dv/benches/acqq/bk_acqq_tb.f",
    "parameters": {},
    "test_module": "test_acqq",
    "defines": {},
    "python_paths": ["../loop"],
    "timeout": 600,
}

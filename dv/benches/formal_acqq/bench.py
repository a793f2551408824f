"""The acquisition path bench with the job queue proof's checker bound into bk_acqq."""

BENCH = {
    "toplevel": "bk_acqq_tb",
    "filelist": "dv/benches/formal_acqq/sources.f",
    "parameters": {},
    "test_module": "test_formal_acqq",
    "defines": {},
    "python_paths": ["../acqq", "../loop"],
    "timeout": 900,
}

"""The acquisition path bench with the request's generation read one cycle earlier than the product's tail."""

BENCH = {
    "toplevel": "bk_acqq_tb",
    "filelist": "dv/benches/acqq/bk_acqq_tb.f",
    "parameters": {"READ_LEAD": 5},
    "test_module": "test_acqq_lead",
    "defines": {},
    "python_paths": ["../acqq", "../loop"],
    "timeout": 600,
}

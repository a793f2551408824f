"""Acquisition chain at the product size: bk_acq with 512 PEs in the bk_acq bench harness."""

BENCH = {
    "toplevel": "bk_acq_tb",
    "filelist": "rtl/bk_acq.f",
    "extra_sources": ["../acq/bk_acq_tb.sv"],
    "parameters": {"NUM_PE": 512},
    "test_module": "test_acq_product",
    "defines": {},
    "python_paths": ["../acq", "../loop"],
    "long_tests": ["acq_target_search"],
    "timeout": 3600,
}

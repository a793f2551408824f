"""Correlator bench: bk_corr with its code unit, at the product size, against the lane model."""

BENCH = {
    "toplevel": "bk_corr",
    "filelist": "rtl/bk_corr.f",
    "parameters": {},
    "test_module": "test_corr",
    "defines": {},
    "timeout": 900,
}

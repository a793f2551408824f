"""Loop processor bench: bk_loop at the product size against the bit-exact loop model."""

BENCH = {
    "toplevel": "bk_loop",
    "filelist": "rtl/bk_loop.f",
    "parameters": {},
    "test_module": "test_loop",
    "defines": {},
    "long_tests": ["loop_pullin_sweep_full"],
}

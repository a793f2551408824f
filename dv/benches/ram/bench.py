BENCH = {
    "toplevel": "ram_harness",
    "filelist": "rtl/bk_wrappers.f",
    "parameters": {"WIDTH_1RW": 34, "DEPTH_1RW": 1792, "WIDTH_1R1W": 168, "DEPTH_1R1W": 28},
    "test_module": "test_ram",
    "defines": {},
    "extra_sources": ["ram_harness.sv"],
}

BENCH = {
    "toplevel": "ram_harness",
    "filelist": "rtl/bk_wrappers.f",
    "parameters": {"WIDTH_1RW": 70, "DEPTH_1RW": 600, "WIDTH_1R1W": 100, "DEPTH_1R1W": 300},
    "test_module": "test_ram_macros",
    "defines": {"BK_RAM_MACROS": 1},
    "extra_sources": ["../ram/ram_harness.sv", "../../models/asap7_macros.sv"],
    "python_paths": ["../ram"],
}

BENCH = {
    "toplevel": "bk_async_fifo",
    "filelist": "rtl/bk_wrappers.f",
    "parameters": {"WIDTH": 33, "DEPTH_LOG2": 4},
    "test_module": "test_async_fifo",
    "defines": {},
}

BENCH = {
    "toplevel": "bk_async_fifo",
    "filelist": "dv/benches/formal_async_fifo/sources.f",
    "parameters": {"WIDTH": 8, "DEPTH_LOG2": 2},
    "test_module": "test_formal_async_fifo",
    "defines": {},
}

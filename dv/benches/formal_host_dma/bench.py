BENCH = {
    "toplevel": "bk_host_dma",
    "filelist": "dv/benches/formal_host_dma/sources.f",
    "parameters": {},
    "test_module": "test_formal_host_dma",
    "defines": {},
    "python_paths": ["../dma"],
}

BENCH = {
    "toplevel": "bk_corr_dump_tb",
    "filelist": "dv/benches/formal_corr_dump/sources.f",
    "parameters": {},
    "test_module": "test_formal_corr_dump",
    "defines": {},
}

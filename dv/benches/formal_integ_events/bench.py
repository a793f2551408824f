BENCH = {
    "toplevel": "bk_integ_events",
    "filelist": "dv/benches/formal_integ_events/sources.f",
    "parameters": {},
    "test_module": "test_formal_integ_events",
    "defines": {},
}

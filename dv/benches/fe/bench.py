"""Unit bench of the sample ingress (bk_fe)."""

BENCH = {
    "toplevel": "bk_fe_tb",
    "filelist": "dv/benches/fe/bk_fe_tb.f",
    "parameters": {"FRAME_CYCLES": 16},
    "test_module": "test_fe",
    "defines": {},
}

"""Measurement unit bench: bk_meas at the test size, with bench stand-ins for its neighbours."""

BENCH = {
    "toplevel": "bk_meas_tb",
    "filelist": "rtl/bk_meas.f",
    "extra_sources": ["bk_meas_tb.sv"],
    "parameters": {"SLOTS_PER_LANE": 4},
    "test_module": "test_meas",
    "defines": {},
}

"""Top-level bench: bk_top at 4 slots per lane, fed by the stream player."""

BENCH = {
    "toplevel": "bk_top_tb",
    "filelist": "rtl/bk_top.f",
    "extra_sources": ["../../bk_player.sv", "bk_top_tb.sv"],
    "parameters": {},
    "test_module": "test_top",
    "defines": {},
    "python_paths": ["../top_chain"],
}

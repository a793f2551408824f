"""DMA engine bench: bk_host_dma against the ring protocol model, with cocotbext-axi memory."""

BENCH = {
    "toplevel": "bk_host_dma",
    "filelist": "rtl/bk_dma.f",
    "parameters": {},
    "test_module": "test_dma",
    "defines": {},
}

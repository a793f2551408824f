"""RAM wrappers in their macro view, built from models of the PDK macros.

The sizes are chosen so that both wrappers tile in rows and columns and pad the last row and column.
There is no backdoor in this view.
"""

import cocotb

from ram_checks import fill, one_port_traffic, read_all, start, two_port_traffic

# 600 x 70 tiles as 10 rows by 3 columns of fakeram7_64x25, 300 x 100 as 5 rows by 2 of fakeregfile_64x64
EXPECTED_TILING = {
    "u_ram_1rw": {"KIND": 7, "ROWS": 10, "COLS": 3},
    "u_ram_1r1w": {"KIND": 1, "ROWS": 5, "COLS": 2},
}


@cocotb.test()
async def tiling(dut):
    """Both wrappers are built from macros, of the kind and count that the least area gives."""
    await start(dut)
    for instance, expected in EXPECTED_TILING.items():
        macros = getattr(dut, instance).g_macros.u_macros
        for name, value in expected.items():
            got = int(getattr(macros, name).value)
            assert got == value, f"{instance} {name} is {got}, expected {value}"


@cocotb.test()
async def one_port(dut):
    """bk_ram_1rw over macros: random reads and writes."""
    sizes = await start(dut)
    await one_port_traffic(dut, sizes, 4000)


@cocotb.test()
async def two_port(dut):
    """bk_ram_1r1w over macros: random traffic, old data on a read of the word being written."""
    sizes = await start(dut)
    await two_port_traffic(dut, sizes, 4000)


@cocotb.test()
async def every_word(dut):
    """Each word of both RAMs holds its own value across all tiles."""
    sizes = await start(dut)
    one_port_words, two_port_words = await fill(dut, sizes)
    await read_all(dut, sizes, one_port_words, two_port_words)

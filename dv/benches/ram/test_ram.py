"""RAM wrappers in their flop view, as every bench simulates them."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from ram_checks import fill, flip, one_port_traffic, read_all, start, two_port_traffic

# Assertions that a test fires on purpose, by test and by the end of their scope. The four-state
# runner passes such a test only if exactly these assertions fail.
EXPECTED_ASSERTIONS = {
    "controls_unknown_after_reset": [
        "u_ram_1rw.a_controls_known_after_reset",
        "u_ram_1r1w.a_controls_known_after_reset",
    ],
}


@cocotb.test()
async def one_port(dut):
    """bk_ram_1rw: random reads and writes, read data one cycle after the read and held while idle."""
    sizes = await start(dut)
    await one_port_traffic(dut, sizes, 4000)


@cocotb.test()
async def two_port(dut):
    """bk_ram_1r1w: random traffic on both ports, old data on a read of the word being written."""
    sizes = await start(dut)
    await two_port_traffic(dut, sizes, 4000)


@cocotb.test()
async def every_word(dut):
    """Each word of both RAMs holds its own value."""
    sizes = await start(dut)
    one_port_words, two_port_words = await fill(dut, sizes)
    await read_all(dut, sizes, one_port_words, two_port_words)


@cocotb.test()
async def backdoor_flip(dut):
    """flip_bit inverts exactly one stored bit, and a second flip restores it."""
    sizes = await start(dut)
    one_port_words, two_port_words = await fill(dut, sizes)
    for _ in range(8):
        address = random.randrange(sizes.depth_1rw)
        bit_index = random.randrange(sizes.width_1rw)
        await flip(dut, "1rw", address, bit_index)
        one_port_words[address] ^= 1 << bit_index
        address = random.randrange(sizes.depth_1r1w)
        bit_index = random.randrange(sizes.width_1r1w)
        await flip(dut, "1r1w", address, bit_index)
        two_port_words[address] ^= 1 << bit_index
        await read_all(dut, sizes, one_port_words, two_port_words)


@cocotb.test()
async def controls_unknown_after_reset(dut):
    """Enables held unknown from power-up never start the wrappers' first checks, but fail a_controls_known_after_reset."""
    await start(dut, unknown=("en", "we_2p"))
    settle = int(dut.u_ram_1rw.SETTLE_CYCLES.value)
    assert int(dut.u_ram_1r1w.SETTLE_CYCLES.value) == settle

    # Verilator keeps two states, so the X becomes a known value there and nothing can fire
    for name in ("en", "we_2p"):
        value = getattr(dut, name).value
        assert not value.is_resolvable, (
            f"{name} reads {value} with X driven, so this simulator cannot hold a control unknown "
            "and the assertion cannot fire here"
        )

    # The first failure is due at the rising edge settle + 1 after the release
    await ClockCycles(dut.clk, settle + 4)
    await FallingEdge(dut.clk)
    for instance in ("u_ram_1rw", "u_ram_1r1w"):
        ram = getattr(dut, instance)
        assert str(ram.checks_armed.value) == "0", f"{instance} started its first checks on unknown controls"
        assert int(ram.reset_seen.value) == 1, f"{instance} saw no reset"
        assert int(ram.cycles_after_reset.value) == settle, f"{instance} counted {ram.cycles_after_reset.value}"
    dut.en.value = 0
    dut.we_2p.value = 0
    await ClockCycles(dut.clk, 2)

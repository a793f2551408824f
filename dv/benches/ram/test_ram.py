"""RAM wrappers in their flop view, as every bench simulates them."""

import random

import cocotb

from ram_checks import fill, flip, one_port_traffic, read_all, start, two_port_traffic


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

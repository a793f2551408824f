"""Checks of the RAM wrappers against dictionary models, shared by the flop and macro views."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb.types import Logic

from tbutil import start_from_random_state, watchdog

WATCHDOG_CYCLES = 50_000
RESET_CYCLES = 4


class Sizes:
    def __init__(self, dut):
        self.width_1rw = int(dut.WIDTH_1RW.value)
        self.depth_1rw = int(dut.DEPTH_1RW.value)
        self.width_1r1w = int(dut.WIDTH_1R1W.value)
        self.depth_1r1w = int(dut.DEPTH_1R1W.value)


async def start(dut, unknown=()):
    """Resets the RAMs' checks with every control low, or the named ones unknown, and releases the reset."""
    await start_from_random_state(dut, ["clk"], ["rst_n"])
    for name in ("en", "we", "re_2p", "we_2p", "flip_1rw", "flip_1r1w"):
        getattr(dut, name).value = Logic("X") if name in unknown else 0
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES))
    await ClockCycles(dut.clk, RESET_CYCLES)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    return Sizes(dut)


def pick_address(depth, hot):
    # Most accesses go to a few hot words so that writes and reads meet
    if random.random() < 0.6:
        return random.choice(hot)
    return random.randrange(depth)


async def one_port_traffic(dut, sizes, cycles):
    """Random reads and writes; read data is checked in the cycle after each read and while it holds."""
    model = {}
    hot = [0, sizes.depth_1rw - 1] + [random.randrange(sizes.depth_1rw) for _ in range(6)]
    expected = None
    checked = 0
    for _ in range(cycles):
        operation = random.choices(["idle", "read", "write"], weights=[2, 4, 4])[0]
        address = pick_address(sizes.depth_1rw, hot)
        dut.en.value = int(operation != "idle")
        dut.we.value = int(operation == "write")
        dut.addr.value = address
        data = random.getrandbits(sizes.width_1rw)
        dut.wdata.value = data
        await FallingEdge(dut.clk)
        if operation == "write":
            model[address] = data
            expected = None
        elif operation == "read":
            expected = model.get(address)
        if expected is not None:
            got = int(dut.rdata.value)
            assert got == expected, f"1RW rdata {got:#x}, expected {expected:#x}"
            checked += 1
    dut.en.value = 0
    assert checked > cycles // 4
    return model


async def two_port_traffic(dut, sizes, cycles):
    """Random reads and writes on both ports; a read of the word being written returns the old data."""
    model = {}
    hot = [0, sizes.depth_1r1w - 1] + [random.randrange(sizes.depth_1r1w) for _ in range(4)]
    expected = None
    collisions = 0
    checked = 0
    for _ in range(cycles):
        read = random.random() < 0.6
        write = random.random() < 0.6
        read_address = pick_address(sizes.depth_1r1w, hot)
        write_address = read_address if random.random() < 0.3 else pick_address(sizes.depth_1r1w, hot)
        data = random.getrandbits(sizes.width_1r1w)
        dut.re_2p.value = int(read)
        dut.raddr_2p.value = read_address
        dut.we_2p.value = int(write)
        dut.waddr_2p.value = write_address
        dut.wdata_2p.value = data
        await FallingEdge(dut.clk)
        if read:
            expected = model.get(read_address)
            collisions += int(write and write_address == read_address and expected is not None)
        if write:
            model[write_address] = data
        if expected is not None:
            got = int(dut.rdata_2p.value)
            assert got == expected, f"1R1W rdata {got:#x}, expected {expected:#x}"
            checked += 1
    dut.re_2p.value = 0
    dut.we_2p.value = 0
    assert collisions > 10 and checked > cycles // 4
    return model


async def fill(dut, sizes):
    """Writes every word of both RAMs once, returns the contents."""
    one_port = {}
    two_port = {}
    for address in range(max(sizes.depth_1rw, sizes.depth_1r1w)):
        if address < sizes.depth_1rw:
            one_port[address] = random.getrandbits(sizes.width_1rw)
            dut.en.value = 1
            dut.we.value = 1
            dut.addr.value = address
            dut.wdata.value = one_port[address]
        else:
            dut.en.value = 0
        if address < sizes.depth_1r1w:
            two_port[address] = random.getrandbits(sizes.width_1r1w)
            dut.we_2p.value = 1
            dut.waddr_2p.value = address
            dut.wdata_2p.value = two_port[address]
        else:
            dut.we_2p.value = 0
        await FallingEdge(dut.clk)
    dut.en.value = 0
    dut.we.value = 0
    dut.we_2p.value = 0
    return one_port, two_port


async def read_all(dut, sizes, one_port, two_port):
    for address in range(max(sizes.depth_1rw, sizes.depth_1r1w)):
        dut.en.value = int(address < sizes.depth_1rw)
        dut.we.value = 0
        dut.addr.value = min(address, sizes.depth_1rw - 1)
        dut.re_2p.value = int(address < sizes.depth_1r1w)
        dut.raddr_2p.value = min(address, sizes.depth_1r1w - 1)
        await FallingEdge(dut.clk)
        if address < sizes.depth_1rw:
            assert int(dut.rdata.value) == one_port[address], f"1RW word {address} changed"
        if address < sizes.depth_1r1w:
            assert int(dut.rdata_2p.value) == two_port[address], f"1R1W word {address} changed"
    dut.en.value = 0
    dut.re_2p.value = 0


async def flip(dut, port, address, bit_index):
    await RisingEdge(dut.clk)
    getattr(dut, f"flip_{port}").value = 1
    dut.flip_addr.value = address
    dut.flip_bit.value = bit_index
    await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    getattr(dut, f"flip_{port}").value = 0
    await FallingEdge(dut.clk)

"""Random traffic and single-side resets under the async FIFO proof's properties."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from tbutil import start_from_random_state, watchdog

WIDTH = 8
MIN_READS = 300


async def drive(clock, enable, data=None):
    while True:
        await FallingEdge(clock)
        enable.value = int(random.random() < 0.6)
        if data is not None:
            data.value = random.getrandbits(WIDTH)


async def reset_alone(clock, reset, reader_clock=None):
    await FallingEdge(clock)
    reset.value = 0
    await ClockCycles(clock, random.randint(1, 3))
    if reader_clock is not None:
        # A write reset alone is held until two read clock edges have taken it
        await ClockCycles(reader_clock, 2)
    await FallingEdge(clock)
    reset.value = 1


@cocotb.test()
@cocotb.parametrize(periods=[(7_000, 23_000), (23_000, 7_000), (10_000, 10_000)])
async def traffic_and_resets(dut, periods):
    """Both ports busy at unrelated rates; each side's reset is pulsed alone in mid-traffic."""
    write_period, read_period = periods
    dut.wr_en.value = 0
    dut.rd_en.value = 0
    dut.wr_data.value = 0
    await start_from_random_state(dut, ["wr_clk", "rd_clk"], ["wr_rst_n", "rd_rst_n"])
    Clock(dut.wr_clk, write_period, unit="ps").start(start_high=False)
    await Timer(random.randrange(1, read_period), unit="ps")
    Clock(dut.rd_clk, read_period, unit="ps").start(start_high=False)
    slow_clock = dut.wr_clk if write_period >= read_period else dut.rd_clk
    cocotb.start_soon(watchdog(slow_clock, 5_000))

    await ClockCycles(slow_clock, 3)
    dut.wr_rst_n.value = 1
    dut.rd_rst_n.value = 1
    cocotb.start_soon(drive(dut.wr_clk, dut.wr_en, dut.wr_data))
    cocotb.start_soon(drive(dut.rd_clk, dut.rd_en))

    for round_index in range(12):
        await ClockCycles(slow_clock, random.randint(40, 80))
        if round_index % 3 == 1:
            await reset_alone(dut.wr_clk, dut.wr_rst_n, dut.rd_clk)
        elif round_index % 3 == 2:
            await reset_alone(dut.rd_clk, dut.rd_rst_n)

    checked = int(dut.u_formal_checker.reads_checked.value)
    assert checked >= MIN_READS, f"only {checked} reads went through the checker"

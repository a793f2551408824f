"""Random dumps into four lanes, with a stalling consumer, under the dump proof's properties."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from tbutil import start_from_random_state, watchdog

LANES = 4


@cocotb.test()
@cocotb.parametrize(push_chance=[0.1, 0.4], ready_chance=[1.0, 0.3])
async def lanes_and_stalls(dut, push_chance, ready_chance):
    """Every lane pushes at random, the consumer stalls at random, and a reset lands mid-traffic."""
    dut.push.value = 0
    dut.push_data.value = 0
    dut.dump_ready.value = 0
    await start_from_random_state(dut, ["clk"], ["rst_n"])
    Clock(dut.clk, 2, unit="ns").start(start_high=False)
    cocotb.start_soon(watchdog(dut.clk, 10_000))
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    delivered = 0
    for cycle in range(3_000):
        await FallingEdge(dut.clk)
        if int(dut.dump_valid.value) and int(dut.dump_ready.value):
            delivered += 1
        dut.push.value = sum(1 << lane for lane in range(LANES) if random.random() < push_chance)
        dut.push_data.value = random.getrandbits(16 * LANES)
        dut.dump_ready.value = int(random.random() < ready_chance)
        if cycle == 1_500:
            dut.rst_n.value = 0
        elif cycle == 1_503:
            dut.rst_n.value = 1

    checked = int(dut.u_arb.u_formal_checker.deliveries.value)
    assert delivered >= 150 and checked >= 100, f"only {delivered} dumps delivered"

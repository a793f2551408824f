"""Random events from every source under the event queue proof's properties."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from tbutil import start_from_random_state, watchdog

# Source port prefix and the event types it may offer
SOURCES = [
    ("corr", [3, 4, 7, 8]),
    ("chain", [5, 6, 7]),
    ("acq", [9, 10, 11]),
    ("meas", [12]),
    ("dma", [13]),
    ("fe", [2, 14, 15]),
]
DEPTH = 64


def random_event(kinds):
    kind = random.choice(kinds)
    slot = random.getrandbits(7)
    detail = random.getrandbits(24)
    index = random.getrandbits(48)
    return (kind << 79) | (slot << 72) | (detail << 48) | index


class EventBench:
    def __init__(self, dut, pop_gap):
        self.dut = dut
        self.pop_gap = pop_gap
        self.offer_probability = 0.3
        self.pop_probability = 0.5
        self.pulse_probability = 0.05
        self.sample_index = 0
        self.taken_counts = [0] * len(SOURCES)

    async def start(self):
        dut = self.dut
        dut.fe_underflow.value = 0
        dut.fe_overflow.value = 0
        dut.fe_valid.value = 0
        dut.fe_event.value = 0
        dut.event_pop.value = 0
        dut.sample_index.value = 0
        for name, _ in SOURCES:
            getattr(dut, f"{name}_valid").value = 0
            getattr(dut, f"{name}_event").value = 0
        await start_from_random_state(dut, ["clk"], ["rst_n"])
        Clock(dut.clk, 2, unit="ns").start(start_high=False)
        cocotb.start_soon(watchdog(dut.clk, 20_000))
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, cycles):
        dut = self.dut
        taken = [False] * len(SOURCES)
        since_pop = self.pop_gap
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.sample_index += 1
            dut.sample_index.value = self.sample_index
            for number, (name, kinds) in enumerate(SOURCES):
                valid = getattr(dut, f"{name}_valid")
                if taken[number] or not int(valid.value):
                    offer = random.random() < self.offer_probability
                    valid.value = int(offer)
                    if offer:
                        getattr(dut, f"{name}_event").value = random_event(kinds)
            dut.fe_underflow.value = int(random.random() < self.pulse_probability)
            dut.fe_overflow.value = int(random.random() < self.pulse_probability)
            pop = since_pop >= self.pop_gap and random.random() < self.pop_probability
            dut.event_pop.value = int(pop)
            since_pop = 1 if pop else since_pop + 1
            await ReadOnly()
            taken = [
                bool(int(getattr(dut, f"{name}_valid").value) and int(getattr(dut, f"{name}_ready").value))
                for name, _ in SOURCES
            ]
            self.taken_counts = [count + int(was) for count, was in zip(self.taken_counts, taken)]

    async def pulse_reset(self):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 2)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1


async def traffic(dut, pop_gap):
    bench = EventBench(dut, pop_gap)
    await bench.start()
    await bench.run(1_000)

    # Fill past the depth so events are dropped, then drain
    bench.pop_probability = 0.0
    bench.offer_probability = 0.6
    await bench.run(DEPTH * 2)
    bench.pop_probability = 1.0
    bench.offer_probability = 0.05
    await bench.run(DEPTH * 3)

    await bench.pulse_reset()
    bench.pop_probability = 0.5
    bench.offer_probability = 0.3
    await bench.run(1_000)

    checker = dut.u_formal_checker
    pops = int(checker.pops_checked.value)
    drops = int(dut.drop_count.value)
    assert pops >= 200, f"only {pops} pops went through the checker"
    assert drops > 0, "the queue never filled"
    idle = [name for (name, _), count in zip(SOURCES, bench.taken_counts) if count == 0]
    assert not idle, f"no event of {idle} was taken"


@cocotb.test()
async def spaced_pops(dut):
    """Pops at most every other cycle, as the register block issues them."""
    await traffic(dut, pop_gap=2)


@cocotb.test()
async def back_to_back_pops(dut):
    """Pops in consecutive cycles, which the queue's port allows."""
    await traffic(dut, pop_gap=1)

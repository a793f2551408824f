"""bk_async_fifo against a queue model, with both clocks free-running at unrelated rates."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from tbutil import start_from_random_state, watchdog

WIDTH = 33
DEPTH = 16
# A port stays deaf for two edges after its reset ends, the depth of the reset synchronizer
HOLD_EDGES = 2
# A write reset alone reaches the read side at the second read clock edge that samples it
WRITE_RESET_READ_EDGES = 2
WATCHDOG_CYCLES = 20_000

CLOCK_PAIRS_PS = [
    (10_000, 10_000),
    (7_000, 23_000),
    (23_000, 7_000),
    (48_876, 1_746),
    (1_746, 48_876),
]


class Port:
    """Reset state of one side of the FIFO as the bench drives it."""

    def __init__(self):
        self.in_reset = True
        self.edges_since_release = 0

    def live_at_next_edge(self):
        return not self.in_reset and self.edges_since_release >= HOLD_EDGES


class FifoBench:
    def __init__(self, dut, write_period_ps, read_period_ps):
        self.dut = dut
        self.write_period_ps = write_period_ps
        self.read_period_ps = read_period_ps
        self.model = deque()
        self.in_flight = None
        self.write_port = Port()
        self.read_port = Port()
        self.next_value = 1
        self.written = 0
        self.read = 0
        self.dropped_writes = 0
        self.empty_reads = 0
        self.writing = False
        self.reading = False
        self.write_probability = 0.5
        self.read_probability = 0.5
        self.deaf_writes = 0

    @property
    def slow_clock(self):
        if self.write_period_ps >= self.read_period_ps:
            return self.dut.wr_clk
        return self.dut.rd_clk

    async def start(self):
        dut = self.dut
        dut.wr_en.value = 0
        dut.rd_en.value = 0
        dut.wr_data.value = 0
        await start_from_random_state(dut, ["wr_clk", "rd_clk"], ["wr_rst_n", "rd_rst_n"])
        Clock(dut.wr_clk, self.write_period_ps, unit="ps").start(start_high=False)
        await Timer(random.randrange(1, self.read_period_ps), unit="ps")
        Clock(dut.rd_clk, self.read_period_ps, unit="ps").start(start_high=False)
        cocotb.start_soon(watchdog(self.slow_clock, WATCHDOG_CYCLES))
        cocotb.start_soon(self.count_edges(dut.wr_clk, self.write_port))
        cocotb.start_soon(self.count_edges(dut.rd_clk, self.read_port))
        cocotb.start_soon(self.writer())
        cocotb.start_soon(self.reader())
        await ClockCycles(self.slow_clock, 3)
        await FallingEdge(self.slow_clock)
        self.release()

    def release(self):
        self.dut.wr_rst_n.value = 1
        self.dut.rd_rst_n.value = 1
        for port in (self.write_port, self.read_port):
            port.in_reset = False
            port.edges_since_release = 0

    async def count_edges(self, clock, port):
        while True:
            await RisingEdge(clock)
            if not port.in_reset:
                port.edges_since_release += 1

    async def reset_alone(self, signal_name, cycles):
        """Asserts one reset alone between edges of its own clock; either one empties the FIFO.

        A read reset empties both sides at once. A write reset empties the write side at once and the
        read side at the second read clock edge that samples it, and until then the reader may still
        take the entries written before it, in order. The write reset is held at least that long.
        """
        clock = self.dut.wr_clk if signal_name == "wr_rst_n" else self.dut.rd_clk
        await FallingEdge(clock)
        getattr(self.dut, signal_name).value = 0
        self.write_port.in_reset = True
        if signal_name == "wr_rst_n":
            self.in_flight = deque(self.model)
            self.model.clear()
            await ClockCycles(self.dut.rd_clk, WRITE_RESET_READ_EDGES)
            self.in_flight = None
        self.read_port.in_reset = True
        self.model.clear()
        await ClockCycles(clock, cycles)
        await FallingEdge(clock)
        self.release()

    async def writer(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.wr_clk)
            full = int(dut.wr_full.value)
            level = int(dut.wr_level.value)
            assert level <= DEPTH, f"wr_level {level} is above the depth"
            assert full == (level == DEPTH), f"wr_full {full} with wr_level {level}"
            if self.write_port.in_reset:
                assert level == 0 and not full, "write side counts entries during a reset"
            enable = self.writing and random.random() < self.write_probability
            value = self.next_value % (1 << WIDTH)
            dut.wr_en.value = int(enable)
            dut.wr_data.value = value
            if not enable:
                continue
            if not self.write_port.live_at_next_edge():
                self.deaf_writes += 1
            elif full:
                self.dropped_writes += 1
            else:
                self.model.append(value)
                self.written += 1
                self.next_value += 1

    async def reader(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.rd_clk)
            queue = self.model if self.in_flight is None else self.in_flight
            empty = int(dut.rd_empty.value)
            level = int(dut.rd_level.value)
            assert level <= DEPTH, f"rd_level {level} is above the depth"
            assert empty == (level == 0), f"rd_empty {empty} with rd_level {level}"
            assert level <= len(queue), f"rd_level {level} with {len(queue)} entries written"
            if self.read_port.in_reset:
                assert empty, "read side offers data during a reset"
            enable = self.reading and random.random() < self.read_probability
            dut.rd_en.value = int(enable)
            if not enable:
                continue
            if empty:
                self.empty_reads += 1
                continue
            assert self.read_port.live_at_next_edge(), "read side offers data before its reset ends"
            data = int(dut.rd_data.value)
            assert queue, f"read {data:#x} with nothing written"
            expected = queue.popleft()
            assert data == expected, f"read {data:#x}, expected {expected:#x}"
            self.read += 1

    async def drain(self):
        """Stops writing and reads until the model is empty; the FIFO must then be empty on both sides."""
        self.writing = False
        self.reading = True
        self.read_probability = 1.0
        for _ in range(DEPTH * 4 + 16):
            await RisingEdge(self.slow_clock)
            if not self.model:
                break
        await ClockCycles(self.slow_clock, 4)
        assert not self.model, f"{len(self.model)} written entries never came out"
        assert int(self.dut.rd_empty.value) == 1 and int(self.dut.rd_level.value) == 0
        assert int(self.dut.wr_level.value) == 0, "write side still counts entries after a drain"

    async def settle_levels(self):
        """With both ports idle, each side's level must converge on the model's occupancy."""
        self.writing = False
        self.reading = False
        await ClockCycles(self.slow_clock, 5)
        assert int(self.dut.wr_level.value) == len(self.model)
        assert int(self.dut.rd_level.value) == len(self.model)


def describe(bench):
    return (
        f"periods {bench.write_period_ps}/{bench.read_period_ps} ps: {bench.written} entries, "
        f"{bench.dropped_writes} writes into full, {bench.empty_reads} reads of empty, "
        f"{bench.deaf_writes} writes during reset"
    )


@cocotb.test()
@cocotb.parametrize(periods=CLOCK_PAIRS_PS)
async def random_rates(dut, periods):
    """Random enables on both sides; order, loss and duplication are checked on every read."""
    bench = FifoBench(dut, periods[0] + 2 * random.randrange(500), periods[1] + 2 * random.randrange(500))
    await bench.start()
    bench.writing = True
    bench.reading = True
    for write_probability, read_probability in [(0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0)]:
        bench.write_probability = write_probability
        bench.read_probability = read_probability
        await ClockCycles(bench.slow_clock, 200)
        await bench.settle_levels()
        bench.writing = True
        bench.reading = True
    await bench.drain()
    assert bench.read == bench.written and bench.written >= 200
    dut._log.info(describe(bench))


@cocotb.test()
@cocotb.parametrize(periods=[(10_000, 7_000), (48_876, 1_746)])
async def overflow(dut, periods):
    """Writes into a full FIFO are dropped and leave the stored entries intact."""
    bench = FifoBench(dut, *periods)
    await bench.start()
    bench.writing = True
    bench.write_probability = 1.0
    await ClockCycles(dut.wr_clk, DEPTH + 12)
    assert int(dut.wr_full.value) == 1 and bench.dropped_writes >= 8
    bench.writing = False
    await ClockCycles(bench.slow_clock, 5)
    assert int(dut.rd_level.value) == DEPTH
    await bench.drain()
    assert bench.read == DEPTH
    dut._log.info(describe(bench))


@cocotb.test()
@cocotb.parametrize(periods=[(10_000, 7_000), (1_746, 48_876)])
async def underflow(dut, periods):
    """Reads of an empty FIFO are ignored and make up no entries."""
    bench = FifoBench(dut, *periods)
    await bench.start()
    bench.reading = True
    bench.read_probability = 1.0
    await ClockCycles(dut.rd_clk, 40)
    assert bench.empty_reads >= 30 and bench.read == 0
    bench.writing = True
    bench.write_probability = 1.0
    await ClockCycles(dut.wr_clk, 3)
    bench.writing = False
    await ClockCycles(bench.slow_clock, 8)
    assert bench.read == 3 and int(dut.rd_empty.value) == 1
    await bench.drain()
    dut._log.info(describe(bench))


async def reset_in_traffic(dut, periods, signal_name):
    bench = FifoBench(dut, *periods)
    await bench.start()
    bench.writing = True
    bench.reading = True
    bench.write_probability = 0.8
    bench.read_probability = 0.4
    for _ in range(4):
        await ClockCycles(bench.slow_clock, random.randrange(20, 60))
        await bench.reset_alone(signal_name, random.randrange(1, 6))
    await ClockCycles(bench.slow_clock, 100)
    await bench.drain()
    assert bench.written > 50 and bench.deaf_writes > 0
    dut._log.info(describe(bench))


@cocotb.test()
@cocotb.parametrize(periods=CLOCK_PAIRS_PS)
async def write_reset_alone(dut, periods):
    """The write reset alone, in traffic, empties both sides; the first accesses after it are checked."""
    await reset_in_traffic(dut, periods, "wr_rst_n")


@cocotb.test()
@cocotb.parametrize(periods=CLOCK_PAIRS_PS)
async def read_reset_alone(dut, periods):
    """The read reset alone, in traffic, empties both sides and holds the writer off until it ends."""
    await reset_in_traffic(dut, periods, "rd_rst_n")

"""Clocks, resets, stream player, frame monitor and AXI4-Lite access for the top-level tests."""

import os
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiRamWrite, AxiResp, AxiWriteBus

from bk_model import ingress, regs
from bk_model.scenario import write_stream_file
from tbutil import start_from_random_state

CORE_PS = 2000
FRAME_CYCLES = 16
FE_PS = CORE_PS * FRAME_CYCLES
STREAM_FILE = "fe_stream.hex"

OKAY = 0
SLVERR = 2

# bk_frame_t: index[81:34], blank[33], blanked[32], stream[31:0]
FRAME_WORD_BITS = 32
FRAME_BLANKED_BIT = 32
FRAME_BLANK_BIT = 33
FRAME_INDEX_LSB = 34
FRAME_INDEX_BITS = 48

# Cycles after rst_n rises that the two-stage reset synchronizer may hold the
# core in reset
RESET_SYNC_CYCLES = 3

# Synchronizer margin allowed on top of a figure the specification fixes,
# in samples: a two-stage synchronizer plus the pointer register.
SYNC_MARGIN = 4


def seed():
    return getattr(cocotb, "RANDOM_SEED", None)


def as_int(value):
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


@dataclass
class FrameRecord:
    time: int
    index: int
    blank: bool
    blanked: bool
    word: int
    underflow_count: int
    overflow_count: int
    gap_count: int
    primed: int


class Watchdog:
    """Fails the test if it runs past a number of core cycles."""

    def __init__(self, dut, cycles, name):
        self.dut = dut
        self.cycles = cycles
        self.name = name
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        await ClockCycles(self.dut.clk, self.cycles)
        raise AssertionError(f"{self.name}: watchdog expired after {self.cycles} core cycles")

    def stop(self):
        self.task.cancel()


class FrameMonitor:
    """Records every frame of u_fe at its frame_start cycle, plus the event pulses."""

    def __init__(self, tb):
        self.tb = tb
        self.fe = tb.dut.dut.u_fe
        self.frames = []
        self.errors = []
        self.underflow_pulses = []
        self.overflow_pulses = []
        self.tasks = [cocotb.start_soon(self._frames()),
                      cocotb.start_soon(self._pulses(self.fe.underflow_pulse, self.underflow_pulses)),
                      cocotb.start_soon(self._pulses(self.fe.overflow_pulse, self.overflow_pulses))]

    async def _frames(self):
        # Sampled every cycle rather than on a frame_start edge, so a frame_start
        # that is already high when reset ends is still seen.
        fe = self.fe
        dut = self.tb.dut
        out_of_reset = 0
        previous_high = False
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not dut.rst_n.value.is_resolvable or int(dut.rst_n.value) == 0:
                out_of_reset = 0
                previous_high = False
                continue
            out_of_reset += 1
            start = fe.frame_start.value
            if not start.is_resolvable:
                self.errors.append(f"{get_sim_time('ps')} ps: u_fe.frame_start is {start}")
                continue
            high = bool(int(start))
            if high and previous_high:
                # frame_start may stay high through the reset synchronizer; the
                # last cycle of that run is frame 0.
                if out_of_reset <= RESET_SYNC_CYCLES + 1:
                    self.frames.pop()
                else:
                    self.errors.append(f"{get_sim_time('ps')} ps: frame_start high two cycles running")
            if high:
                self._record()
            previous_high = high

    def _record(self):
        fe = self.fe
        now = get_sim_time("ps")
        values = {}
        for name in ("frame", "underflow_count", "overflow_count", "gap_count", "primed", "frame_cycle"):
            value = getattr(fe, name).value
            if not value.is_resolvable:
                self.errors.append(f"{now} ps: u_fe.{name} is {value}")
                values[name] = 0
            else:
                values[name] = as_int(value)
        if values["frame_cycle"] != 0:
            self.errors.append(f"{now} ps: frame_start with frame_cycle {values['frame_cycle']}")
        frame = values["frame"]
        self.frames.append(FrameRecord(
            time=now,
            index=(frame >> FRAME_INDEX_LSB) & ((1 << FRAME_INDEX_BITS) - 1),
            blank=bool((frame >> FRAME_BLANK_BIT) & 1),
            blanked=bool((frame >> FRAME_BLANKED_BIT) & 1),
            word=frame & 0xFFFFFFFF,
            underflow_count=values["underflow_count"],
            overflow_count=values["overflow_count"],
            gap_count=values["gap_count"],
            primed=values["primed"],
        ))

    async def _pulses(self, signal, times):
        while True:
            await RisingEdge(signal)
            await ReadOnly()
            if signal.value.is_resolvable and int(signal.value) == 1:
                times.append(get_sim_time("ps"))

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def since(self, time):
        return [f for f in self.frames if f.time >= time]


class Top:
    def __init__(self, dut, name, watchdog_cycles):
        self.dut = dut
        self.name = name
        self.fe_period = FE_PS
        self.watchdog = Watchdog(dut, watchdog_cycles, name)
        self.monitor = None
        self.axil = None
        self.ram = None
        self.dma_writes = 0
        self.player_start_time = None
        self.release_time = None
        self.reset_fe_low = False

    # Clocks and resets

    def drive_idle_inputs(self):
        dut = self.dut
        dut.clk.value = 0
        dut.rst_n.value = 0
        dut.fe_rst_n.value = 0
        dut.player_start.value = 0
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        dut.s_axil_awaddr.value = 0
        dut.s_axil_araddr.value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_wdata.value = 0
        dut.s_axil_wstrb.value = 0

    async def start(self, fe_period=FE_PS, fe_phase=None, axil=True, reset_cycles=20,
                    hold_fe_reset=False, during_reset=None, settle_frames=24):
        self.fe_period = fe_period
        await start_from_random_state(self.dut, ["clk", "fe_clk"], ["rst_n", "fe_rst_n"])
        self.drive_idle_inputs()
        Clock(self.dut.clk, CORE_PS, unit="ps").start(start_high=False)
        if fe_phase is None:
            fe_phase = random.randrange(CORE_PS, fe_period // 2, 2)
        self.fe_phase = fe_phase
        cocotb.start_soon(self._fe_clock(fe_phase, fe_period))
        self.ram = AxiRamWrite(AxiWriteBus.from_prefix(self.dut, "m_axi"), self.dut.clk,
                               self.dut.rst_n, reset_active_level=False, size=2 ** 20)
        cocotb.start_soon(self._count_dma())
        if axil:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk,
                                      self.dut.rst_n, reset_active_level=False)
        if during_reset is not None:
            await during_reset()
        else:
            await ClockCycles(self.dut.clk, reset_cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.release_time = get_sim_time("ps")
        self.monitor = FrameMonitor(self)
        if not hold_fe_reset:
            await FallingEdge(self.dut.fe_clk)
            self.dut.fe_rst_n.value = 1
            self.fe_release_time = get_sim_time("ps")
        await ClockCycles(self.dut.clk, settle_frames * FRAME_CYCLES)

    async def _fe_clock(self, phase, period):
        self.dut.fe_clk.value = 0
        if phase:
            await Timer(phase, unit="ps")
        Clock(self.dut.fe_clk, period, unit="ps").start()

    async def _count_dma(self):
        while True:
            await RisingEdge(self.dut.clk)
            if (self.dut.m_axi_awvalid.value.is_resolvable and int(self.dut.m_axi_awvalid.value)
                    and int(self.dut.m_axi_awready.value)):
                self.dma_writes += 1

    async def core_reset(self, cycles):
        await Timer(CORE_PS // 4, unit="ps")
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        return get_sim_time("ps")

    async def fe_reset(self, fe_cycles):
        await Timer(self.fe_period // 3, unit="ps")
        start = get_sim_time("ps")
        self.dut.fe_rst_n.value = 0
        await ClockCycles(self.dut.fe_clk, fe_cycles)
        await FallingEdge(self.dut.fe_clk)
        self.dut.fe_rst_n.value = 1
        return start, get_sim_time("ps")

    async def frames(self, count):
        await ClockCycles(self.dut.clk, count * FRAME_CYCLES)

    # Stream player

    async def play(self, valid, words):
        """Start the player on a stream and return the time of the edge that drives line 0."""
        write_stream_file(STREAM_FILE, valid, words)
        await FallingEdge(self.dut.fe_clk)
        self.dut.player_start.value = 1
        while True:
            await RisingEdge(self.dut.fe_clk)
            await ReadOnly()
            if int(self.dut.player_lines.value) == 1:
                start = get_sim_time("ps")
                break
        await FallingEdge(self.dut.fe_clk)
        self.dut.player_start.value = 0
        self.player_start_time = start
        return start

    async def wait_player(self):
        while int(self.dut.player_busy.value):
            await RisingEdge(self.dut.fe_clk)
        await ReadOnly()

    async def wait_lines(self, lines):
        while int(self.dut.player_lines.value) < lines:
            await RisingEdge(self.dut.fe_clk)

    def line_time(self, line):
        return self.player_start_time + line * self.fe_period

    def fe_edges(self, first_time, last_time):
        """Rising fe_clk edges in [first_time, last_time]."""
        count = -(-(first_time - self.fe_phase) // self.fe_period)
        edges = []
        while self.fe_phase + count * self.fe_period <= last_time:
            edges.append(self.fe_phase + count * self.fe_period)
            count += 1
        return edges

    # Register access through cocotbext-axi

    async def read(self, address):
        response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, address, value):
        response = await self.axil.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(response.resp)

    async def read_ok(self, address):
        value, resp = await self.read(address)
        assert resp == OKAY, f"read 0x{address:05x}: response {resp}"
        return value

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        assert resp == OKAY, f"write 0x{address:05x}: response {resp}"

    def finish(self):
        if self.monitor:
            self.monitor.stop()
        self.watchdog.stop()


class ManualAxil:
    """Cycle-level AXI4-Lite driver, for accesses placed on an exact cycle around a reset."""

    def __init__(self, dut):
        self.dut = dut

    def present_read(self, address):
        self.dut.s_axil_araddr.value = address
        self.dut.s_axil_arvalid.value = 1
        self.dut.s_axil_rready.value = 1

    def present_write(self, address, value, strobe=0xF):
        self.dut.s_axil_awaddr.value = address
        self.dut.s_axil_awvalid.value = 1
        self.dut.s_axil_wdata.value = value
        self.dut.s_axil_wstrb.value = strobe
        self.dut.s_axil_wvalid.value = 1
        self.dut.s_axil_bready.value = 1

    async def complete(self, read=False, write=False, limit=200):
        """Wait for the presented requests and their responses.

        Handshakes are judged from the values settled before each rising edge.
        Cycle numbers count rising edges from the presentation, 1 being the first.
        """
        dut = self.dut
        result = {}
        pending = set()
        if read:
            pending |= {"ar", "r"}
        if write:
            pending |= {"aw", "w", "b"}
        for cycle in range(1, limit + 1):
            await ReadOnly()
            taken = set()
            if "ar" in pending and int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                taken.add("ar")
            if "aw" in pending and int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                taken.add("aw")
            if "w" in pending and int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                taken.add("w")
            if "r" in pending and "ar" not in pending and int(dut.s_axil_rvalid.value):
                taken.add("r")
                result["rdata"] = as_int(dut.s_axil_rdata.value)
                result["rresp"] = as_int(dut.s_axil_rresp.value)
            if ("b" in pending and "aw" not in pending and "w" not in pending
                    and int(dut.s_axil_bvalid.value)):
                taken.add("b")
                result["bresp"] = as_int(dut.s_axil_bresp.value)
            await RisingEdge(dut.clk)
            for name in taken:
                result[f"{name}_cycle"] = cycle
            pending -= taken
            if "ar" in taken:
                dut.s_axil_arvalid.value = 0
            if "aw" in taken:
                dut.s_axil_awvalid.value = 0
            if "w" in taken:
                dut.s_axil_wvalid.value = 0
            if "r" in taken:
                dut.s_axil_rready.value = 0
            if "b" in taken:
                dut.s_axil_bready.value = 0
            if not pending:
                return result
            await FallingEdge(dut.clk)
        raise AssertionError(f"AXI4-Lite access not complete after {limit} cycles: {result}")

    async def read(self, address):
        await FallingEdge(self.dut.clk)
        self.present_read(address)
        result = await self.complete(read=True)
        return result["rdata"], result["rresp"]

    async def write(self, address, value, strobe=0xF):
        await FallingEdge(self.dut.clk)
        self.present_write(address, value, strobe)
        result = await self.complete(write=True)
        return result["bresp"]


# Frame sequence analysis

def data_frames(frames, valid, words):
    """Entry index of every frame (None for blank ones) and frames that match no entry."""
    return ingress.align_frames([ingress.Frame(f.index, f.blank, f.word) for f in frames],
                                words, valid)


def latency_samples(tb, frame, entry):
    return (frame.time - tb.line_time(entry)) / tb.fe_period


def runs(values):
    """Lengths of runs of consecutive integers in a sorted list."""
    lengths = []
    for value in values:
        if lengths and value == previous + 1:
            lengths[-1] += 1
        else:
            lengths.append(1)
        previous = value
    return lengths


def check_frame_timing(frames, errors):
    for before, after in zip(frames, frames[1:]):
        if after.index != before.index + 1:
            errors.append(f"frame index {before.index} followed by {after.index}")
        if after.time - before.time != FRAME_CYCLES * CORE_PS:
            errors.append(f"frame {after.index} starts {after.time - before.time} ps after the one before")
        if after.blank and after.word != 0:
            errors.append(f"blank frame {after.index} carries samples {after.word:08x}")


def report(errors, limit=12):
    if errors:
        shown = "\n  ".join(errors[:limit])
        more = f"\n  ... and {len(errors) - limit} more" if len(errors) > limit else ""
        raise AssertionError(f"{len(errors)} mismatches:\n  {shown}{more}")


def register_map():
    return regs.register_map()


def env_seed():
    return os.environ.get("SEED", os.environ.get("COCOTB_RANDOM_SEED", "1"))

"""Drives bk_fe for the blanking, window and event tests and replays what it saw against the model."""

import copy
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from tbutil import start_from_random_state, watchdog

from bk_model import ingress

CORE_PERIOD_PS = 1746
HIST_WORDS = 128
ALIGN_FRAMES = 48
ALIGN_SEARCH = 200


@dataclass
class SeenFrame:
    index: int
    blank: int
    blanked: int
    word: int
    gap: int
    underflow: int
    restart: bool = False


@dataclass
class SeenWindow:
    sequence: int
    end_index: int
    stuck: int
    level: int
    histogram: list
    torn: bool = False


@dataclass
class Segment:
    """Frames between two points where the FIFO may skip entries (core reset, underflow)."""
    frames: list = field(default_factory=list)
    core_reset: bool = False


class FeatureBench:
    """Drives the fe port from a sample plan and records frames, windows, events and pulses."""

    def __init__(self, dut, samples, cycles):
        self.dut = dut
        self.frame_cycles = int(dut.FRAME_CYCLES.value)
        self.fe_period_ps = CORE_PERIOD_PS * self.frame_cycles
        self.plan = samples
        self.overrides = {}
        self.presented = []
        self.segments = [Segment()]
        self.windows = []
        self.events = []
        self.pulses = {"blank_pulse": 0, "window_pulse": 0, "stuck_pulse": 0, "gap_pulse": 0}
        self.restarts = []
        self.errors = []
        self.event_ready_chance = 1.0
        self.reading = False
        self.cycles = cycles
        self.in_reset = True
        self.epoch = -1
        self.model_windows = []
        self.model_events = []
        self.blanked_frames = 0

    def fail(self, message):
        self.errors.append(message)
        self.dut._log.error(message)

    # Stimulus

    def sample(self, number):
        """(valid, word) presented at the fe edge with this number."""
        if number in self.overrides:
            return self.overrides[number]
        if number < len(self.plan):
            return self.plan[number]
        return 1, random.getrandbits(32)

    async def start(self, thresholds=(0,) * 4, holds=(0,) * 4):
        dut = self.dut
        dut.fe_valid.value = 0
        dut.fe_data.value = 0
        dut.dc_shift.value = 0
        dut.blank_threshold.value = pack_bytes(thresholds)
        dut.blank_hold.value = pack_bytes(holds)
        dut.window_length.value = 0
        dut.window_restart.value = 0
        dut.gap_event_off.value = 0
        dut.blank_event_off.value = 0
        dut.hist_read_bin.value = 0
        dut.event_ready.value = 1
        await start_from_random_state(dut, ["clk", "fe_clk"], ["rst_n", "fe_rst_n"])
        cocotb.start_soon(watchdog(dut.clk, self.cycles))
        await Timer(100, unit="ps")
        Clock(dut.clk, CORE_PERIOD_PS, unit="ps").start(start_high=False)
        await Timer(random.randrange(1, self.fe_period_ps), unit="ps")
        Clock(dut.fe_clk, self.fe_period_ps, unit="ps").start(start_high=False)
        cocotb.start_soon(self.watch_core())
        cocotb.start_soon(self.drive_ready())
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.fe_clk, 3)
        await FallingEdge(dut.fe_clk)
        dut.fe_rst_n.value = 1
        cocotb.start_soon(self.drive_fe())

    async def drive_fe(self):
        """Presents sample n of the plan at the n-th fe_clk edge after the fe reset is released."""
        dut = self.dut
        number = 0
        while True:
            valid, word = self.sample(number)
            dut.fe_valid.value = valid
            dut.fe_data.value = word
            await RisingEdge(dut.fe_clk)
            self.presented.append((valid, word if valid else 0))
            number += 1
            await FallingEdge(dut.fe_clk)

    async def drive_ready(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.event_ready.value = int(random.random() < self.event_ready_chance)

    async def restart_window(self, length, cycle=4, at_index=None):
        """Pulses window_restart with a new length so that it is sampled at frame_cycle cycle + 1,
        in the frame with index at_index or the next one. Returns that frame's index."""
        dut = self.dut
        while True:
            await RisingEdge(dut.frame_start)
            await ReadOnly()
            if at_index is None or int(dut.frame_index.value) >= at_index:
                break
        await FallingEdge(dut.clk)
        for _ in range(cycle):
            await FallingEdge(dut.clk)
        await ReadOnly()
        index = int(dut.frame_index.value)
        seen_cycle = int(dut.frame_cycle.value)
        await FallingEdge(dut.clk)
        dut.window_length.value = length
        dut.window_restart.value = 1
        await FallingEdge(dut.clk)
        dut.window_restart.value = 0
        self.restarts.append((self.epoch, index, seen_cycle + 1, length))
        return index

    # Monitor

    async def watch_core(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.in_reset = True
                continue
            if self.in_reset:
                self.in_reset = False
                self.epoch += 1
                if self.segments[-1].frames:
                    self.segments.append(Segment(core_reset=True))
            if int(dut.event_valid.value) and int(dut.event_ready.value):
                self.events.append((int(dut.event_kind.value), int(dut.event_detail.value),
                                    int(dut.event_index.value)))
            for name in self.pulses:
                self.pulses[name] += int(getattr(dut, name).value)
            if int(dut.underflow_pulse.value):
                self.segments.append(Segment())
            if int(dut.frame_start.value):
                self.segments[-1].frames.append(SeenFrame(
                    int(dut.frame_index.value), int(dut.frame_blank.value),
                    int(dut.frame_blanked.value), int(dut.frame_stream.value),
                    int(dut.gap_pulse.value), int(dut.underflow_pulse.value)))
            if int(dut.window_pulse.value):
                window = SeenWindow(int(dut.window_sequence.value), int(dut.window_end.value),
                                    int(dut.stuck_status.value), int(dut.stuck_level.value), [])
                if not int(dut.window_valid.value):
                    self.fail(f"window {window.sequence} published with VALID clear")
                self.windows.append(window)
                cocotb.start_soon(self.read_histogram(window))

    async def read_histogram(self, window):
        """Reads the published bank through the read port, as the register block does."""
        dut = self.dut
        while self.reading:
            await FallingEdge(dut.clk)
        self.reading = True
        # The count of a bin is registered, so it shows one clock edge after its address, and the
        # reads are pipelined one word apart
        for address in range(HIST_WORDS + 1):
            await FallingEdge(dut.clk)
            if address < HIST_WORDS:
                dut.hist_read_bin.value = address
            await ReadOnly()
            if address > 0:
                window.histogram.append(int(dut.hist_read_data.value))
            if int(dut.window_sequence.value) != window.sequence:
                window.torn = True
        self.reading = False

    # Replay

    def popped(self, frame):
        return not frame.blank or frame.gap

    def replay(self, model):
        """Runs the model over the seen frames and compares every frame.

        The FIFO keeps entries in order, so the popped frames of a segment are consecutive
        presented samples. The first of them is found by trying each candidate start and keeping
        the one whose first frames agree with the model; the rest of the segment is then compared
        frame by frame.
        """
        epoch = 0
        restarts = self.restarts_of(epoch)
        pending_restart = None
        lowest = 0
        self.blanked_frames = 0
        for number, segment in enumerate(self.segments):
            if segment.core_reset:
                self.model_windows += model.windows
                self.model_events += model.events
                model.reset()
                model.window = 0
                pending_restart = None
                epoch += 1
                restarts = self.restarts_of(epoch)
            if not segment.frames:
                continue
            start = self.align(model, segment, restarts, lowest)
            if start is None:
                self.fail(f"segment {number} (frame {segment.frames[0].index}): no start of the "
                          f"presented samples agrees with the model")
                return
            cursor = start
            for frame in segment.frames:
                if pending_restart is not None:
                    model.restart_window(pending_restart)
                    pending_restart = None
                entry, cursor = self.entry_of(frame, cursor)
                _, per_stream, word, blanked = self.step(model, frame, entry, restarts)
                self.blanked_frames += int(any(per_stream))
                self.compare(frame, word, blanked)
                if frame.index in restarts:
                    pending_restart = restarts[frame.index][1]
            lowest = cursor
        self.model_windows += model.windows
        self.model_events += model.events

    def restarts_of(self, epoch):
        return {index: (cycle, length) for number, index, cycle, length in self.restarts
                if number == epoch}

    async def fe_reset(self, fe_cycles):
        dut = self.dut
        await RisingEdge(dut.frame_start)
        await ClockCycles(dut.clk, self.frame_cycles // 2)
        await FallingEdge(dut.clk)
        dut.fe_rst_n.value = 0
        await ClockCycles(dut.fe_clk, fe_cycles)
        await FallingEdge(dut.fe_clk)
        dut.fe_rst_n.value = 1

    async def core_reset(self, core_cycles):
        dut = self.dut
        await RisingEdge(dut.frame_start)
        await ClockCycles(dut.clk, self.frame_cycles // 2)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, core_cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def frame_offset(self):
        """Presented sample number minus frame index, from the latest popped frame whose word is
        unique among the presented samples (only for runs without gaps or blanking)."""
        words = {}
        for number, (valid, word) in enumerate(self.presented):
            if valid:
                words.setdefault(word, []).append(number)
        for frame in reversed(self.segments[-1].frames):
            if not frame.blank and len(words.get(frame.word, [])) == 1:
                return words[frame.word][0] - frame.index
        return None

    @staticmethod
    def step(model, frame, entry, restarts):
        """One frame through the model. A restart sampled in cycle 0 or 1 of a frame cancels a
        window that ends with that frame, so the frame then counts for no window."""
        restart = restarts.get(frame.index)
        if restart is not None and restart[0] <= 1:
            length = model.window
            model.window = 0
            result = model.step_entry(frame.index, entry)
            model.window = length
            return result
        return model.step_entry(frame.index, entry)

    def entry_of(self, frame, cursor):
        if not self.popped(frame):
            return (True, 0, None), cursor
        valid, word = self.presented[cursor]
        return (not valid, word, cursor), cursor + 1

    def align(self, model, segment, restarts, lowest):
        popped = [f for f in segment.frames[:ALIGN_FRAMES] if self.popped(f)]
        if not popped:
            return lowest
        for start in range(lowest, lowest + ALIGN_SEARCH):
            if start + len(popped) > len(self.presented):
                break
            trial = copy.deepcopy(model)
            cursor = start
            agree = True
            for frame in segment.frames[:ALIGN_FRAMES]:
                entry, cursor = self.entry_of(frame, cursor)
                blank, _, word, blanked = self.step(trial, frame, entry, restarts)
                if blank != bool(frame.blank) or word != frame.word or blanked != bool(frame.blanked):
                    agree = False
                    break
                if frame.index in restarts:
                    trial.restart_window(restarts[frame.index][1])
            if agree:
                return start
        return None

    def compare(self, frame, word, blanked):
        if word != frame.word or blanked != bool(frame.blanked):
            self.fail(f"frame {frame.index}: stream 0x{frame.word:08x} blanked {frame.blanked}, "
                      f"model 0x{word:08x} blanked {int(blanked)}")

    def check_model(self, model):
        """Windows, events, counts and pulses against the model."""
        if len(self.windows) != len(self.model_windows):
            self.fail(f"{len(self.windows)} windows published, model {len(self.model_windows)}")
        for seen, expected in zip(self.windows, self.model_windows):
            label = f"window {expected.sequence}"
            if (seen.sequence, seen.end_index) != (expected.sequence & 0xFFFF, expected.end_index):
                self.fail(f"{label}: sequence {seen.sequence} end {seen.end_index}, model "
                          f"{expected.sequence} end {expected.end_index}")
            if (seen.stuck, seen.level) != (expected.stuck, expected.level):
                self.fail(f"{label}: stuck 0x{seen.stuck:08x} level 0x{seen.level:08x}, model "
                          f"0x{expected.stuck:08x} level 0x{expected.level:08x}")
            words = ingress.histogram_words(expected.histogram)
            if seen.torn:
                self.fail(f"{label}: a later window was published while its histogram was read")
            elif seen.histogram and seen.histogram != words:
                wrong = [n for n, (a, b) in enumerate(zip(seen.histogram, words)) if a != b]
                self.fail(f"{label}: {len(wrong)} histogram words differ, first at word {wrong[0]}: "
                          f"{seen.histogram[wrong[0]]}, model {words[wrong[0]]}")
        if sorted(self.events) != sorted(self.model_events):
            missing = sorted(set(self.model_events) - set(self.events))[:4]
            extra = sorted(set(self.events) - set(self.model_events))[:4]
            self.fail(f"{len(self.events)} events, model {len(self.model_events)}; missing "
                      f"{missing}, extra {extra}")
        counts = [int(self.dut.blank_count.value) >> (32 * s) & 0xFFFFFFFF for s in range(4)]
        if counts != model.blank_counts:
            self.fail(f"blank counts {counts}, model {model.blank_counts}")
        if int(self.dut.gap_count.value) != model.gap_count:
            self.fail(f"gap count {int(self.dut.gap_count.value)}, model {model.gap_count}")
        expected_pulses = {
            "blank_pulse": self.blanked_frames,
            "window_pulse": len(self.model_windows),
            "stuck_pulse": sum(1 for w in self.model_windows if w.newly_stuck),
        }
        for name, value in expected_pulses.items():
            if self.pulses[name] != value:
                self.fail(f"{name} seen {self.pulses[name]} times, model {value}")

    async def drain_events(self):
        """Lets the queue side take every held event."""
        self.event_ready_chance = 1.0
        await ClockCycles(self.dut.clk, 10 * self.frame_cycles)


def pack_bytes(values):
    return sum((int(v) & 0xFF) << (8 * n) for n, v in enumerate(values))


def random_plan(count, gap_chance=0.0, burst=(3, 20), seed_bits=32):
    plan = []
    burst_left = 0
    for _ in range(count):
        if burst_left:
            burst_left -= 1
            plan.append((0, 0))
            continue
        if random.random() < gap_chance:
            burst_left = random.randrange(*burst)
            plan.append((0, 0))
            continue
        plan.append((1, random.getrandbits(seed_bits)))
    return plan


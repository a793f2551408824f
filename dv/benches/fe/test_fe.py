"""Unit tests of bk_fe against the ingress arithmetic."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from tbutil import start_from_random_state, watchdog

from bk_model import ingress, scenario
from feature_env import FeatureBench, random_plan

NUM_STREAMS = 4
FIFO_DEPTH = 16
PRIME_LEVEL = 8
CORE_PERIOD_PS = 1746
ACC_BITS = 24

# Core cycles from the pop decision to frame_start, as documented for bk_fe
POP_LEAD = 2

# Core cycles after rst_n rises that the unit stays in reset (its registered reset stage)
RESET_STAGE_CYCLES = 1

# fe_clk edges after a core reset release whose samples may or may not be written
SETTLE_EDGES = 3

# fe_clk edges after fe_rst_n rises whose samples are ignored, because the FIFO's write side leaves
# reset through its own two-stage synchronizer
FE_RESET_IGNORED_EDGES = 2

# The core side finds the FIFO empty from the second clk edge that samples fe_rst_n low
FE_RESET_EMPTY_EDGE = 2

# A dropped write just before an fe reset falls can still be counted this many core cycles after it
OVERFLOW_AFTER_FE_RESET_CYCLES = 3


# Control outputs that must stay low while the core reset is held
CONTROL_OUTPUTS = ("frame_start", "underflow_pulse", "overflow_pulse", "gap_pulse", "blank_pulse",
                   "stuck_pulse", "window_pulse", "event_valid", "primed")


def quiet_feature_inputs(dut):
    """Blanking off, no window, events taken at once."""
    dut.blank_threshold.value = 0
    dut.blank_hold.value = 0
    dut.window_length.value = 0
    dut.window_restart.value = 0
    dut.gap_event_off.value = 0
    dut.blank_event_off.value = 0
    dut.hist_read_bin.value = 0
    dut.event_ready.value = 1


# Ingress arithmetic, written from the formulas


def sat4(value):
    return max(-8, min(7, value))


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def nibble(word, position):
    value = (word >> (4 * position)) & 0xF
    return value - 16 if value & 0x8 else value


class DcModel:
    """Running mean per stream and component, acc = mean * 2^16 in 24 bits."""

    def __init__(self):
        self.acc = [0] * (2 * NUM_STREAMS)

    def apply(self, word, shift):
        out = 0
        for position in range(2 * NUM_STREAMS):
            x = nibble(word, position)
            acc = self.acc[position]
            y = x if shift == 0 else sat4(x - ((acc + (1 << 15)) >> 16))
            self.acc[position] = wrap_signed(acc + (((x << 16) - acc) >> shift), ACC_BITS)
            out |= (y & 0xF) << (4 * position)
        return out

    def preview(self, word, shift):
        saved = list(self.acc)
        out = self.apply(word, shift)
        self.acc = saved
        return out


@dataclass
class Entry:
    time: int
    valid: int
    data: int
    status: str  # "yes", "no" or "settle"


@dataclass
class Frame:
    time: int
    index: int
    blank: int
    stream: int
    underflows: int
    overflows: int
    gaps: int
    primed: int
    shift: int


@dataclass
class Epoch:
    start: int
    reset_time: int
    frames: list = field(default_factory=list)
    underflow_pulses: int = 0
    overflow_pulses: int = 0
    overflow_pulse_times: list = field(default_factory=list)


class Ingress:
    """Drives the fe port and resets, and records both sides of bk_fe."""

    def __init__(self, dut, fe_period_ps, gap_chance=0.0):
        self.dut = dut
        self.frame_cycles = frame_cycles(dut)
        self.fe_period_ps = fe_period_ps
        self.gap_chance = gap_chance
        self.gap_burst = 0
        self.entries = []
        self.epochs = []
        self.fe_resets = []
        self.shift_plan = {}
        self.initial_shift = 0
        self.frame_count = 0
        self.errors = []
        self.core_high_edges = 0
        self.fe_high_edges = 0
        self.fe_clock = None

    def fail(self, message):
        self.errors.append(message)
        self.dut._log.error(message)

    async def start(self):
        dut = self.dut
        dut.fe_valid.value = 0
        dut.fe_data.value = 0
        dut.dc_shift.value = self.initial_shift
        quiet_feature_inputs(dut)
        await start_from_random_state(dut, ["clk", "fe_clk"], ["rst_n", "fe_rst_n"])
        await Timer(100, unit="ps")
        Clock(dut.clk, CORE_PERIOD_PS, unit="ps").start(start_high=False)
        await Timer(random.randrange(1, self.fe_period_ps), unit="ps")
        self.fe_clock = Clock(dut.fe_clk, self.fe_period_ps, unit="ps")
        self.fe_clock.start(start_high=False)
        cocotb.start_soon(self.drive_fe())
        cocotb.start_soon(self.watch_fe())
        cocotb.start_soon(self.watch_core())
        cocotb.start_soon(self.drive_shift())
        await ClockCycles(dut.fe_clk, 3)
        if random.random() < 0.5:
            await self.release_core()
            await ClockCycles(dut.fe_clk, random.randrange(1, 4))
            await self.release_fe()
        else:
            await self.release_fe()
            await ClockCycles(dut.clk, random.randrange(1, 40))
            await self.release_core()

    async def release_core(self):
        await RisingEdge(self.dut.clk)
        await Timer(100, unit="ps")
        self.dut.rst_n.value = 1

    async def release_fe(self):
        await RisingEdge(self.dut.fe_clk)
        await Timer(100, unit="ps")
        self.dut.fe_rst_n.value = 1

    def now(self):
        return get_sim_time(unit="ps")

    # Stimulus

    async def drive_fe(self):
        dut = self.dut
        quiet_edges = 0
        while True:
            await FallingEdge(dut.fe_clk)
            running = int(dut.rst_n.value) and int(dut.fe_rst_n.value)
            quiet_edges = quiet_edges + 1 if running else 0
            # Samples around a reset are always valid, so every one of them is told apart by its data
            if quiet_edges <= SETTLE_EDGES + 1:
                valid = 1
            elif self.gap_burst > 0:
                self.gap_burst -= 1
                valid = 0
            elif random.random() < self.gap_chance:
                valid = 0
                if random.random() < 0.1:
                    self.gap_burst = random.randrange(3, 20)
            else:
                valid = 1
            dut.fe_valid.value = valid
            dut.fe_data.value = random.getrandbits(32)

    async def drive_shift(self):
        """Changes dc_shift at the start, middle or last cycle of the planned frames."""
        dut = self.dut
        while True:
            await RisingEdge(dut.frame_start)
            planned = self.shift_plan.get(self.frame_count)
            if planned is None:
                continue
            shift, cycle = planned
            if cycle:
                await ClockCycles(dut.clk, cycle)
            dut.dc_shift.value = shift

    async def fe_reset(self, fe_cycles):
        dut = self.dut
        await RisingEdge(dut.frame_start)
        await ClockCycles(dut.clk, self.frame_cycles // 2)
        await Timer(random.randrange(1, CORE_PERIOD_PS), unit="ps")
        asserted = self.now()
        dut.fe_rst_n.value = 0
        await ClockCycles(dut.fe_clk, fe_cycles)
        await self.release_fe()
        self.fe_resets.append((asserted, self.now()))

    async def core_reset(self, core_cycles):
        dut = self.dut
        await RisingEdge(dut.frame_start)
        await ClockCycles(dut.clk, self.frame_cycles // 2)
        await Timer(random.randrange(1, CORE_PERIOD_PS), unit="ps")
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, core_cycles)
        await self.release_core()

    async def stop_fe_and_drain(self):
        """Stops fe_clk so every written entry is either consumed or was dropped."""
        self.fe_clock.stop()
        await ClockCycles(self.dut.clk, (FIFO_DEPTH + 4) * self.frame_cycles)

    async def run_frames(self, frames):
        await ClockCycles(self.dut.clk, frames * self.frame_cycles)

    # Monitors

    async def watch_fe(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.fe_clk)
            core_up = int(dut.rst_n.value)
            fe_up = int(dut.fe_rst_n.value)
            self.core_high_edges = self.core_high_edges + 1 if core_up else 0
            self.fe_high_edges = self.fe_high_edges + 1 if fe_up else 0
            if not core_up or not fe_up or self.fe_high_edges <= FE_RESET_IGNORED_EDGES:
                status = "no"
            elif self.core_high_edges <= SETTLE_EDGES:
                status = "settle"
            else:
                status = "yes"
            self.entries.append(
                Entry(self.now(), int(dut.fe_valid.value), int(dut.fe_data.value), status)
            )

    async def watch_core(self):
        dut = self.dut
        fc = self.frame_cycles
        in_reset = True
        stage_left = RESET_STAGE_CYCLES
        reset_time = 0
        previous = None
        # dc_shift is read in the last cycle of a frame and used for the next one
        frame_shift = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value) or stage_left:
                if not int(dut.rst_n.value):
                    if not in_reset:
                        reset_time = self.now()
                    in_reset = True
                    stage_left = RESET_STAGE_CYCLES
                else:
                    stage_left -= 1
                active = [name for name in CONTROL_OUTPUTS if int(getattr(dut, name).value)]
                if active:
                    self.fail(f"{self.now()}: {', '.join(active)} high during core reset")
                continue
            sample = {
                "cycle": int(dut.frame_cycle.value),
                "start": int(dut.frame_start.value),
                "index": int(dut.frame_index.value),
                "blank": int(dut.frame_blank.value),
                "blanked": int(dut.frame_blanked.value),
                "stream": int(dut.frame_stream.value),
                "underflows": int(dut.underflow_count.value),
                "overflows": int(dut.overflow_count.value),
                "gaps": int(dut.gap_count.value),
                "underflow_pulse": int(dut.underflow_pulse.value),
                "overflow_pulse": int(dut.overflow_pulse.value),
                "primed": int(dut.primed.value),
                "shift": int(dut.dc_shift.value),
            }
            now = self.now()
            if in_reset:
                in_reset = False
                self.epochs.append(Epoch(start=now, reset_time=reset_time))
                self.frame_count = 0
                if sample["cycle"] != 0 or not sample["start"]:
                    self.fail(f"{now}: first cycle after core reset is not frame_cycle 0 with frame_start")
                for name in ("underflows", "overflows", "gaps", "primed", "index"):
                    if sample[name] != 0:
                        self.fail(f"{now}: {name} is {sample[name]} in the first cycle after core reset")
            else:
                if sample["cycle"] != (previous["cycle"] + 1) % fc:
                    self.fail(f"{now}: frame_cycle {previous['cycle']} then {sample['cycle']}")
                if not sample["start"]:
                    for name in ("index", "blank", "stream"):
                        if sample[name] != previous[name]:
                            self.fail(f"{now}: frame {name} changed inside the frame")
                for name, pulse in (("underflows", "underflow_pulse"), ("overflows", "overflow_pulse")):
                    step = (sample[name] - previous[name]) % (1 << 32)
                    if step != sample[pulse]:
                        self.fail(f"{now}: {name} stepped by {step} with pulse {sample[pulse]}")
            if sample["start"] != (sample["cycle"] == 0):
                self.fail(f"{now}: frame_start {sample['start']} at frame_cycle {sample['cycle']}")
            if sample["blanked"]:
                self.fail(f"{now}: frame.blanked set")
            epoch = self.epochs[-1]
            epoch.underflow_pulses += sample["underflow_pulse"]
            epoch.overflow_pulses += sample["overflow_pulse"]
            if sample["overflow_pulse"]:
                epoch.overflow_pulse_times.append(now)
            if sample["start"]:
                epoch.frames.append(
                    Frame(
                        now,
                        sample["index"],
                        sample["blank"],
                        sample["stream"],
                        sample["underflows"],
                        sample["overflows"],
                        sample["gaps"],
                        sample["primed"],
                        frame_shift,
                    )
                )
                self.frame_count += 1
            if sample["cycle"] == fc - 1:
                frame_shift = sample["shift"]
            previous = sample

    # Checking

    def check(self):
        """Replays every epoch against the written entries and returns a summary."""
        summary = {"consumed": 0, "gaps": 0, "underflows": 0, "drops": 0}
        summary.update(primes=[], latency=[], skipped=[], consumed_times=[])
        for number, epoch in enumerate(self.epochs):
            last = number + 1 == len(self.epochs)
            following = None if last else self.epochs[number + 1].reset_time
            self.check_epoch(epoch, following, summary)
        # The first entry after priming was written 7 samples before the one that completed the
        # level, and the pop waits for the synchronizer, the next pop strobe and POP_LEAD cycles
        low = (PRIME_LEVEL - 1) * self.fe_period_ps
        high = PRIME_LEVEL * self.fe_period_ps + 6 * CORE_PERIOD_PS
        for latency in summary["primes"]:
            if not low <= latency <= high:
                self.fail(f"latency {latency} ps after priming is outside {low}..{high} ps")
        if summary["skipped"]:
            self.dut._log.info("entries not consumed: %s", summary["skipped"][:20])
        if self.errors:
            shown = "\n".join(self.errors[:20])
            raise AssertionError(f"{len(self.errors)} errors, first ones:\n{shown}")
        return summary

    def first_entry_after(self, time):
        for position, entry in enumerate(self.entries):
            if entry.time >= time:
                return position
        return len(self.entries)

    def check_epoch(self, epoch, end_time, summary):
        tc = CORE_PERIOD_PS
        model = DcModel()
        position = self.first_entry_after(epoch.reset_time)
        primed = False
        drops = 0
        flushed = 0
        previous_frame = None
        pending_resets = [
            r for r in self.fe_resets if r[0] > epoch.start and (end_time is None or r[0] < end_time)
        ]
        overflows = epoch.frames[-1].overflows if epoch.frames else 0
        for number, frame in enumerate(epoch.frames):
            pop_time = frame.time - POP_LEAD * tc
            if frame.index != number:
                self.fail(f"{frame.time}: frame {number} of the epoch has index {frame.index}")
            # pop_time is the middle of the pop cycle. A reset empties the FIFO for this pop only if
            # its second sampling edge comes no later than the edge that starts the pop cycle.
            empty_before = pop_time - tc // 2 - (FE_RESET_EMPTY_EDGE - 1) * tc
            while pending_resets and pending_resets[0][0] < empty_before:
                after_reset = self.first_entry_after(pending_resets.pop(0)[0])
                flushed += sum(1 for e in self.entries[position:after_reset] if e.status == "yes")
                position = max(position, after_reset)
            before = previous_frame or Frame(0, 0, 1, 0, 0, 0, 0, 0, 0)
            underflow = frame.underflows - before.underflows
            gap = frame.gaps - before.gaps
            if underflow not in (0, 1) or gap not in (0, 1) or underflow + gap > 1:
                self.fail(f"{frame.time}: underflow step {underflow}, gap step {gap}")
            if frame.blank and frame.stream != 0:
                self.fail(f"{frame.time}: blank frame with samples {frame.stream:#x}")

            if underflow:
                summary["underflows"] += 1
                if not primed:
                    self.fail(f"{frame.time}: underflow counted while not primed")
                if not frame.blank:
                    self.fail(f"{frame.time}: underflow frame is not blank")
                if frame.primed:
                    self.fail(f"{frame.time}: still primed after an underflow")
                # Entries dropped on overflow also wait here, because nothing later was read
                waiting = [
                    e for e in self.entries[position:] if e.status == "yes" and e.time < pop_time - 3 * tc
                ]
                if len(waiting) > max(0, overflows - drops):
                    self.fail(f"{frame.time}: underflow while an entry of {waiting[0].time} waits")
                primed = False
            elif gap or not frame.blank:
                found = self.match(frame, position, model, gap)
                if found is None:
                    self.fail(f"{frame.time}: frame {number} matches no entry from {position} on")
                    previous_frame = frame
                    continue
                skipped = [e for e in self.entries[position:found] if e.status == "yes"]
                drops += len(skipped)
                summary["skipped"].extend(e.time for e in skipped)
                entry = self.entries[found]
                if gap:
                    summary["gaps"] += 1
                else:
                    model.apply(entry.data, frame.shift)
                summary["consumed"] += 1
                summary["consumed_times"].append(entry.time)
                summary["latency"].append(frame.time - entry.time)
                if not frame.primed:
                    self.fail(f"{frame.time}: entry consumed but primed is low")
                if not primed:
                    summary["primes"].append(frame.time - entry.time)
                    self.check_priming(found, pop_time, previous_frame, epoch)
                primed = True
                position = found + 1
            elif primed:
                self.fail(f"{frame.time}: blank frame while primed, with no underflow or gap counted")
            previous_frame = frame

        tail = []
        if end_time is None:
            tail = [e for e in self.entries[position:] if e.status == "yes"]
            drops += len(tail)
        final = epoch.frames[-1] if epoch.frames else None
        if final is not None:
            # Entries dropped just before an fe reset are flushed with the FIFO and cannot be told
            # from entries that were in it, so there the count is only bounded.
            if end_time is None and not drops <= final.overflows <= drops + flushed:
                self.fail(
                    f"epoch at {epoch.start}: {drops} entries missing, {flushed} flushed, "
                    f"overflow_count {final.overflows}, unread at the end {[e.time for e in tail[:4]]}"
                )
            if epoch.underflow_pulses != final.underflows:
                self.fail(
                    f"epoch at {epoch.start}: {epoch.underflow_pulses} underflow pulses, "
                    f"count {final.underflows}"
                )
            if end_time is None and epoch.overflow_pulses != final.overflows:
                self.fail(
                    f"epoch at {epoch.start}: {epoch.overflow_pulses} overflow pulses, "
                    f"count {final.overflows}"
                )
        for asserted, released in self.fe_resets:
            quiet_from = asserted + OVERFLOW_AFTER_FE_RESET_CYCLES * CORE_PERIOD_PS
            quiet_to = released + PRIME_LEVEL * self.fe_period_ps
            early = [t for t in epoch.overflow_pulse_times if quiet_from < t < quiet_to]
            if early:
                self.fail(f"overflow pulse at {early[0]} while refilling after the fe reset at {asserted}")
        summary["drops"] += drops
        summary["flushed"] = summary.get("flushed", 0) + flushed
        summary.setdefault("final", []).append(final)

    def match(self, frame, position, model, gap):
        for candidate in range(position, min(len(self.entries), position + 3 * FIFO_DEPTH)):
            entry = self.entries[candidate]
            if entry.status == "no" or entry.time >= frame.time:
                continue
            if gap and not entry.valid:
                return candidate
            if not gap and entry.valid and model.preview(entry.data, frame.shift) == frame.stream:
                return candidate
        return None

    def check_priming(self, found, pop_time, previous_frame, epoch):
        tc = CORE_PERIOD_PS
        window = self.entries[found : found + PRIME_LEVEL]
        if len(window) < PRIME_LEVEL or any(e.status != "yes" for e in window):
            return
        eighth = window[-1].time
        if eighth > pop_time - 2 * tc:
            self.fail(f"{pop_time}: primed before the entry of {eighth} completed the level")
        if previous_frame is not None and previous_frame.time > epoch.start:
            previous_pop = previous_frame.time - POP_LEAD * tc
            if previous_pop > eighth + 5 * tc:
                self.fail(f"{pop_time}: the pop at {previous_pop} already had {PRIME_LEVEL} entries")


def frame_cycles(dut):
    return int(dut.FRAME_CYCLES.value)


def fe_period(dut, ratio=1.0):
    return int(round(frame_cycles(dut) * CORE_PERIOD_PS * ratio))


def random_shift_plan(ingress, frames):
    """New shifts every 40 frames or so, written in the first, a middle or the last frame cycle."""
    plan = {}
    cycles = [0, ingress.frame_cycles // 2, ingress.frame_cycles - 1]
    for frame in range(0, frames, 40):
        shift = random.choice([0, 1, 2, 3, 4, 5, 8, 12, 15])
        plan[frame + random.randrange(1, 20)] = (shift, random.choice(cycles))
    ingress.shift_plan = plan


def log_summary(dut, summary):
    latency = summary["latency"]
    dut._log.info(
        "consumed %d, gaps %d, underflows %d, dropped %d, latency %s..%s ps, priming latencies %s",
        summary["consumed"],
        summary["gaps"],
        summary["underflows"],
        summary["drops"],
        min(latency) if latency else "-",
        max(latency) if latency else "-",
        summary["primes"],
    )


@cocotb.test()
async def continuous(dut):
    """Every fe edge valid at the nominal rate: no gaps, underflows or overflows, exact DC output."""
    cocotb.start_soon(watchdog(dut.clk, 40_000))
    ingress = Ingress(dut, fe_period(dut))
    random_shift_plan(ingress, 300)
    ingress.initial_shift = 3
    await ingress.start()
    await ingress.run_frames(300)
    await ingress.stop_fe_and_drain()
    summary = ingress.check()
    log_summary(dut, summary)
    assert summary["consumed"] > 250
    assert summary["gaps"] == 0 and summary["drops"] == 0
    assert summary["underflows"] == 1, "underflow before the drain at the nominal rate"
    assert len(summary["primes"]) == 1
    steady = summary["latency"][:-FIFO_DEPTH]
    assert max(steady) - min(steady) <= CORE_PERIOD_PS, "latency moved at the nominal rate"


@cocotb.test()
async def gaps(dut):
    """fe_valid low at random and in bursts: blank entries are counted and leave the DC state alone."""
    cocotb.start_soon(watchdog(dut.clk, 40_000))
    ingress = Ingress(dut, fe_period(dut), gap_chance=0.2)
    random_shift_plan(ingress, 300)
    ingress.initial_shift = 2
    await ingress.start()
    await ingress.run_frames(300)
    await ingress.stop_fe_and_drain()
    summary = ingress.check()
    log_summary(dut, summary)
    assert summary["gaps"] > 30
    final = summary["final"][-1]
    assert final.gaps == summary["gaps"], f"gap_count {final.gaps}, gap entries consumed {summary['gaps']}"
    assert summary["drops"] == 0
    assert summary["underflows"] == 1, "underflow before the drain at the nominal rate"


@cocotb.test()
async def underflow_slow_clock(dut):
    """fe_clk 7% slow: the FIFO drains, underflows are counted and the reader re-centers at 8."""
    cocotb.start_soon(watchdog(dut.clk, 60_000))
    ingress = Ingress(dut, fe_period(dut, 1.07), gap_chance=0.05)
    random_shift_plan(ingress, 450)
    await ingress.start()
    await ingress.run_frames(450)
    await ingress.stop_fe_and_drain()
    summary = ingress.check()
    log_summary(dut, summary)
    final = summary["final"][-1]
    assert summary["underflows"] >= 3, f"only {summary['underflows']} underflows"
    assert final.underflows == summary["underflows"]
    assert summary["drops"] == 0
    primes = summary["primes"]
    spread = max(primes) - min(primes)
    assert spread <= ingress.fe_period_ps, f"latencies after priming {primes} differ by more than a sample"


@cocotb.test()
async def overflow_fast_clock(dut):
    """fe_clk 7% fast: writes into the full FIFO are dropped and each one is counted once."""
    cocotb.start_soon(watchdog(dut.clk, 60_000))
    ingress = Ingress(dut, fe_period(dut, 0.93), gap_chance=0.05)
    random_shift_plan(ingress, 450)
    await ingress.start()
    await ingress.run_frames(450)
    await ingress.stop_fe_and_drain()
    summary = ingress.check()
    log_summary(dut, summary)
    final = summary["final"][-1]
    assert final.overflows >= 5, f"only {final.overflows} overflows"
    assert final.overflows == summary["drops"]
    assert summary["underflows"] == 1, "underflow before the drain while the sample side runs fast"


@cocotb.test()
async def fe_reset_mid_traffic(dut):
    """An fe reset alone empties the FIFO, the core keeps its frames, index and DC state."""
    cocotb.start_soon(watchdog(dut.clk, 50_000))
    ingress = Ingress(dut, fe_period(dut), gap_chance=0.1)
    random_shift_plan(ingress, 320)
    await ingress.start()
    await ingress.run_frames(150)
    await ingress.fe_reset(random.randrange(2, 6))
    await ingress.run_frames(150)
    await ingress.stop_fe_and_drain()
    summary = ingress.check()
    log_summary(dut, summary)
    assert len(ingress.epochs) == 1, "an fe reset restarted the core frames"
    assert summary["underflows"] >= 2, "no underflow after the fe reset emptied the FIFO"
    assert len(summary["primes"]) >= 2
    primes = summary["primes"]
    assert max(primes) - min(primes) <= ingress.fe_period_ps, f"latencies after priming {primes}"


@cocotb.test()
async def fe_reset_with_overflow(dut):
    """An fe reset while the FIFO overflows: the cleared toggle must not show up as an overflow."""
    cocotb.start_soon(watchdog(dut.clk, 60_000))
    ingress = Ingress(dut, fe_period(dut, 0.93), gap_chance=0.05)
    await ingress.start()
    await ingress.run_frames(200)
    while int(dut.overflow_count.value) % 2 == 0:
        await RisingEdge(dut.overflow_pulse)
    await ingress.fe_reset(random.randrange(2, 6))
    await ingress.run_frames(100)
    await ingress.stop_fe_and_drain()
    summary = ingress.check()
    log_summary(dut, summary)
    assert summary["final"][-1].overflows > 1
    assert summary["underflows"] >= 2


@cocotb.test()
async def core_reset_mid_traffic(dut):
    """A core reset alone restarts frames, index, counters and DC state, and nothing is written meanwhile."""
    cocotb.start_soon(watchdog(dut.clk, 50_000))
    ingress = Ingress(dut, fe_period(dut), gap_chance=0.1)
    ingress.initial_shift = 4
    ingress.shift_plan = {100: (6, 0)}
    await ingress.start()
    await ingress.run_frames(150)
    await ingress.core_reset(random.randrange(20, 200))
    await ingress.run_frames(150)
    await ingress.stop_fe_and_drain()
    summary = ingress.check()
    log_summary(dut, summary)
    assert len(ingress.epochs) == 2
    assert len(ingress.epochs[1].frames) > 100
    assert summary["final"][0].underflows == 0


@cocotb.test()
async def fe_reset_first_entry(dut):
    """After an fe reset the first entry is the sample of the third fe_clk edge, and none is lost."""
    cocotb.start_soon(watchdog(dut.clk, 50_000))
    ingress = Ingress(dut, fe_period(dut))
    await ingress.start()
    await ingress.run_frames(100)
    await ingress.fe_reset(3)
    await ingress.run_frames(60)
    await ingress.stop_fe_and_drain()
    summary = ingress.check()
    released = ingress.fe_resets[0][1]
    after = [e.time for e in ingress.entries if e.time > released]
    first = min(t for t in summary["consumed_times"] if t > released)
    assert first == after[FE_RESET_IGNORED_EDGES], (
        f"first entry after the fe reset is from edge {after.index(first) + 1}, "
        f"want edge {FE_RESET_IGNORED_EDGES + 1}"
    )


def first_blank_frame(fall_frame, fall_cycle, frame_cycles):
    """The first blank frame after an fe reset that falls in the given frame and cycle.

    The entry of frame n is popped in cycle FRAME_CYCLES - POP_LEAD of frame n - 1, and that pop finds
    the FIFO empty if its cycle starts at the second clk edge after the fall or later. The edge that
    ends the cycle of the fall is the first.
    """
    empty_from = fall_frame * frame_cycles + fall_cycle + FE_RESET_EMPTY_EDGE
    frame = fall_frame + 1
    while (frame - 1) * frame_cycles + frame_cycles - POP_LEAD < empty_from:
        frame += 1
    return frame


@cocotb.test()
async def fe_reset_every_cycle(dut):
    """An fe reset falling in each cycle of a frame: the stated first blank frame and one underflow."""
    cocotb.start_soon(watchdog(dut.clk, 120_000))
    ingress = Ingress(dut, fe_period(dut))
    await ingress.start()
    fc = ingress.frame_cycles
    falls = []
    for fall_cycle in range(fc):
        await ingress.run_frames(14)
        while not int(dut.primed.value):
            await ingress.run_frames(1)
        await ingress.run_frames(2)
        # Fall in the middle of the chosen cycle, clear of both clk edges
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.frame_cycle.value) == fall_cycle:
                break
        fall_frame = int(dut.frame_index.value)
        await Timer(1, unit="ps")
        asserted = ingress.now()
        dut.fe_rst_n.value = 0
        await ClockCycles(dut.fe_clk, random.randrange(2, 5))
        await ingress.release_fe()
        ingress.fe_resets.append((asserted, ingress.now()))
        falls.append((fall_cycle, fall_frame))
    await ingress.run_frames(20)
    await ingress.stop_fe_and_drain()
    summary = ingress.check()
    log_summary(dut, summary)

    assert len(ingress.epochs) == 1, "an fe reset restarted the core frames"
    frames = ingress.epochs[0].frames
    errors = []
    for number, (fall_cycle, fall_frame) in enumerate(falls):
        expected = first_blank_frame(fall_frame, fall_cycle, fc)
        following = falls[number + 1][1] if number + 1 < len(falls) else fall_frame + 20
        seen = next((f.index for f in frames[fall_frame + 1 : following] if f.blank), None)
        steps = [f.index for f in frames[fall_frame + 1 : following + 1]
                 if f.underflows != frames[f.index - 1].underflows]
        if seen != expected or steps != [expected]:
            errors.append(
                f"fall in cycle {fall_cycle} of frame {fall_frame}: first blank frame {seen}, "
                f"want {expected}; underflows counted in frames {steps}"
            )
    assert not errors, "\n".join(errors)
    # One underflow for each reset and one for the drain at the end
    assert summary["underflows"] == fc + 1, f"{summary['underflows']} underflows for {fc} fe resets"


# Blanking, ingress window and events, against the model package


def feature_model(thresholds=(0,) * NUM_STREAMS, holds=(0,) * NUM_STREAMS):
    return ingress.IngressCore(dc_shift=0, thresholds=thresholds, holds=holds, window=0)


async def finish_features(bench, model):
    await bench.drain_events()
    bench.replay(model)
    bench.check_model(model)
    for message in bench.errors[:20]:
        bench.dut._log.error(message)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


def periodic_gaps(plan, period, length, phase=0):
    for number in range(phase, len(plan), period):
        for offset in range(length):
            if number + offset < len(plan):
                plan[number + offset] = (0, 0)
    return plan


def force_bits(plan, ones=0, zeros=0):
    return [(valid, (word | ones) & ~zeros & 0xFFFFFFFF) if valid else (valid, word)
            for valid, word in plan]


async def run_frames(dut, frames):
    await ClockCycles(dut.clk, frames * frame_cycles(dut))


@cocotb.test()
async def hist_windows(dut):
    """Histograms over several windows with gap bursts, one window ending inside a gap, and the
    event port held back at random."""
    window = 100
    plan = periodic_gaps(random_plan(1700), period=130, length=40, phase=60)
    bench = FeatureBench(dut, plan, 60_000)
    bench.event_ready_chance = 0.4
    await bench.start()
    await run_frames(dut, 30)
    await bench.restart_window(window)
    await run_frames(dut, 12 * window + 20)
    model = feature_model()
    await finish_features(bench, model)

    frames = {f.index: f for segment in bench.segments for f in segment.frames}
    ends_in_gap = [w.end_index for w in model.windows if frames[w.end_index].gap]
    assert len(model.windows) >= 10, f"only {len(model.windows)} windows"
    assert ends_in_gap, "no window ended inside a gap"
    dut._log.info(f"{len(model.windows)} windows, ending in a gap at frames {ends_in_gap}")


@cocotb.test()
@cocotb.parametrize(shape=[(1, 0), (5, 3), (20, 8)])
async def blank_pulse_train(dut, shape):
    """Pulses of the signal generator at several widths and rates through blanking with holds,
    one pulse across a gap, with windows running so that blanked samples stay out of them."""
    width, hold = shape
    total = 2600
    rate = 12 / total * scenario.SAMPLE_RATE
    model_signal, _ = scenario.build(seconds=total / scenario.SAMPLE_RATE, short=True,
                                     pulse_rate=rate, pulse_samples=width, pulse_bands=(1,),
                                     seed=random.getrandbits(16))
    iq, valid = scenario.generate(model_signal, total)
    words = ingress.pack_streams(iq)
    plan = [(int(v), int(w)) for v, w in zip(valid, words)]
    windows = model_signal.pulse_windows(total)
    assert len(windows) >= 3, f"the generator made only {len(windows)} pulses"
    crossing = next((start for start, _ in windows if 100 < start < total - 200), None)
    assert crossing is not None, "no pulse to put a gap across"
    for number in range(crossing + max(width // 2, 1), crossing + max(width // 2, 1) + 4):
        plan[number] = (0, 0)
    thresholds = (50, 80, 0, 80)
    holds = (hold, hold, hold, hold)

    bench = FeatureBench(dut, plan, 80_000)
    bench.event_ready_chance = 0.7
    await bench.start(thresholds, holds)
    await run_frames(dut, 25)
    await bench.restart_window(128)
    await run_frames(dut, total - 100)
    model = feature_model(thresholds, holds)
    await finish_features(bench, model)
    assert sum(model.blank_counts[1::2]) >= len(windows), (
        f"blank counts {model.blank_counts} for {len(windows)} pulses")
    dut._log.info(f"{len(windows)} pulses of {width} samples, hold {hold}: blank counts "
                  f"{model.blank_counts}, {bench.blanked_frames} frames blanked")


@cocotb.test()
async def blank_at_start(dut):
    """A pulse on streams 0 and 2 in the very first samples after reset."""
    plan = random_plan(900)
    pulse = ingress.pack_word([[7, -8], [0, 0], [-8, 7], [0, 0]])
    for number in range(12):
        plan[number] = (1, (plan[number][1] & 0xFF00FF00) | pulse)
    thresholds = (64, 64, 64, 64)
    holds = (5, 5, 5, 5)
    bench = FeatureBench(dut, plan, 30_000)
    await bench.start(thresholds, holds)
    await run_frames(dut, 200)
    model = feature_model(thresholds, holds)
    await finish_features(bench, model)
    assert model.blank_counts[0] >= 10 and model.blank_counts[2] >= 10, (
        f"blank counts {model.blank_counts}")


@cocotb.test()
async def stuck_bits(dut):
    """Stuck bits on I and on Q of several streams, a bit that changes once per window, and two
    single-sample flips at the last frame of one window and the first frame of the next."""
    window = 100
    stuck_one = 1 << ingress.fe_bit(0, 0, 1)
    stuck_zero = (1 << ingress.fe_bit(2, 1, 3)) | (1 << ingress.fe_bit(3, 0, 0))
    edge_low = 1 << ingress.fe_bit(3, 1, 0)
    edge_high = 1 << ingress.fe_bit(2, 0, 2)
    slow_bit = 1 << ingress.fe_bit(1, 1, 2)
    plan = force_bits(random_plan(1500), ones=stuck_one | edge_high, zeros=stuck_zero | edge_low)
    plan = [(v, (w & ~slow_bit) | (slow_bit if (n // window) & 1 else 0)) for n, (v, w) in
            enumerate(plan)]
    bench = FeatureBench(dut, plan, 60_000)
    await bench.start()
    await run_frames(dut, 30)
    first = await bench.restart_window(window)
    offset = bench.frame_offset()
    assert offset is not None, "no frame to align the flips with"
    last_of_third = first + 3 * window
    for frame, bit, high in ((last_of_third, edge_low, True), (last_of_third + 1, edge_high, False)):
        number = frame + offset
        valid, word = bench.sample(number)
        bench.overrides[number] = (1, (word | bit) if high else (word & ~bit))
    await run_frames(dut, 6 * window + 20)
    model = feature_model()
    await finish_features(bench, model)

    by_end = {w.end_index: w for w in model.windows}
    third, fourth = by_end[last_of_third], by_end[last_of_third + window]
    assert not third.stuck & edge_low and third.stuck & edge_high, "flip at the last frame missed"
    assert fourth.stuck & edge_low and not fourth.stuck & edge_high, "flip at the first frame missed"
    assert fourth.newly_stuck & edge_low, "re-stuck bit not reported as new"
    assert all(w.stuck & (stuck_one | stuck_zero) == stuck_one | stuck_zero for w in model.windows)
    assert not all(w.stuck & slow_bit for w in model.windows), "the slow bit never toggled"


@cocotb.test()
async def window_restart_at_end(dut):
    """A restart in the first cycles of a window's last frame abandons that window unpublished."""
    window = 50
    bench = FeatureBench(dut, random_plan(900), 40_000)
    await bench.start()
    await run_frames(dut, 30)
    first = await bench.restart_window(window)
    collide = await bench.restart_window(window, cycle=0, at_index=first + 3 * window)
    assert collide == first + 3 * window, f"restart landed in frame {collide}"
    await run_frames(dut, 3 * window + 10)
    model = feature_model()
    await finish_features(bench, model)
    ends = [w.end_index for w in bench.windows]
    assert collide not in ends, "the abandoned window was published"
    assert collide + window in ends, f"the next window did not end {window} frames later: {ends}"


@cocotb.test()
async def fe_reset_mid_window(dut):
    """An fe reset in the middle of a window: the window runs on over the blank frames and the
    ingress state is kept."""
    window = 200
    thresholds = (60, 60, 60, 60)
    holds = (6, 6, 6, 6)
    bench = FeatureBench(dut, random_plan(1400, gap_chance=0.01), 70_000)
    await bench.start(thresholds, holds)
    await run_frames(dut, 30)
    await bench.restart_window(window)
    await run_frames(dut, window + window // 2)
    await bench.fe_reset(5)
    await run_frames(dut, 3 * window)
    model = feature_model(thresholds, holds)
    await finish_features(bench, model)
    assert len(bench.segments) >= 2, "the fe reset made no underflow"


@cocotb.test()
async def core_reset_mid_window(dut):
    """A core reset in the middle of a window clears every ingress status, and windows start
    again only after a new restart."""
    window = 150
    thresholds = (60, 60, 60, 60)
    holds = (4, 4, 4, 4)
    bench = FeatureBench(dut, random_plan(1200, gap_chance=0.01), 60_000)
    await bench.start(thresholds, holds)
    await run_frames(dut, 30)
    await bench.restart_window(window)
    await run_frames(dut, window + window // 2)
    dut.window_length.value = 0
    await bench.core_reset(5)
    await RisingEdge(dut.clk)
    await ReadOnly()
    cleared = {name: int(getattr(dut, name).value) for name in
               ("window_sequence", "window_valid", "window_end", "stuck_status", "stuck_level",
                "blank_count", "gap_count", "gap_run_count", "blank_run_count", "hist_read_data")}
    await run_frames(dut, 20)
    await bench.restart_window(window)
    await run_frames(dut, 2 * window + 10)
    model = feature_model(thresholds, holds)
    await finish_features(bench, model)
    assert all(value == 0 for value in cleared.values()), f"after core reset: {cleared}"


@cocotb.test()
async def window_restart_late_in_frame(dut):
    """Restarts whose pulse falls in the last two cycles of a frame, the second in the cycle that
    loads the next frame: that next frame is the first of the new window."""
    window = 20
    bench = FeatureBench(dut, random_plan(900), 40_000)
    await bench.start()
    await run_frames(dut, 30)
    cycles = frame_cycles(dut)
    first = await bench.restart_window(window, cycle=cycles - 3)
    await run_frames(dut, 2 * window + 5)
    second = await bench.restart_window(window, cycle=cycles - 2)
    await run_frames(dut, 2 * window + 5)
    model = feature_model()
    await finish_features(bench, model)
    ends = [w.end_index for w in bench.windows]
    assert first + window in ends and second + window in ends, (
        f"restarts in frames {first} and {second}, windows ended at {ends}")


# Run counters with the event port held back

PULSE_SAMPLE = (7, -8)
PULSE_THRESHOLD = 64
BURST_LENGTH = 120
BURST_MARGIN = 20


def quiet_word(rng):
    """A port word whose four samples stay well below the pulse threshold."""
    return ingress.pack_word([[rng.randrange(-3, 4), rng.randrange(-3, 4)] for _ in range(NUM_STREAMS)])


def pulse_word(word, streams):
    values = ingress.unpack_word(word)
    for stream in streams:
        values[stream] = PULSE_SAMPLE
    return ingress.pack_word(values)


def burst_plan(count, bursts, rng):
    """Quiet samples with runs of gaps and of pulses. Each burst (first sample, stream) alternates gap
    runs of 1 to 3 samples with pulse runs of 1 or 2 samples on its stream, 10 samples apart. Returns
    the plan and the runs it holds: gap runs and pulse runs per stream."""
    plan = [(1, quiet_word(rng)) for _ in range(count)]
    gap_runs = 0
    pulse_runs = [0] * NUM_STREAMS
    for first, stream in bursts:
        for step in range(BURST_LENGTH // 10):
            start = first + 10 * step
            if step % 2 == 0:
                for number in range(start, start + 1 + step % 3):
                    plan[number] = (0, 0)
                gap_runs += 1
            else:
                for number in range(start, start + 1 + (step // 2) % 2):
                    plan[number] = (1, pulse_word(plan[number][1], (stream,)))
                pulse_runs[stream] += 1
    return plan, gap_runs, pulse_runs


async def hold_ready(bench, spans):
    """Holds the event port not ready over the frame spans, and ready in every other frame."""
    dut = bench.dut
    while True:
        await RisingEdge(dut.frame_start)
        await ReadOnly()
        index = int(dut.frame_index.value)
        bench.event_ready_chance = 0.0 if any(first <= index <= last for first, last in spans) else 1.0


@cocotb.test()
async def run_counts_merged(dut):
    """Bursts of short gaps and pulses while the event port is held not ready, so their events merge:
    GAP_RUN_COUNT and BLANK_RUN_COUNT equal the runs of the stimulus and the model, and the events
    taken plus the merges the model predicts equal the counts."""
    rng = random.Random(cocotb.RANDOM_SEED)
    # Each hold has pulses on one stream only, so the result does not depend on whether the four
    # streams' pulse events wait in one holding register or in four
    bursts = [(400, 0), (700, 2), (1000, 1), (1300, 3)]
    # The plan outlasts the run, as the bench presents loud random words after its end
    plan, gap_runs, pulse_runs = burst_plan(2400, bursts, rng)

    # With the port ready: a pulse starting on all four streams in one frame, and a lone gap
    plan[580] = (1, pulse_word(plan[580][1], range(NUM_STREAMS)))
    pulse_runs = [runs + 1 for runs in pulse_runs]
    plan[880:882] = [(0, 0), (0, 0)]
    gap_runs += 1

    thresholds = (PULSE_THRESHOLD,) * NUM_STREAMS
    holds = (0,) * NUM_STREAMS
    bench = FeatureBench(dut, plan, 60_000)
    await bench.start(thresholds, holds)
    spans = []
    cocotb.start_soon(hold_ready(bench, spans))
    await run_frames(dut, 300)
    offset = bench.frame_offset()
    assert offset is not None, "no unique frame to place the holds with"
    spans += [(first - BURST_MARGIN - offset, first + BURST_LENGTH + BURST_MARGIN - offset)
              for first, _ in bursts]
    await run_frames(dut, 1500)

    await bench.drain_events()
    model = feature_model(thresholds, holds)
    bench.replay(model)
    taken, merges = ingress.merge_held(bench.model_events, spans)
    bench.model_events = taken
    bench.check_model(model)

    seen = {"gap": int(dut.gap_run_count.value), "blank": int(dut.blank_run_count.value)}
    stimulus = {"gap": gap_runs, "blank": sum(pulse_runs)}
    modelled = {"gap": model.gap_run_count, "blank": model.blank_run_count}
    events = {"gap": sum(1 for kind, *_ in bench.events if kind == ingress.EV_FE_GAP),
              "blank": sum(1 for kind, *_ in bench.events if kind == ingress.EV_FE_BLANK)}
    merged = {"gap": merges[ingress.EV_FE_GAP], "blank": merges[ingress.EV_FE_BLANK]}
    if seen != stimulus or seen != modelled:
        bench.fail(f"run counts (gap, blank) {seen}, stimulus {stimulus}, model {modelled}")
    for name in seen:
        if events[name] + merged[name] != seen[name]:
            bench.fail(f"{name} runs: {events[name]} events taken and {merged[name]} merges, count {seen[name]}")
        if not merged[name]:
            bench.fail(f"the model merges no {name} event, so the holds show nothing")
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    dut._log.info(f"runs {seen}, events taken {events}, merges {merged}, holds over frames {spans}")


# Window events with the event port held back


def window_sequences(events):
    mask = (1 << ingress.SEQUENCE_BITS) - 1
    return [detail & mask for kind, detail, _ in events if kind == ingress.EV_FE_WINDOW]


@cocotb.test()
async def window_events_held_back(dut):
    """Windows that end while the event port is held not ready: windows of 10 frames under a hold of
    40 frames, then windows of 64 frames under a hold over four of them, with one bit held at one
    level in every other window. The FE_WINDOW events taken are those of the model's merge, each
    SEQUENCE step is one plus the windows merged in between, and the window status, the stuck
    registers and the FE_STUCK pulses follow every window."""
    bit = 1 << ingress.fe_bit(1, 1, 2)
    bench = FeatureBench(dut, random_plan(1200), 60_000)
    await bench.start()
    spans = []
    cocotb.start_soon(hold_ready(bench, spans))
    await run_frames(dut, 30)

    # Short windows
    short = 10
    first = await bench.restart_window(short)
    spans.append((first + 15, first + 54))
    await run_frames(dut, 75)

    # Windows long enough for the stuck check
    long = ingress.STUCK_MIN_ENTRIES
    first = await bench.restart_window(long)
    offset = bench.frame_offset()
    assert offset is not None, "no unique frame to place the stuck bit with"
    for number, level in ((3, bit), (5, 0), (7, bit)):
        for frame in range(first + (number - 1) * long + 1, first + number * long + 1):
            valid, word = bench.sample(frame + offset)
            bench.overrides[frame + offset] = (valid, (word & ~bit) | level)
    spans.append((first + long + long // 2, first + 5 * long + long // 2))
    await run_frames(dut, 8 * long + 10)
    await bench.restart_window(0)
    await run_frames(dut, 20)

    await bench.drain_events()
    model = feature_model()
    bench.replay(model)
    taken, merges = ingress.merge_held(bench.model_events, spans)
    bench.model_events = taken
    bench.check_model(model)

    # Events in the order taken, and the merged windows as SEQUENCE steps
    mask = (1 << ingress.SEQUENCE_BITS) - 1
    seen = window_sequences(bench.events)
    expected = window_sequences(taken)
    windows = [window.sequence & mask for window in bench.model_windows]
    merged = [sequence for sequence in windows if sequence not in expected]
    seen_steps = [(later - earlier) & mask for earlier, later in zip(seen, seen[1:])]
    expected_steps = [1 + sum(1 for sequence in merged if earlier < sequence < later)
                      for earlier, later in zip(expected, expected[1:])]
    if seen != expected:
        bench.fail(f"FE_WINDOW events with SEQUENCE {seen}, model {expected}")
    if seen_steps != expected_steps:
        bench.fail(f"SEQUENCE steps {seen_steps}, model {expected_steps}")
    if len(bench.windows) != len(seen) + merges[ingress.EV_FE_WINDOW]:
        bench.fail(f"{len(bench.windows)} windows published, {len(seen)} events taken and "
                   f"{merges[ingress.EV_FE_WINDOW]} merges")

    # The stimulus must make the merges it is meant to
    for first_frame, last_frame in spans:
        if not any(first_frame <= window.end_index <= last_frame and window.sequence & mask in merged
                   for window in bench.model_windows):
            bench.fail(f"the model merges no window over frames {first_frame} to {last_frame}")
    stuck_merged = [window.sequence for window in bench.model_windows
                    if window.newly_stuck and window.sequence & mask in merged]
    stuck_taken = [detail & mask for kind, detail, _ in taken
                   if kind == ingress.EV_FE_WINDOW and detail & ingress.WINDOW_NEW_STUCK]
    if not stuck_merged or not stuck_taken:
        bench.fail(f"newly stuck windows merged {stuck_merged} and with an event {stuck_taken}, "
                   f"want some of each")
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
    dut._log.info(f"{len(windows)} windows, events of {seen}, merged {merged}, newly stuck "
                  f"without an event {stuck_merged} and with one {stuck_taken}, holds over {spans}")

"""Firmware set-up, the chain port log and the chain model run for the top-level chain tests."""

import json
import math
import os
import subprocess
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiRamWrite, AxiWriteBus

from bk_model import chain, ingress, lane, records
from bk_model.regs import Header
from bk_model.signal import GOLD_PAIRS
from tbutil import start_from_random_state

REPO = Path(__file__).resolve().parents[3]
CORE_PS = 2000
SAMPLE_RATE = 20.46e6
RAM_SIZE = 1 << 24
INDEX_MASK = (1 << 48) - 1
REGS = Header()


def reg(name, *args):
    return REGS.value(f"BK_{name}", *args)


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


async def cycle_watchdog(cycles, what):
    """Fails the test after `cycles` core cycles; the core clock has a fixed period, so time counts cycles."""
    await Timer(cycles * CORE_PS, unit="ps")
    raise AssertionError(f"watchdog: {what} still running after {cycles} core cycles")


# Loop coefficients as software computes them

@dataclass
class LoopPlan:
    integration: float
    pll: float
    fll: float
    dll: float
    rel: float
    spacing: float
    chip_rate: float
    carrier: float
    a3: float = 1.1
    b3: float = 2.4
    a2: float = 1.414


def round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def pack_gain(gain):
    """The largest exponent from -8 to 63 whose rounded mantissa still fits 16 signed bits."""
    if gain == 0:
        return 0
    for exponent in range(63, -9, -1):
        mantissa = round_away(gain * 2.0 ** (16 + exponent))
        if -32768 <= mantissa <= 32767:
            return ((exponent & 0x7F) << 16) | (mantissa & 0xFFFF)
    raise ValueError(f"gain {gain} has no coefficient word")


def coefficient_words(plan, with_fll=True):
    """The ten words of a set from the loop bandwidths, by the formulas of the loop document."""
    t = plan.integration
    unit = 2.0 ** 32 / SAMPLE_RATE
    w0 = plan.pll / 0.7845
    w0f = plan.fll / 0.53
    w0d = plan.dll / 0.53
    w0r = plan.rel / 0.53
    g = 2.0 / (2.0 - plan.spacing)
    gains = [
        plan.b3 * w0 * unit / 2 ** 16,
        plan.a3 * w0 ** 2 * t * unit / 2 ** 16,
        w0 ** 3 * t ** 2 * unit / 2 ** 16,
        plan.a2 * w0f * unit / 2 ** 16 if with_fll else 0.0,
        w0f ** 2 * t * unit / 2 ** 16 if with_fll else 0.0,
        plan.a2 * w0d * unit / (2 ** 14 * g),
        w0d ** 2 * t * unit / (2 ** 14 * g),
        plan.chip_rate / plan.carrier,
        plan.a2 * w0r * unit / 2 ** 16,
        w0r ** 2 * t * unit / 2 ** 16,
    ]
    return [pack_gain(gain) for gain in gains] + [0] * 6


# Lock and integrity thresholds as software packs them

@dataclass
class ThresholdPlan:
    pli_lock: int = 13107
    pli_drop: int = 6554
    pli_shift: int = 4
    mag_shift: int = 5
    dev_shift: int = 5
    cn0_dumps: int = 100
    power_drop: int = 512
    power_ok: int = 256
    freq_lock: int = 1311
    freq_dumps: int = 20
    bit_periods: int = 20
    bit_edges: int = 8
    sec_errors: int = 1
    innov: int = 16384
    relock: int = 3277
    recover_dumps: int = 5
    loss_dumps: int = 100
    lock_dumps: int = 5
    pull_in_dumps: int = 0
    band_tol: int = 16384

    def words(self):
        words = [0] * 16
        words[0] = (self.pli_lock & 0xFFFF) | (self.pli_drop & 0xFFFF) << 16
        words[1] = self.pli_shift | self.mag_shift << 4 | self.dev_shift << 8 | self.cn0_dumps << 16
        words[2] = self.power_drop | self.power_ok << 16
        words[3] = self.freq_lock | self.freq_dumps << 16
        words[4] = self.bit_periods | self.bit_edges << 8 | self.sec_errors << 16
        words[5] = self.innov | self.relock << 16
        words[6] = self.recover_dumps | self.loss_dumps << 8 | self.lock_dumps << 16
        words[7] = self.pull_in_dumps
        words[8] = self.band_tol
        return words


def short_code_thresholds(dump_snr):
    """Thresholds for one-period dumps of a short code at a coherent SNR per dump of dump_snr.

    The frequency test differences two prompt angles, so its noise is sqrt(2) times the phase
    noise of one prompt; we allow four of those deviations. The power tests take the default
    words, a drop at 5.35 mean deviations below the mean magnitude and good within 2.95.
    """
    phase_sigma = 1.0 / (2 * math.pi * math.sqrt(2 * dump_snr))
    freq_lock = min(int(4 * math.sqrt(2) * phase_sigma * 2 ** 16), 0xFFFF)
    return ThresholdPlan(power_drop=620, power_ok=400, freq_lock=freq_lock)


# Slot configs as staging words

def config_words(config):
    mode = (config.role << reg("MODE_ROLE_SHIFT")) \
        | (reg("MODE_ANTENNA") if config.antenna else 0) | (reg("MODE_BAND") if config.band else 0) \
        | (reg("MODE_CODE_SRC_GOLD") if config.code_src else 0) \
        | (config.code_index << reg("MODE_CODE_INDEX_SHIFT")) \
        | (config.code_length << reg("MODE_CODE_LENGTH_SHIFT"))
    lfsr = (config.lfsr1_init << reg("LFSR_INIT1_SHIFT")) | (config.lfsr2_init << reg("LFSR_INIT2_SHIFT"))
    track = (reg("TRACK_BOC") if config.boc else 0) | (reg("TRACK_SEC_ENABLE") if config.sec_enable else 0) \
        | (config.sec_index << reg("TRACK_SEC_INDEX_SHIFT")) | (config.periods << reg("TRACK_PERIODS_SHIFT")) \
        | (config.spacing << reg("TRACK_SPACING_SHIFT"))
    loop_word = (config.pull_in_set << reg("LOOP_PULL_IN_SHIFT")) | (config.track_set << reg("LOOP_TRACK_SHIFT"))
    return [mode, lfsr, track, loop_word, config.carr_freq & 0xFFFF_FFFF, config.code_rate & 0xFFFF_FFFF,
            config.rel_freq & 0xFFFF_FFFF]


def hz_word(hz):
    return int(round(hz / SAMPLE_RATE * 2 ** 32))


# Scenarios

class Scenario:
    """A scenario written by the model's command line, with its streams and truth."""

    def __init__(self, folder):
        self.folder = Path(folder)
        self.meta = json.loads((self.folder / "scenario.json").read_text())
        streams = np.load(self.folder / "streams.npz")
        self.iq = streams["iq"]
        self.valid = streams["valid"]
        self.words = ingress.pack_streams(self.iq)
        truth = np.load(self.folder / "truth.npz")
        self.truth = {name: truth[name] for name in truth.files}
        self.period = int(self.meta["truth_step"])

    @classmethod
    def make(cls, folder, **options):
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        command = [sys.executable, "-m", "bk_model", "scenario", "--out", str(folder)]
        for name, value in options.items():
            flag = "--" + name.replace("_", "-")
            if value is True:
                command.append(flag)
            elif value is not False and value is not None:
                command += [flag, str(value)]
        environment = dict(os.environ, PYTHONPATH=str(REPO / "dv"))
        subprocess.run(command, cwd=REPO, env=environment, check=True, capture_output=True)
        return cls(folder)

    def code(self, band, satellite=0):
        return self.meta["satellites"][satellite]["codes"][band]

    def chips(self, band, satellite=0):
        from bk_model.signal import CodeSpec
        return CodeSpec(**self.code(band, satellite)).chips()

    def truth_at(self, name, sample, *where):
        rows = self.truth["sample"]
        values = self.truth[name][(slice(None), *where)]
        return float(np.interp(sample, rows, values))

    def code_epoch_after(self, sample, antenna, band, satellite=0):
        """First sample at or after `sample` nearest to where the received code passes chip 0."""
        rows = self.truth["sample"]
        phases = self.truth["code_phase"][:, satellite, antenna, band]
        length = self.code(band, satellite)["length"]
        row = int(np.searchsorted(rows, sample))
        rate = (length + ((phases[row + 1] - phases[row] + length / 2) % length - length / 2)) \
            / (rows[row + 1] - rows[row])
        start = rows[row] + (length - phases[row]) / rate
        while start < sample:
            start += length / rate
        return int(round(start)), rate

    def relative_phase(self, samples, band, satellite=0):
        return np.interp(samples, self.truth["sample"], self.truth["relative_phase"][:, satellite, band])

    def blockage(self):
        impairments = self.meta["impairments"]
        start = int(round(impairments["blockage_start"] * SAMPLE_RATE))
        return start, start + int(round(impairments["blockage_length"] * SAMPLE_RATE))


# Chain port log of the harness

@dataclass
class ChainLog:
    frames: dict = field(default_factory=dict)
    discontinuities: list = field(default_factory=list)
    commits: list = field(default_factory=list)
    restarts: list = field(default_factory=list)
    dumps: list = field(default_factory=list)
    updates: list = field(default_factory=list)
    line_count: int = 0

    DUMP_FIELDS = ("cycle", "slot", "role", "generation", "restarted", "slave_restarted", "index", "periods",
                   "samples", "degraded", "early_i", "early_q", "prompt_i", "prompt_q", "late_i", "late_q",
                   "slave_i", "slave_q", "carr_freq", "code_rate", "rel_freq", "sec_count", "sec_sync", "full_periods")
    UPDATE_FIELDS = ("cycle", "frame_index", "slot", "generation", "apply_index", "carr_freq", "code_rate",
                     "rel_freq", "rel_phase_step", "epoch_adjust", "sec_adjust", "sec_sync", "full_periods")
    SIGNED = {"early_i", "early_q", "prompt_i", "prompt_q", "late_i", "late_q", "slave_i", "slave_q",
              "carr_freq", "rel_freq", "rel_phase_step"}

    @classmethod
    def read(cls, path, skip_lines=0):
        """The log from line skip_lines on, so a test can start afresh after a core reset."""
        log = cls()
        lines = Path(path).read_text().splitlines()
        log.line_count = len(lines)
        for number, line in enumerate(lines[skip_lines:], skip_lines + 1):
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            try:
                if kind == "S":
                    log.frames[int(parts[1])] = (int(parts[2]), int(parts[3], 16))
                elif kind == "F":
                    log.discontinuities.append((int(parts[1]), int(parts[2])))
                elif kind == "C":
                    log.commits.append(dict(zip(("cycle", "slot", "pair", "start", "apply_index"),
                                                map(int, parts[1:6]))))
                elif kind == "R":
                    log.restarts.append(dict(zip(("cycle", "slot", "apply_index", "carr_freq", "code_rate"),
                                                 map(int, parts[1:6]))))
                elif kind == "D":
                    log.dumps.append(cls._typed(cls.DUMP_FIELDS, parts[1:]))
                elif kind == "U":
                    log.updates.append(cls._typed(cls.UPDATE_FIELDS, parts[1:]))
                else:
                    raise ValueError(f"unknown line kind {kind!r}")
            except (ValueError, IndexError) as error:
                raise AssertionError(f"{path}:{number}: unreadable log line {line!r}: {error}") from None
        return log

    @classmethod
    def _typed(cls, names, texts):
        if len(texts) != len(names):
            raise ValueError(f"{len(texts)} values for {len(names)} fields")
        values = {}
        for name, text in zip(names, texts):
            value = int(text)
            if name in cls.SIGNED:
                value = wrap_signed(value, 32)
            values[name] = value
        return values

    def frame_cycle(self, index, frame_cycles):
        """Cycle in which the frame of `index` starts, from the last discontinuity at or before it."""
        base = None
        for cycle, first in self.discontinuities:
            if first <= index:
                base = (cycle, first)
        if base is None:
            raise AssertionError(f"no frame start logged at or before sample {index}")
        return base[0] + (index - base[1]) * frame_cycles


# Memory with error responses and a burst log

class RingMemory(AxiRamWrite):
    """cocotbext-axi RAM that answers SLVERR for chosen records and keeps every burst's address beat."""

    def __init__(self, bus, clock, reset, **kwargs):
        super().__init__(bus, clock, reset, reset_active_level=False, size=RAM_SIZE, **kwargs)
        self.failing = {}
        self.bursts = []
        receive = self.aw_channel.recv

        async def logged_receive():
            beat = await receive()
            self.bursts.append({name: int(getattr(beat, name)) for name in
                                ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot")})
            return beat

        self.aw_channel.recv = logged_receive

    def fail_record(self, address):
        """The next burst to this 64-byte record gets SLVERR and writes nothing."""
        self.failing[address & ~63] = 8

    async def _write(self, address, data):
        record = address & ~63
        if record in self.failing:
            self.failing[record] -= len(data) // 8 or 1
            if self.failing[record] <= 0:
                del self.failing[record]
            raise OSError(f"planned error response for record 0x{record:x}")
        await super()._write(address, data)


# Firmware actions, mirrored for the model

@dataclass
class Commit:
    slot: int
    pair: int
    start: int
    apply_index: int
    first: lane.SlotConfig
    second: lane.SlotConfig


def memory_code_words(code, chips):
    """Code memory words of one code by address, a 1 bit for a -1 chip."""
    bits = (np.asarray(chips) < 0).astype(np.int64)
    words = {}
    for offset in range(0, len(bits), 32):
        word = 0
        for position, bit in enumerate(bits[offset:offset + 32]):
            word |= int(bit) << position
        words[code * reg("CODE_WORDS_PER_CODE") + offset // 32] = word
    return words


class Firmware:
    """Register writes as a driver makes them, with a note of each one the chain model needs."""

    def __init__(self, axil):
        self.axil = axil
        self.taps = {}
        self.secs = {}
        self.code_words = {}
        self.coefs = {}
        self.thresholds = [0] * 16
        self.commits = []
        self.epoch = None

    async def write(self, name, value, *args):
        await self.axil.write_dword(reg(name, *args), value & 0xFFFF_FFFF)

    async def read(self, name, *args):
        return await self.axil.read_dword(reg(name, *args))

    async def load_memory_code(self, lane_number, code, chips):
        for address, word in memory_code_words(code, chips).items():
            await self.axil.write_dword(reg("CODE_WORD", lane_number, address), word)
            self.code_words[(lane_number, address)] = word

    async def load_tap(self, entry, length, taps1, taps2, reset_count=0):
        await self.write("TAP_TAPS1", taps1, entry)
        await self.write("TAP_TAPS2", taps2, entry)
        await self.write("TAP_LENGTH", length, entry)
        await self.write("TAP_RESET_COUNT", reset_count, entry)
        self.taps[entry] = (length, taps1, taps2, reset_count)

    async def load_coefficients(self, number, words):
        for word, value in enumerate(words):
            await self.write("COEF", value, number, word)
        self.coefs[number] = list(words)

    async def load_thresholds(self, words):
        for index, value in enumerate(words):
            await self.write("THRESHOLD", value, index)
        self.thresholds = list(words)

    async def commit(self, slot, first, second=None, start=True, apply_index=0):
        pair = second is not None
        for word, value in enumerate(config_words(first)):
            await self.write("CFG_FIRST", value, word)
        if pair:
            for word, value in enumerate(config_words(second)):
                await self.write("CFG_SECOND", value, word)
        await self.write("APPLY_INDEX_LO", apply_index & 0xFFFF_FFFF)
        await self.write("APPLY_INDEX_HI", (apply_index >> 32) & 0xFFFF)
        command = slot | (reg("COMMIT_PAIR") if pair else 0) | (reg("COMMIT_START") if start else 0)
        response = await self.axil.write(reg("COMMIT"), command.to_bytes(4, "little"))
        if int(response.resp) != 0:
            raise AssertionError(f"commit to slot {slot} refused with response {int(response.resp)}")
        self.commits.append(Commit(slot, int(pair), int(start), apply_index & INDEX_MASK, replace(first),
                                   replace(second) if pair else lane.SlotConfig()))

    async def setup_ring(self, ring, base, size):
        await self.write("RING_CTRL", 0, ring)
        await self.write("RING_BASE_LO", base & 0xFFFF_FFC0, ring)
        await self.write("RING_BASE_HI", (base >> 32) & 0xFF, ring)
        await self.write("RING_SIZE", size, ring)
        await self.write("RING_CTRL", reg("RING_CTRL_ENABLE"), ring)

    async def start_epochs(self, first, period):
        await self.write("EPOCH_NEXT_LO", first & 0xFFFF_FFFF)
        await self.write("EPOCH_NEXT_HI", (first >> 32) & 0xFFFF)
        await self.write("EPOCH_PERIOD", period)
        await self.write("EPOCH_CTRL", reg("EPOCH_CTRL_ENABLE"))
        self.epoch = (first & INDEX_MASK, period)

    async def sample_index(self):
        low = await self.read("SAMPLE_LO")
        high = await self.read("SAMPLE_HI")
        return high << 32 | low

    async def pop_events(self, limit=64):
        found = []
        for _ in range(limit):
            word0 = await self.read("EVENT_WORD0")
            if not word0 & reg("EVENT_VALID"):
                break
            detail = await self.read("EVENT_WORD1")
            low = await self.read("EVENT_WORD2")
            high = await self.read("EVENT_WORD3")
            found.append({"kind": word0 & reg("EVENT_TYPE_MASK"),
                          "slot": (word0 & reg("EVENT_SLOT_MASK")) >> reg("EVENT_SLOT_SHIFT"),
                          "detail": detail & reg("EVENT_DETAIL_MASK"), "index": (high & 0xFFFF) << 32 | low})
            await self.write("EVENT_POP", 0)
        return found


# The bench

class ChainBench:
    """bk_top in the chain harness with clocks, resets, AXI4-Lite, the ring memory and the port log."""

    def __init__(self, dut, bench, slots_per_lane, frame_cycles):
        self.dut = dut
        self.bench = bench
        self.slots_per_lane = slots_per_lane
        self.frame_cycles = frame_cycles
        self.slots = 4 * slots_per_lane
        self.run_dir = Path.cwd()
        self.results = REPO / "build" / bench / "results"
        self.axil = None
        self.ram = None
        self.firmware = None
        self.scenario = None
        self.lag = None

    async def start(self, fe_period_ps=None):
        """fe_period_ps other than the nominal FRAME_CYCLES core periods lets a test run the sample clock off."""
        dut = self.dut
        dut.player_start.value = 0
        dut.log_flush.value = 0
        for name in ("m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_bid", "m_axi_bresp",
                     "s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready", "s_axil_rready"):
            getattr(dut, name).value = 0
        await start_from_random_state(dut, ["clk", "fe_clk"], ["rst_n", "fe_rst_n"])
        Clock(dut.clk, CORE_PS, unit="ps").start(start_high=False)
        await Timer(CORE_PS // 4, unit="ps")
        Clock(dut.fe_clk, fe_period_ps or CORE_PS * self.frame_cycles, unit="ps").start(start_high=False)

        # The AXI4-Lite master has no reset of its own, so it never drives a request of its own
        # accord after a reset; tests keep it idle across resets.
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, None)
        self.ram = RingMemory(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n)
        self.firmware = Firmware(self.axil)
        await Timer(20 * CORE_PS, unit="ps")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.fe_rst_n.value = 1
        for _ in range(8):
            await RisingEdge(dut.clk)
        build = await self.firmware.read("BUILD_CONFIG")
        slots = build & reg("BUILD_SLOTS_MASK")
        frame = (build & reg("BUILD_FRAME_MASK")) >> reg("BUILD_FRAME_SHIFT")
        assert (slots, frame) == (self.slots_per_lane, self.frame_cycles), \
            f"BUILD_CONFIG 0x{build:08x} is not the build of this bench"

    async def wait_samples(self, count):
        await Timer(count * self.frame_cycles * CORE_PS, unit="ps")

    async def wait_until(self, index):
        now = int(self.dut.frame_index.value)
        if index > now:
            await self.wait_samples(index - now)

    def link_stream(self, path):
        target = self.run_dir / "fe_stream.hex"
        if target.exists() or target.is_symlink():
            target.unlink()
        target.symlink_to(Path(path).resolve())

    def write_stream(self, valid, words):
        from bk_model.scenario import write_stream_file
        path = self.run_dir / "fe_stream.hex"
        if path.is_symlink():
            path.unlink()
        write_stream_file(path, valid, words)

    async def play(self):
        await FallingEdge(self.dut.fe_clk)
        self.dut.player_start.value = 1
        await FallingEdge(self.dut.fe_clk)
        self.dut.player_start.value = 0

    async def flush_log(self):
        self.dut.log_flush.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.log_flush.value = 0
        await RisingEdge(self.dut.clk)

    async def read_log(self, skip_lines=0):
        await self.flush_log()
        return ChainLog.read(self.run_dir / "chain.log", skip_lines)

    async def find_lag(self, words, window=64, skip_lines=0):
        """Sample index minus stream line of the frames that u_corr takes, from the first live frames."""
        for _ in range(200):
            log = await self.read_log(skip_lines)
            live = sorted(index for index, (blank, _) in log.frames.items() if not blank)
            if len(live) >= window:
                break
            await self.wait_samples(64)
        else:
            raise AssertionError("no live frames reached u_corr")
        first = live[0]
        observed = np.array([log.frames[first + n][1] for n in range(window)], dtype=np.uint32)
        words = np.asarray(words, dtype=np.uint32)
        for line in np.flatnonzero(words[:len(words) - window] == observed[0]):
            if np.array_equal(words[line:line + window], observed):
                self.lag = first - int(line)
                return self.lag, first
        raise AssertionError(f"the frames from sample {first} on follow no run of the stream file")

    def read_record(self, base, index):
        return records.MeasRecord.from_bytes(self.ram.read(base + records.RECORD_BYTES * index, records.RECORD_BYTES))

    def read_raw_record(self, base, index):
        return records.bytes_to_words(self.ram.read(base + records.RECORD_BYTES * index, records.RECORD_BYTES))

    def write_result(self, name, text):
        self.results.mkdir(parents=True, exist_ok=True)
        (self.results / name).write_text(text)


# Model run from what the bench did

def model_frames(scenario_words, lag, live_from, first, last):
    """(index, blank, word) of the frames the model feeds its lanes, from the stream file alone."""
    for index in range(first, last + 1):
        line = index - lag
        if index < live_from or not 0 <= line < len(scenario_words):
            yield index, True, 0
        else:
            yield index, False, int(scenario_words[line])


def check_frames(log, frames):
    """Every frame that u_corr took must be the one the model feeds its lanes."""
    for index, blank, word in frames:
        seen = log.frames.get(index)
        if seen is None:
            continue
        if bool(seen[0]) != blank or (not blank and seen[1] != word):
            return f"sample {index}: u_corr took blank {seen[0]} word {seen[1]:08x}, model blank {int(blank)} " \
                   f"word {word:08x}"
    return None


def word_streams(word):
    streams = []
    for stream in range(4):
        byte = (word >> (8 * stream)) & 0xFF
        streams.append((wrap_signed(byte >> 4, 4), wrap_signed(byte, 4)))
    return tuple(streams)


def build_model(bench, log, firmware, epochs_until=None):
    """A chain model loaded with the tables and commits that the firmware wrote."""
    model = chain.ChainModel(bench.slots_per_lane, bench.frame_cycles)
    for entry, values in firmware.taps.items():
        model.set_tap(entry, *values)
    for (lane_number, address), word in firmware.code_words.items():
        model.write_code(lane_number, address, word)
    for number, words in firmware.coefs.items():
        model.set_coef(number, words)
    model.set_thresholds(firmware.thresholds)
    if len(log.commits) != len(firmware.commits):
        raise AssertionError(f"{len(firmware.commits)} commits written, {len(log.commits)} taken by u_corr")
    for taken, written in zip(log.commits, firmware.commits):
        if (taken["slot"], taken["pair"], taken["start"], taken["apply_index"]) != \
                (written.slot, written.pair, written.start, written.apply_index):
            raise AssertionError(f"u_corr took commit {taken}, firmware wrote {written}")
        model.commit(taken["cycle"], written.slot, written.pair, written.start, written.apply_index,
                     written.first, written.second)
    if firmware.epoch is not None:
        model.plan_epochs(firmware.epoch[0], firmware.epoch[1], epochs_until)
    return model


def run_model(bench, model, log, frames):
    for index, blank, word in frames:
        model.frame(index, log.frame_cycle(index, bench.frame_cycles), word_streams(word) if not blank else
                    ((0, 0),) * 4, blank)
    return model


# Comparisons

def compare_dumps(log, model, last_index):
    """Dumps that left u_corr against the model's, field by field, up to last_index."""
    seen = [dump for dump in log.dumps if dump["index"] <= last_index]
    wanted = [chain.dump_fields(dump) for dump in model.corr.dumps if dump.index <= last_index]
    key = lambda item: (item["index"], item["slot"])  # noqa: E731
    seen.sort(key=key)
    wanted.sort(key=key)
    errors = []
    if len(seen) != len(wanted):
        errors.append(f"{len(seen)} dumps left u_corr, the model made {len(wanted)}")
    for got, want in zip(seen, wanted):
        difference = {name: (got[name], want[name]) for name in want if got[name] != want[name]}
        if difference:
            errors.append(f"dump of slot {want['slot']} at {want['index']}: (seen, model) {difference}")
    return errors


def compare_updates(log, model, last_apply):
    """Loop updates that u_corr took against the model's, for updates of the current generation."""
    errors = []
    wanted = {(update["slot"], update["apply_index"]): update for _, update in model.updates
              if update["apply_index"] <= last_apply}
    seen = {}
    for update in log.updates:
        if update["apply_index"] > last_apply:
            continue
        current = model.generation(update["slot"], update["cycle"] + 1)
        if update["generation"] != current:
            continue
        seen[(update["slot"], update["apply_index"])] = update
    for key in sorted(set(wanted) | set(seen)):
        got, want = seen.get(key), wanted.get(key)
        if got is None:
            errors.append(f"update of slot {key[0]} due at {key[1]} never reached u_corr")
            continue
        if want is None:
            errors.append(f"u_corr took an update of slot {key[0]} due at {key[1]} that the model does not make")
            continue
        difference = {name: (got[name], want[name]) for name in want
                      if name in got and name != "seq" and got[name] != want[name]}
        if difference:
            errors.append(f"update of slot {key[0]} due at {key[1]}: (seen, model) {difference}")
    return errors


def record_invariants(found, per_epoch, period):
    """Records in ring order, taken per_epoch at a time: every record of an epoch carries one sample
    index, epochs step by the period, and a slave's code phase equals its master's."""
    errors = []
    groups = [found[n:n + per_epoch] for n in range(0, len(found), per_epoch)]
    previous = None
    for group in groups:
        indices = {record.index for record in group}
        if len(indices) != 1:
            errors.append(f"one epoch's records carry the sample indices {sorted(indices)}")
            continue
        index = indices.pop()
        if previous is not None and (index - previous) % period:
            errors.append(f"epoch {index} follows epoch {previous}, not a whole number of periods later")
        previous = index
        slots = [record.slot for record in group]
        if slots != sorted(slots) or len(set(slots)) != len(slots):
            errors.append(f"epoch {index}: records not in slot order {slots}")
        by_slot = {record.slot: record for record in group}
        for record in group:
            if record.role == lane.ROLE_SLAVE:
                master = by_slot.get(record.slot - 1)
                if master is None:
                    errors.append(f"epoch {index}: slave {record.slot} without its master's record")
                elif (master.chip, master.chip_frac) != (record.chip, record.chip_frac):
                    errors.append(f"epoch {index}: slave {record.slot} code phase {record.chip}+{record.chip_frac} "
                                  f"differs from master {master.chip}+{master.chip_frac}")
    return errors, groups


# The tracked pair of the scenario tests

SHORT_PERIOD = 635
MEMORY_CODE = 3


@dataclass
class PairSetup:
    master: lane.SlotConfig
    slave: lane.SlotConfig
    apply_index: int
    pull_in: list
    track: list
    thresholds: list
    code_rate: float


def pair_setup(scenario, not_before, lag, cn0, band=1, frequency_error=1.0, slot_code=MEMORY_CODE, choices=8):
    """Master on antenna 0 and slave on antenna 1 of one band, started at a code epoch of the signal.

    Software would take the start from an acquisition; we take it from the truth, with a carrier
    error of frequency_error hertz. The slot's carrier phase is 0 at its start, so among the next
    few code epochs we pick the one where the signal's phase is nearest a half cycle, which keeps
    the pull-in, and so the test, short.
    """
    spec = scenario.code(band)
    length = spec["length"]
    line, rate = scenario.code_epoch_after(not_before - lag, 0, band)
    candidates = [int(round(line + n * length / rate)) for n in range(choices)]

    def phase_error(candidate):
        phase = scenario.truth_at("carrier_phase", candidate, 0, 0, band)
        return abs((phase + 0.25) % 0.5 - 0.25)

    line = min(candidates, key=phase_error)
    doppler = scenario.truth_at("carrier_freq", line, 0, 0, band)
    carrier = scenario.meta["bands"][band]["carrier_hz"]
    chip_rate = scenario.meta["bands"][band]["code_rate"]
    integration = length / chip_rate
    source = lane.CODE_SRC_MEMORY if spec["source"] == "memory" else lane.CODE_SRC_GOLD
    master = lane.SlotConfig(role=lane.ROLE_MASTER, antenna=0, band=band, code_src=source,
                             code_index=slot_code if source == lane.CODE_SRC_MEMORY else 1, code_length=length,
                             lfsr1_init=spec.get("init1", 0), lfsr2_init=spec.get("init2", 0), periods=1,
                             spacing=16, pull_in_set=0, track_set=1,
                             carr_freq=hz_word(doppler + frequency_error), code_rate=int(round(rate * 2 ** 32)))
    slave = lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=band)
    plan = LoopPlan(integration=integration, pll=100.0, fll=50.0, dll=10.0, rel=50.0, spacing=1.0,
                    chip_rate=chip_rate, carrier=carrier)
    dump_snr = 10 ** (cn0 / 10) * integration
    return PairSetup(master, slave, line + lag, coefficient_words(plan, True), coefficient_words(plan, False),
                     short_code_thresholds(dump_snr).words(), rate)


def compare_records(found, expected, last_index):
    """Ring contents against the model's records, word by word; every record built by last_index is due."""
    errors = []
    due = [record for record in expected if record.index + 256 + 64 <= last_index]
    if len(found) < len(due):
        errors.append(f"{len(found)} records in the ring, the model built {len(due)} by sample {last_index}")
    for position, (words, record) in enumerate(zip(found, expected)):
        want = record.words()
        if words != want:
            seen = records.MeasRecord.from_words(words)
            errors.append(f"record {position} (epoch {record.index}, slot {record.slot}): (seen, model) "
                          f"{seen.differences(record)}, spare bits {[hex(b) for b in records.MEAS_LAYOUT.spare_bits(words)]}")
    return errors


def report(errors, limit=12):
    """The first errors for the assertion message; all of them go to errors.txt in the run folder."""
    if errors:
        (Path.cwd() / "errors.txt").write_text("\n".join(errors) + "\n")
    return "\n".join(errors[:limit]) + (f"\n... {len(errors) - limit} more" if len(errors) > limit else "")


# Update latency with every slot dumping on one sample

async def latency_test(dut, bench, slots_per_lane, frame_cycles, seed, periods=4, lead=None,
                       result="update_latency.txt"):
    """All slots of the build dump on one sample; every loop update must reach bk_corr before its apply visit."""
    slots = 4 * slots_per_lane
    length, period = 127, SHORT_PERIOD
    if lead is None:
        lead = 4000 if slots_per_lane > 4 else 2000
    total = lead + (periods + 2) * period + 2000
    cocotb.start_soon(cycle_watchdog((total + 20_000) * frame_cycles, "update_latency"))
    tb = ChainBench(dut, bench, slots_per_lane, frame_cycles)
    await tb.start()
    firmware = tb.firmware

    # Noise on every stream; a run of 64 words is enough to place the frames
    rng = np.random.default_rng(seed)
    iq = np.clip(np.rint(rng.standard_normal((4, total + 4000, 2)) * 2.0), -8, 7).astype(np.int8)
    words = ingress.pack_streams(iq)
    tb.write_stream(np.ones(len(words), dtype=bool), words)

    taps1, taps2 = GOLD_PAIRS[7]
    await firmware.load_tap(1, 7, taps1, taps2, 0)
    plan = LoopPlan(integration=period / 20.46e6, pll=100.0, fll=50.0, dll=10.0, rel=50.0, spacing=1.0,
                    chip_rate=length / period * 20.46e6, carrier=1575.42e6)
    # No code loop or aiding, so every slot keeps the same code rate and all go on dumping together
    pull_in = coefficient_words(plan, True)
    track = coefficient_words(plan, False)
    for coefficient_set in (pull_in, track):
        coefficient_set[5] = coefficient_set[6] = coefficient_set[7] = 0
    await firmware.load_coefficients(0, pull_in)
    await firmware.load_coefficients(1, track)
    await firmware.load_thresholds(short_code_thresholds(10.0).words())
    await firmware.write("CONTROL", reg("CONTROL_ENABLE"))
    await tb.play()
    lag, live = await tb.find_lag(words)

    # One config for every slot, committed slot by slot from the same staging words
    now = int(dut.frame_index.value)
    start = now + lead
    config = lane.SlotConfig(role=lane.ROLE_SINGLE, antenna=0, band=0, code_src=lane.CODE_SRC_GOLD,
                             code_index=1, code_length=length, lfsr1_init=0x7F, lfsr2_init=0x2D, periods=1,
                             spacing=8, pull_in_set=0, track_set=1, carr_freq=hz_word(1.25e6),
                             code_rate=int(round(length / period * 2 ** 32)))
    for slot in range(slots):
        slot_config = replace(config, antenna=(slot >> 1) & 1, band=slot & 1)
        await firmware.commit(slot, slot_config, None, True, start)
    now = int(dut.frame_index.value)
    assert now < start - 256, f"the commits took until sample {now}, past the start at {start}"
    end = start + periods * period + 600
    await tb.wait_until(end)
    late_register = await firmware.read("LATE_UPDATE_COUNT")
    overruns = await firmware.read("DUMP_OVERRUN_COUNT")
    late_port = int(dut.dut.u_corr.late_count.value)

    log = await tb.read_log()
    first, last = min(log.frames), max(log.frames)
    frames = list(model_frames(words, lag, live, first, last))
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_model(tb, log, firmware)
    run_model(tb, model, log, frames)
    errors = compare_dumps(log, model, last - 2)
    errors += compare_updates(log, model, last - 64 + 256)

    # Latency of every update: from the frame of its dump to bk_corr taking it
    dump_samples = sorted({dump["index"] for dump in log.dumps})
    latencies = []
    for index in dump_samples:
        at_sample = [dump for dump in log.dumps if dump["index"] == index]
        if len(at_sample) != slots:
            errors.append(f"{len(at_sample)} of {slots} slots dumped at sample {index}")
        for dump in at_sample:
            update = [item for item in log.updates if item["slot"] == dump["slot"]
                      and item["apply_index"] == (index + 256) & INDEX_MASK]
            accepted = [job for job in model.jobs if job.dump["slot"] == dump["slot"] and job.dump["index"] == index]
            if not accepted or accepted[0].update is None:
                continue
            if not update:
                errors.append(f"no update of slot {dump['slot']} for its dump at {index}")
                continue
            frame_start = log.frame_cycle(index, frame_cycles)
            apply_read = log.frame_cycle(index + 256, frame_cycles) + dump["slot"] % slots_per_lane
            latency = update[0]["cycle"] - frame_start
            margin = apply_read - (update[0]["cycle"] + 2)
            latencies.append((latency, margin, dump["slot"], index))
            if margin < 0:
                errors.append(f"update of slot {dump['slot']} for its dump at {index} reached bk_corr "
                              f"{-margin} cycles after its apply visit")
    if late_register or late_port:
        errors.append(f"late updates: LATE_UPDATE_COUNT {late_register}, u_corr late_count {late_port}")
    if overruns:
        errors.append(f"DUMP_OVERRUN_COUNT {overruns}")
    assert latencies, "no update was measured"
    worst = max(latencies)
    budget = 256 * frame_cycles
    tb.write_result(result,
                    f"build: {slots_per_lane} slots per lane, {slots} slots, frame of {frame_cycles} cycles\n"
                    f"dump samples with all slots dumping: {len(dump_samples)}\n"
                    f"updates measured: {len(latencies)}\n"
                    f"worst chain latency, dump frame start to update taken by bk_corr: {worst[0]} cycles "
                    f"(slot {worst[2]}, dump at sample {worst[3]})\n"
                    f"smallest margin before the apply visit: {min(item[1] for item in latencies)} cycles\n"
                    f"256 samples: {budget} cycles\n"
                    f"late updates (LATE_UPDATE_COUNT): {late_register}\n")
    assert not errors, report(errors)


class RamArray:
    """The word array g_flops.mem of a RAM wrapper's simulation model."""

    def __init__(self, wrapper):
        self.handle = wrapper.g_flops.mem

    def flip(self, word, bit):
        element = self.handle[word]
        element.value = int(element.value) ^ (1 << bit)

    def width(self, word):
        return len(self.handle[word].value)


def table_ram(dut, table, slot, slots_per_lane):
    """(array, word) of a slot's word in a channel-state table, at the paths the tracking document gives."""
    lane_number, offset = divmod(slot, slots_per_lane)
    block = dut.dut.u_corr.g_lane[lane_number].u_lane.u_tables
    if table == lane.TABLE_SHADOW:
        return RamArray(block.u_shadow_odd if offset % 2 else block.u_shadow_even), offset // 2
    names = {lane.TABLE_STATE: "u_state", lane.TABLE_CONFIG: "u_config", lane.TABLE_UPDATE: "u_update",
             lane.TABLE_RESTART: "u_restart"}
    return RamArray(getattr(block, names[table])), offset

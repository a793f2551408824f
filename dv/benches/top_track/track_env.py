"""Pair bring-up, model runs and truth checks for the tracking, slip and navigation tests."""

import hashlib
import os
import subprocess
import sys
from dataclasses import dataclass, field, replace

import cocotb
import numpy as np

from bk_model import integ, lane, records
from bk_model.signal import GOLD_PAIRS
from chain_env import (INDEX_MASK, REPO, ChainBench, LoopPlan, Scenario, ThresholdPlan, build_model,
                       check_frames, coefficient_words, compare_dumps, compare_records, compare_updates,
                       cycle_watchdog, model_frames, pair_setup, reg, run_model, short_code_thresholds)

BENCH = "top_track"
SLOTS_PER_LANE = 4
FRAME_CYCLES = 16
SCENARIOS = REPO / "build" / BENCH / "scenarios"
MEAS_BASE = 0x10_0000
NAV_BASE = 0x30_0000
EPOCH_PERIOD = 1024
PERIOD = 635
SAMPLE_RATE = 20.46e6
GOLD_TAP_ENTRY = 1
GOLD_DEGREE = 7

# Per-dump SNR of 45 dB-Hz at 1 ms integration, the C/N0 of the accuracy and blockage targets
CN0_BLOCKAGE_RUN = 45.0 + 10 * np.log10(1e-3 * SAMPLE_RATE / PERIOD)


def default_thresholds():
    """The start values of the integrity document's threshold table, the one set software loads."""
    return ThresholdPlan(pli_drop=4096, power_drop=620, power_ok=400, freq_lock=8192, freq_dumps=10, relock=8192)


def seed_of(test, own):
    """The seed that cocotb gives `test` of this module in the same run as the test `own`."""
    def digest(name):
        return int(hashlib.sha1(f"test_top_track.{name}".encode()).hexdigest(), 16)
    return cocotb.RANDOM_SEED - digest(own) + digest(test)


def make_scenario(name, cn0, samples, slips=(), seed=None, **options):
    """A short-code scenario of `samples` samples; slips are (start, length, cycles, band[, antenna]) in samples."""
    seed = cocotb.RANDOM_SEED if seed is None else seed
    folder = SCENARIOS / f"{name}_{seed}"
    folder.mkdir(parents=True, exist_ok=True)
    command = [sys.executable, "-m", "bk_model", "scenario", "--out", str(folder), "--short",
               "--cn0", f"{cn0:.3f}", "--seconds", f"{samples / SAMPLE_RATE:.9f}",
               "--seed", str(seed)]
    for start, length, cycles, band, *antenna in slips:
        text = f"{start / SAMPLE_RATE:.9f}:{length / SAMPLE_RATE:.9f}:{cycles}:{band}"
        command += ["--slip", text + "".join(f":{number}" for number in antenna)]
    for name_, value in options.items():
        flag = "--" + name_.replace("_", "-")
        if value is True:
            command.append(flag)
        elif value is not False and value is not None:
            command += [flag, str(value)]
    environment = dict(os.environ, PYTHONPATH=str(REPO / "dv"))
    subprocess.run(command, cwd=REPO, env=environment, check=True, capture_output=True)
    return Scenario(folder)


@dataclass
class Pair:
    master: int
    band: int
    setup: object

    @property
    def slave(self):
        return self.master + 1


@dataclass
class TrackRun:
    scenario: Scenario
    pairs: list
    lag: int
    live: int
    first_epoch: int
    start: int
    nav_packets: list = field(default_factory=list)
    epoch_period: int = EPOCH_PERIOD


class TrackBench(ChainBench):
    """The chain bench with the channel tables that the chain model is not told of by the firmware."""

    def __init__(self, dut):
        super().__init__(dut, BENCH, SLOTS_PER_LANE, FRAME_CYCLES)
        self.secondary = {}
        self.partners = {}
        self.band_ratio = 0

    async def load_secondary(self, entry, chips):
        bits = [int(chip < 0) for chip in chips]
        for word in range(4):
            value = sum(bit << position for position, bit in enumerate(bits[32 * word:32 * word + 32]))
            await self.firmware.write("SEC_CHIPS", value, entry, word)
        await self.firmware.write("SEC_LENGTH", len(bits), entry)
        self.secondary[entry] = (len(bits), sum(bit << position for position, bit in enumerate(bits)))

    async def set_partner(self, pair, partner):
        await self.firmware.write("PARTNER", partner | reg("PARTNER_ENABLE"), pair)
        self.partners[pair] = partner

    async def set_band_ratio(self, word):
        await self.firmware.write("BAND_RATIO", word)
        self.band_ratio = word

    def model(self, log):
        model = build_model(self, log, self.firmware)
        for entry, (length, chips) in self.secondary.items():
            model.set_sec(entry, length, chips)
        for pair, partner in self.partners.items():
            model.integ.partner_enable[pair] = 1
            model.integ.partner_pair[pair] = partner
        model.integ.band_ratio = self.band_ratio
        return model


async def start_bench(dut, samples, what):
    cocotb.start_soon(cycle_watchdog(samples * FRAME_CYCLES, what))
    tb = TrackBench(dut)
    await tb.start()
    return tb


def loop_words(scenario, band, rel_bandwidth):
    spec = scenario.code(band)
    chip_rate = scenario.meta["bands"][band]["code_rate"]
    carrier = scenario.meta["bands"][band]["carrier_hz"]
    plan = LoopPlan(integration=spec["length"] / chip_rate, pll=100.0, fll=50.0, dll=10.0, rel=rel_bandwidth,
                    spacing=1.0, chip_rate=chip_rate, carrier=carrier)
    return coefficient_words(plan, True), coefficient_words(plan, False)


async def start_pairs(tb, scenario, bands, cn0, thresholds, masters=None, rel_bandwidth=50.0, lead=1500,
                      epoch_lead=1500, meas_size=4096, nav_size=0, master_changes=None,
                      epoch_period=EPOCH_PERIOD):
    """Firmware bring-up of one pair per band: codes, loop sets, thresholds, rings, starts and epochs.

    The pair of band b uses coefficient sets 2b (pull-in) and 2b + 1 (tracking), because the code
    aiding word depends on the band.
    A master changed to SINGLE is committed alone and its slave slot is left OFF.
    """
    firmware = tb.firmware
    masters = masters or [2 * number for number in range(len(bands))]
    tb.link_stream(scenario.folder / "fe.hex")
    if 1 in bands:
        await firmware.load_memory_code(0, 3, scenario.chips(1))
    if 0 in bands:
        taps1, taps2 = GOLD_PAIRS[GOLD_DEGREE]
        await firmware.load_tap(GOLD_TAP_ENTRY, GOLD_DEGREE, taps1, taps2, 0)
    await firmware.write("INGRESS_CTRL", 0)
    await firmware.write("CONTROL", reg("CONTROL_ENABLE"))
    await firmware.setup_ring(records.RING_MEAS, MEAS_BASE, meas_size)
    if nav_size:
        await firmware.setup_ring(records.RING_NAV, NAV_BASE, nav_size)
    await tb.play()
    lag, live = await tb.find_lag(scenario.words)

    now = int(tb.dut.frame_index.value)
    pairs = []
    for master, band in zip(masters, bands):
        setup = pair_setup(scenario, now + lead, lag, cn0, band=band)
        pull_in, track = loop_words(scenario, band, rel_bandwidth)
        config = replace(setup.master, pull_in_set=2 * band, track_set=2 * band + 1,
                         **(master_changes or {}))
        pairs.append(Pair(master, band, replace(setup, master=config, pull_in=pull_in, track=track)))
    for pair in pairs:
        await firmware.load_coefficients(2 * pair.band, pair.setup.pull_in)
        await firmware.load_coefficients(2 * pair.band + 1, pair.setup.track)
    await firmware.load_thresholds(thresholds.words())
    now = int(tb.dut.frame_index.value)
    for pair in pairs:
        assert pair.setup.apply_index > now + 256, \
            f"the start at {pair.setup.apply_index} is too close to sample {now}"
        slave = pair.setup.slave if pair.setup.master.role == lane.ROLE_MASTER else None
        await firmware.commit(pair.master, pair.setup.master, slave, True, pair.setup.apply_index)
    start = min(pair.setup.apply_index for pair in pairs)
    first_epoch = start + epoch_lead
    await firmware.start_epochs(first_epoch, epoch_period)
    return TrackRun(scenario, pairs, lag, live, first_epoch, start, epoch_period=epoch_period)


def keep_nav_packets(model):
    """Collects the navigation packets that the model's lock detector sends, in send order."""
    packets = []
    finish = model.integ.finish

    def finish_and_keep(*arguments):
        outcome = finish(*arguments)
        packets.extend(outcome.nav)
        return outcome

    model.integ.finish = finish_and_keep
    return packets


async def health(tb):
    errors = []
    for name in ("LATE_UPDATE_COUNT", "DUMP_OVERRUN_COUNT", "EPOCH_SKIP_COUNT", "UNDERFLOW_COUNT",
                 "OVERFLOW_COUNT", "EVENT_DROP_COUNT"):
        value = await tb.firmware.read(name)
        if value:
            errors.append(f"{name} is {value}")
    return errors


async def model_check(tb, run):
    """The chain model on what the bench did: dumps and updates against the model's."""
    log = await tb.read_log()
    first, last = min(log.frames), max(log.frames)
    frames = list(model_frames(run.scenario.words, run.lag, run.live, first, last))
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = tb.model(log)
    run.nav_packets = keep_nav_packets(model)
    run_model(tb, model, log, frames)
    errors = compare_dumps(log, model, last - 2)
    errors += compare_updates(log, model, last - 64 + 256)
    for pair in run.pairs:
        if len(model.jobs_of(pair.master)) < 4:
            errors.append(f"pair {pair.master} made only {len(model.jobs_of(pair.master))} dumps in the model")
    return model, log, last, errors


async def ring_records(tb, ring, base):
    count = await tb.firmware.read("RING_WRITE_INDEX", ring)
    return [tb.read_raw_record(base, index) for index in range(count)]


def decode(found):
    return [records.MeasRecord.from_words(words) for words in found]


def state_changes(events, slot, last=None):
    """(index, old, new, reason) of the slot's STATE events."""
    changes = []
    for item in events:
        if item["kind"] == integ.EV_STATE and item["slot"] == slot and (last is None or item["index"] <= last):
            detail = item["detail"]
            changes.append((item["index"], (detail >> 4) & 7, detail & 7, (detail >> 8) & 15))
    return changes


def compare_events(seen, model_events, last, kinds=(integ.EV_SLIP, integ.EV_STATE)):
    """Tail events read through the registers against the model's, up to the sample last."""
    def pick(items):
        return [(item["kind"], item["slot"], item["detail"], item["index"]) for item in items
                if item["kind"] in kinds and item["index"] <= last]
    seen_list, model_list = pick(seen), pick(model_events)
    if seen_list != model_list:
        return [f"tail events (seen, model):\n  {seen_list}\n  {model_list}"]
    return []


def nav_words(packet):
    values = {"index": packet["index"], "slot": packet["slot"], "count": packet["count"],
              "packet": packet["number"], "dumps_per_symbol": packet["dumps"], "bit_sync": packet["bit_sync"],
              "sec_sync": packet["sec_sync"]}
    for position in range(48):
        values[f"symbol{position}"] = packet["symbols"][position] if position < packet["count"] else 0
    return records.nav_packet(values)


def nav_symbols(words):
    values = records.NAV_LAYOUT.unpack(words)
    return values, [values[f"symbol{position}"] for position in range(values["count"])]


def slave_valid_spans(decoded, slave):
    """Epoch indices at which the slave's record is valid."""
    return [record.index for record in decoded if record.slot == slave and record.valid]


def mask(index):
    return index & INDEX_MASK


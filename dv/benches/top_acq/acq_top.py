"""Signals, job pushes and model checks for the top-level acquisition and recovery tests."""

from dataclasses import dataclass, field, replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bk_model import acq, ingress, integ, lane, records
from bk_model.signal import GOLD_PAIRS, gold_bits
from chain_env import (CORE_PS, ChainBench, Commit, LoopPlan, build_model, check_frames, coefficient_words,
                       compare_dumps, compare_records, compare_updates, config_words, cycle_watchdog, model_frames,
                       reg, run_model, short_code_thresholds, wrap_signed)

SLOTS_PER_LANE = 4
FRAME_CYCLES = 16
NUM_PE = 16
SAMPLE_RATE = 20.46e6

# A 32-chip code at 1.023 Mcps repeats every 640 samples, close to the shortest dump period, and a
# Gold code is cut to 32 chips by the reload at every code epoch
CHIP_RATE = 1.023e6
CODE_LENGTH = 32
PERIOD = 640
DECIMATED_PERIOD = PERIOD // acq.DECIMATION
ACQ_CODE_RATE = 1 << 30
SLOT_CODE_RATE = int(round(CHIP_RATE / SAMPLE_RATE * 2 ** 32))
# Carriers of a whole number of cycles per code period, so every code epoch has the same carrier
# phase and a restart at an epoch starts in phase
EPOCH_RATE_HZ = SAMPLE_RATE / 640
IF_HZ = (2 * EPOCH_RATE_HZ, -3 * EPOCH_RATE_HZ)
BIN_STEP_HZ = 1000.0
NOISE_SIGMA = 2.0
MEAS_BASE = 0x10_0000
ACQ_BASE = 0x20_0000
EPOCH_PERIOD = 2 * PERIOD
MEMORY_CODE = 3
GOLD_ENTRY = 2


def hz_word(hz):
    return int(round(hz / SAMPLE_RATE * 2 ** 32)) & 0xFFFF_FFFF


def amplitude_for(cn0):
    """Signal amplitude in LSB for a C/N0 in dB-Hz with NOISE_SIGMA per component."""
    return float(np.sqrt(10 ** (cn0 / 10) * 2 * NOISE_SIGMA ** 2 / SAMPLE_RATE))


# Signals

@dataclass
class Satellite:
    """One satellite on both antennas of one band; chip 0 of the code starts at stream line `start`."""

    chips: np.ndarray
    band: int
    start: int
    doppler_hz: float
    amplitude: float
    phase: float = 0.0
    relative: float = 0.3
    relative_rate_hz: float = 2.0
    # (antenna, first line, last line) where the signal is missing, and the line it sets for good
    shades: list = field(default_factory=list)
    sets_at: int | None = None
    # Secondary chips (0 or 1), one per code period from the period that starts at `start`
    secondary: np.ndarray | None = None

    @property
    def carrier_hz(self):
        return IF_HZ[self.band] + self.doppler_hz

    def hypothesis_at(self, s0):
        """Acquisition hypothesis whose code start falls nearest the signal's chip 0, for a capture at s0."""
        offset = (self.start - s0) % PERIOD
        return int(round(offset / (2 * acq.DECIMATION))) % hypotheses()


def make_streams(count, satellites, rng):
    lines = np.arange(count)
    iq = rng.normal(0.0, NOISE_SIGMA, (4, count, 2))
    for sat in satellites:
        chip = np.floor((lines - sat.start) * (CHIP_RATE / SAMPLE_RATE)).astype(np.int64) % CODE_LENGTH
        code = 1.0 - 2.0 * np.asarray(sat.chips, dtype=np.float64)[chip]
        if sat.secondary is not None:
            period = np.floor((lines - sat.start) / PERIOD).astype(np.int64) % len(sat.secondary)
            code = code * (1.0 - 2.0 * np.asarray(sat.secondary, dtype=np.float64)[period])
        for antenna in (0, 1):
            phase = sat.carrier_hz * (lines - sat.start) / SAMPLE_RATE + sat.phase
            if antenna:
                phase = phase + sat.relative + sat.relative_rate_hz * lines / SAMPLE_RATE
            envelope = np.full(count, sat.amplitude)
            for shaded, first, last in sat.shades:
                if shaded == antenna:
                    envelope[first:last] = 0.0
            if sat.sets_at is not None:
                envelope[sat.sets_at:] = 0.0
            value = envelope * code * np.exp(2j * np.pi * phase)
            stream = 2 * antenna + sat.band
            iq[stream, :, 0] += value.real
            iq[stream, :, 1] += value.imag
    iq = np.clip(np.rint(iq), -8, 7).astype(np.int64)
    return ingress.pack_streams(iq)


def if_streams(count, chips, start, amplitude, stream_hz, rng):
    """One satellite on all four streams with the same code timing, each stream at its own carrier."""
    lines = np.arange(count)
    iq = rng.normal(0.0, NOISE_SIGMA, (4, count, 2))
    chip = np.floor((lines - start) * (CHIP_RATE / SAMPLE_RATE)).astype(np.int64) % CODE_LENGTH
    code = 1.0 - 2.0 * np.asarray(chips, dtype=np.float64)[chip]
    for stream, hz in enumerate(stream_hz):
        value = amplitude * code * np.exp(2j * np.pi * hz * (lines - start) / SAMPLE_RATE)
        iq[stream, :, 0] += value.real
        iq[stream, :, 1] += value.imag
    iq = np.clip(np.rint(iq), -8, 7).astype(np.int64)
    return ingress.pack_streams(iq)


def memory_chips(rng):
    return rng.integers(0, 2, CODE_LENGTH)


def gold_chips(init1, init2):
    taps1, taps2 = GOLD_PAIRS[7]
    return np.asarray(gold_bits(7, taps1, taps2, init1, init2, CODE_LENGTH), dtype=np.int64)


def hypotheses():
    return DECIMATED_PERIOD // 2


# Slot configs and jobs

def pair_configs(band, code_src, carr_hz, init1=0, init2=0, periods=1):
    master = lane.SlotConfig(role=lane.ROLE_MASTER, antenna=0, band=band, code_src=code_src,
                             code_index=MEMORY_CODE if code_src == lane.CODE_SRC_MEMORY else GOLD_ENTRY,
                             code_length=CODE_LENGTH, lfsr1_init=init1, lfsr2_init=init2, periods=periods,
                             spacing=16, pull_in_set=0, track_set=1, carr_freq=hz_word(carr_hz),
                             code_rate=SLOT_CODE_RATE)
    slave = lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=band)
    return master, slave


def search_job(config, slot, center_hz, bins=5, threshold=0, ratio=0, coherent=1, noncoherent=2, shift=1,
               reuse=0, stream=None, target=True, capture_hz=None):
    """A whole-period search for the code of `config`, bins centred on center_hz.

    The capture is wiped at the centre of the window, as software would do, unless capture_hz is given.
    """
    capture_hz = center_hz if capture_hz is None else capture_hz
    return acq.Job(
        stream=(2 * config.antenna + config.band) if stream is None else stream,
        reuse=reuse, code_src=config.code_src, code_lane=slot // SLOTS_PER_LANE, code_index=config.code_index,
        code_length=CODE_LENGTH, lfsr1_init=config.lfsr1_init, lfsr2_init=config.lfsr2_init,
        period_samples=DECIMATED_PERIOD, code_rate=ACQ_CODE_RATE,
        center_freq=(hz_word(center_hz) - (bins - 1) // 2 * hz_word(BIN_STEP_HZ)) & 0xFFFF_FFFF,
        bin_step=hz_word(BIN_STEP_HZ), bin_count=bins, hyp_start=0, hyp_count=DECIMATED_PERIOD // 2,
        coherent=coherent, noncoherent=noncoherent, shift=shift, capture_freq=hz_word(capture_hz),
        threshold=threshold, ratio=ratio, target_valid=int(target), target_slot=slot if target else 0)


def reacq_settings(bins=3, threshold=0, ratio=0, coherent=1, noncoherent=2, shift=1):
    return acq.Job(bin_count=bins, bin_step=hz_word(BIN_STEP_HZ), coherent=coherent, noncoherent=noncoherent,
                   shift=shift, threshold=threshold, ratio=ratio)


async def write_reacq_settings(firmware, settings):
    await firmware.write("REACQ_BIN_STEP", settings.bin_step)
    await firmware.write("REACQ_BINS", settings.bin_count)
    await firmware.write("REACQ_INTEGRATION", settings.coherent | settings.noncoherent << 8 | settings.shift << 16)
    await firmware.write("REACQ_THRESHOLD", settings.threshold)
    await firmware.write("REACQ_RATIO", settings.ratio)


async def push_job(tb, job, at_index=None):
    """Stages and pushes one job; returns the sample index just before the push.

    With at_index the push is written in the first cycle of that sample, so that pushes at equal sample
    phases give equal capture phases.
    """
    firmware = tb.firmware
    source = job.stream | job.reuse << 4 | job.code_src << 8 | job.code_lane << 12 | job.code_index << 16
    await firmware.write("JOB_SOURCE", source)
    await firmware.write("JOB_CODE_LENGTH", job.code_length)
    await firmware.write("JOB_LFSR", job.lfsr1_init | job.lfsr2_init << 16)
    await firmware.write("JOB_PERIOD", job.period_samples)
    await firmware.write("JOB_CODE_RATE", job.code_rate)
    await firmware.write("JOB_CENTER_FREQ", job.center_freq)
    await firmware.write("JOB_BIN_STEP", job.bin_step)
    await firmware.write("JOB_BINS", job.bin_count)
    await firmware.write("JOB_HYP", job.hyp_start | job.hyp_count << 16)
    await firmware.write("JOB_INTEGRATION", job.coherent | job.noncoherent << 8 | job.shift << 16)
    await firmware.write("JOB_THRESHOLD", job.threshold)
    await firmware.write("JOB_RATIO", job.ratio)
    await firmware.write("JOB_TARGET", job.target_slot | job.target_valid << 31)
    await firmware.write("JOB_CAPTURE_FREQ", job.capture_freq & 0xFFFF_FFFF)
    if at_index is not None:
        await tb.wait_until(at_index - 2)
        while int(tb.dut.frame_index.value) < at_index:
            await RisingEdge(tb.dut.clk)
    before = int(tb.dut.frame_index.value)
    response = await tb.axil.write(reg("JOB_PUSH"), (0).to_bytes(4, "little"))
    assert int(response.resp) == 0, f"job push refused with response {int(response.resp)}"
    return before


def pair_coefficients(period=PERIOD, chip_rate=CHIP_RATE):
    """Pull-in and tracking sets at the bandwidths of the pair tests."""
    plan = LoopPlan(integration=period / SAMPLE_RATE, pll=100.0, fll=50.0, dll=10.0, rel=50.0, spacing=1.0,
                    chip_rate=chip_rate, carrier=1575.42e6)
    return coefficient_words(plan, True), coefficient_words(plan, False)


# The bench

class AcqTop:
    """The chain harness with the stream, both rings and the acquisition ring read back."""

    def __init__(self, dut, bench, samples, what):
        cocotb.start_soon(cycle_watchdog(samples * FRAME_CYCLES, what))
        self.tb = ChainBench(dut, bench, SLOTS_PER_LANE, FRAME_CYCLES)
        self.dut = dut
        self.words = None
        self.lag = None
        self.live = None
        self.rng = np.random.default_rng(cocotb.RANDOM_SEED)
        self.settings = acq.Job()
        self.restarts_seen = []
        self.secondaries = {}
        self.reacq_delay = None

    async def start(self, words, thresholds=None, plan_periods=1, loss_dumps=None, reacq=None,
                    reacq_delay=None, epochs=True):
        tb = self.tb
        await tb.start()
        firmware = tb.firmware
        self.words = words
        tb.write_stream(np.ones(len(words), dtype=bool), words)

        pull_in, track = pair_coefficients()
        await firmware.load_coefficients(0, pull_in)
        await firmware.load_coefficients(1, track)
        integration = PERIOD / SAMPLE_RATE
        if thresholds is None:
            thresholds = short_code_thresholds(10 ** (65 / 10) * integration)
            if loss_dumps is not None:
                thresholds.loss_dumps = loss_dumps
        await firmware.load_thresholds(thresholds.words())
        if reacq is not None:
            self.settings = reacq
            await write_reacq_settings(firmware, reacq)
        if reacq_delay is not None:
            await firmware.write("REACQ_DELAY", reacq_delay)
            self.reacq_delay = reacq_delay
        await firmware.write("INGRESS_CTRL", 0)
        await firmware.write("CONTROL", reg("CONTROL_ENABLE"))
        await firmware.setup_ring(records.RING_MEAS, MEAS_BASE, 1024)
        await firmware.setup_ring(records.RING_ACQ, ACQ_BASE, 64)
        await tb.play()
        self.lag, self.live = await tb.find_lag(words)
        if epochs:
            now = int(self.dut.frame_index.value)
            await firmware.start_epochs(now + 2000, EPOCH_PERIOD)

    def now(self):
        return int(self.dut.frame_index.value)

    async def wait_samples(self, count):
        await self.tb.wait_samples(count)

    async def wait_until(self, index):
        await self.tb.wait_until(index)

    # Acquisition ring

    async def acq_records(self):
        count = await self.tb.firmware.read("RING_WRITE_INDEX", records.RING_ACQ)
        return [acq.Record.from_words(self.tb.read_raw_record(ACQ_BASE, index)) for index in range(count)]

    async def wait_acq_records(self, count, limit_samples):
        """Polls the acquisition ring until it holds `count` records."""
        deadline = self.now() + limit_samples
        while True:
            found = await self.tb.firmware.read("RING_WRITE_INDEX", records.RING_ACQ)
            if found >= count:
                return await self.acq_records()
            if self.now() > deadline:
                raise AssertionError(f"the acquisition ring holds {found} records, {count} expected by now")
            await self.wait_samples(256)

    async def wait_software_records(self, count, limit_index):
        """Polls the acquisition ring until `count` software jobs have written their records."""
        while True:
            found = await self.acq_records()
            if len([record for record in found if not record.reacq]) >= count:
                return found
            if self.now() > limit_index:
                raise AssertionError(f"{len(found)} records by sample {self.now()}, fewer than {count} of "
                                     f"them from software jobs: {found}")
            await self.wait_samples(256)

    # Model of a capture and a search

    def stream_samples(self, stream, first, count):
        """I and Q of one stream for `count` samples from sample index `first`, as the core took them."""
        indices = first + np.arange(count)
        lines = indices - self.lag
        live = (indices >= self.live) & (lines >= 0) & (lines < len(self.words))
        words = np.where(live, self.words[np.clip(lines, 0, len(self.words) - 1)], 0).astype(np.int64)
        byte = (words >> (8 * stream)) & 0xFF
        values_i = ((byte >> 4) ^ 8) - 8
        values_q = ((byte & 15) ^ 8) - 8
        return values_i, values_q

    def capture(self, job, s0):
        job = job.effective()
        length = acq.plan(job, NUM_PE).capture_length
        values_i, values_q = self.stream_samples(job.stream, s0, acq.DECIMATION * length)
        d_i, d_q = acq.decimate(values_i, values_q, job.shift, job.capture_freq)
        memory = acq.CaptureMemory()
        memory.store(d_i, d_q)
        return memory

    def expected(self, job, chips, record, capture_s0=None, number=None, reused=False, recaptured=False,
                 cancelled=False):
        """The model's record for a job from the design's S0 and finish index, and its restart."""
        memory = self.capture(job, record.s0 if capture_s0 is None else capture_s0)
        bins = acq.search(memory, job, chips, NUM_PE)
        return acq.outcome(job, bins, record.s0, record.finish, record.job_number if number is None else number,
                           reused, recaptured, cancelled)

    # Chain model over the whole run

    async def wait_cycle(self, cycle):
        """Returns at the falling edge just before rising edge `cycle` (numbered as in the port log)."""
        now = int(self.dut.cycle.value)
        if cycle - now > 8:
            await Timer((cycle - now - 4) * CORE_PS, unit="ps")
        while int(self.dut.cycle.value) < cycle:
            await FallingEdge(self.dut.clk)
        if int(self.dut.cycle.value) != cycle:
            raise AssertionError(f"asked for cycle {cycle}, already at {int(self.dut.cycle.value)}")

    async def model_run(self, handoffs=None, flips=()):
        """Chain model with the commits and the handoff restarts the correlator took; dump, update
        and record comparisons. `handoffs` are acq.Restart values the restarts must equal, in order,
        and `flips` the (cycle, slot, table) of channel-state bits the test flipped, with the state field
        of the bit as a fourth item where the test knows it."""
        tb = self.tb
        log = await tb.read_log()
        first, last = min(log.frames), max(log.frames)
        frames = list(model_frames(self.words, self.lag, self.live, first, last))
        errors = []
        mismatch = check_frames(log, frames)
        if mismatch:
            errors.append(f"u_corr took frames that are not the stream file's: {mismatch}")
        self.restarts_seen = [acq.Restart(item["slot"], item["apply_index"], item["carr_freq"] & 0xFFFF_FFFF,
                                          item["code_rate"] & 0xFFFF_FFFF) for item in log.restarts]
        if handoffs is not None and self.restarts_seen != list(handoffs):
            errors.append(f"handoff restarts taken by u_corr {self.restarts_seen}, the model's {list(handoffs)}")
        model = build_model(tb, log, tb.firmware)
        for entry, chips in self.secondaries.items():
            model.set_sec(entry, len(chips), sum(chip << number for number, chip in enumerate(chips)))
        if self.reacq_delay is not None:
            model.integ.reacq_delay = self.reacq_delay
        for item in log.restarts:
            model.restart(item["cycle"], item["slot"], item["apply_index"], wrap_signed(item["carr_freq"], 32),
                          item["code_rate"])
        for cycle, slot, table, *state_field in flips:
            model.corr.flip(cycle, slot, table, *state_field)
        run_model(tb, model, log, frames)
        errors += compare_dumps(log, model, last - 2)
        errors += compare_updates(log, model, last - 64 + 256)
        meas = await self.tb.firmware.read("RING_WRITE_INDEX", records.RING_MEAS)
        found = [tb.read_raw_record(MEAS_BASE, index) for index in range(meas)]
        errors += compare_records(found, model.records, last)
        return model, log, last, errors


@dataclass
class Capture:
    stream: int
    reacq: bool
    s0: int
    length: int
    job: acq.Job


def check_jobs(top, found, model, reacq_slots, settings, software):
    """Every record in ring order against the model: reacquisition jobs from the chain model's requests,
    software jobs from `software` [(job, chips)] in push order, with reuse as the queue decides it.
    Returns the errors, the handoff restarts the model makes and its acquisition events."""
    errors = []
    restarts = []
    wanted_events = []
    capture = None
    waiting = list(software)
    for position, record in enumerate(found):
        if record.job_number != position:
            errors.append(f"record {position} has job number {record.job_number}")
        if record.reacq:
            if record.target_slot not in reacq_slots:
                errors.append(f"reacquisition record for slot {record.target_slot}, which never went LOST")
                continue
            config, chips = reacq_slots[record.target_slot]
            job = reacq_for(model, record, record.target_slot, config, settings)
            if job is None:
                errors.append(f"record {position} is a reacquisition the model never asked for: {record}")
                continue
            reused = recaptured = False
        else:
            if not waiting:
                errors.append(f"record {position} is a software job that was never pushed: {record}")
                continue
            job, chips = waiting.pop(0)
        job = job.effective()
        length = acq.plan(job, NUM_PE).capture_length
        if not record.reacq:
            reusable = (capture is not None and not capture.reacq and capture.stream == job.stream
                        and capture.length >= length)
            reused = bool(job.reuse) and reusable
            recaptured = bool(job.reuse) and not reusable
        if reused and record.s0 != capture.s0:
            errors.append(f"record {position} reused the capture at {record.s0}, the last one was at {capture.s0}")
        # A reused capture keeps the shift and the wipe of the job that made it
        made_by = capture.job if reused else job
        memory = top.capture(made_by, capture.s0 if reused else record.s0)
        bins = acq.search(memory, job, chips, NUM_PE, made_by.capture_freq)
        wanted, restart, events = acq.outcome(job, bins, record.s0, record.finish, position, reused, recaptured,
                                              False)
        errors += compare_acq(record, wanted, f"job {position}")
        if restart is not None:
            restarts.append(restart)
        wanted_events += events
        if not reused:
            capture = Capture(job.stream, bool(job.reacq), record.s0, length, job)
    if waiting:
        errors.append(f"{len(waiting)} software jobs never wrote a record")
    return errors, restarts, wanted_events


def compare_acq(seen, wanted, label):
    """Field differences of two acquisition records."""
    difference = {name: (getattr(seen, name), getattr(wanted, name)) for name in wanted.as_dict()
                  if getattr(seen, name) != getattr(wanted, name)}
    return [f"{label}: (seen, model) {difference}"] if difference else []


def state_changes(events, slot):
    """(sample, old, new, reason) of STATE events of one slot."""
    return [(item["index"], (item["detail"] >> 4) & 7, item["detail"] & 7, (item["detail"] >> 8) & 15)
            for item in events if item["kind"] == integ.EV_STATE and item["slot"] == slot]


def tail_events(events, last):
    kinds = (integ.EV_SLIP, integ.EV_STATE, integ.EV_STATE_PARITY)
    return [(item["kind"], item["slot"], item["detail"], item["index"]) for item in events
            if item["kind"] in kinds and item["index"] <= last - 64]


def recorded_events(events, found):
    """Events without the acquisition events of a job whose record was not read yet. A job that ends
    between the ring read and the event reads has its events queued ahead of its record."""
    kinds = (integ.EV_HANDOFF, integ.EV_HANDOFF_CANCEL, integ.EV_ACQ_DONE)
    return [item for item in events if item["kind"] not in kinds or (item["detail"] & 0xFFFF) < len(found)]


def acq_events(events):
    kinds = (integ.EV_HANDOFF, integ.EV_HANDOFF_CANCEL, integ.EV_ACQ_DONE)
    return [(item["kind"], item["slot"], item["detail"]) for item in events if item["kind"] in kinds]


def write_result(tb, name, lines):
    tb.write_result(name, "\n".join(lines) + "\n")


async def start_pair_at_truth(top, sat, master, slave, slot, lead=1500, error_hz=1.0):
    """Commits the pair with a start at a code epoch of the signal, as software would after a search."""
    now = top.now()
    line = sat.start + PERIOD * (-(-(now + lead - top.lag - sat.start) // PERIOD))
    apply_index = line + top.lag
    master = replace(master, carr_freq=hz_word(sat.carrier_hz + error_hz))
    await top.tb.firmware.commit(slot, master, slave, True, apply_index)
    return master, apply_index


def slot_copy(config):
    return acq.SlotCopy(antenna=config.antenna, band=config.band, code_src=config.code_src,
                        code_index=config.code_index, code_length=config.code_length,
                        lfsr1_init=config.lfsr1_init, lfsr2_init=config.lfsr2_init)


def reacq_for(model, record, slot, config, settings):
    """The reacquisition job a record ran: the slot's last request taken before its capture."""
    requests = [item for item in model.reacq if item["slot"] == slot and item["index"] <= record.s0]
    if not requests:
        return None
    request = requests[-1]
    return acq.reacq_job(slot, request["carr_freq"], request["code_rate"], slot_copy(config),
                         slot // SLOTS_PER_LANE, settings)


def ordered(events, wanted):
    """True when the (kind, slot, detail) items of `wanted` appear in `events` in that order."""
    position = 0
    for item in events:
        if position < len(wanted) and (item["kind"], item["slot"], item["detail"]) == wanted[position]:
            position += 1
    return position == len(wanted)


async def load_secondary(top, entry, chips):
    """Writes one secondary-code entry; the chain model gets it from model_run."""
    firmware = top.tb.firmware
    for word in range(4):
        value = 0
        for position in range(32):
            number = 32 * word + position
            if number < len(chips) and chips[number]:
                value |= 1 << position
        await firmware.write("SEC_CHIPS", value, entry, word)
    await firmware.write("SEC_LENGTH", len(chips), entry)
    top.secondaries[entry] = [int(chip) for chip in chips]




def index_of_cycle(log, cycle, frame_cycles=FRAME_CYCLES):
    """Sample index of the frame that `cycle` falls in, from the last discontinuity before it."""
    base = None
    for start, first in log.discontinuities:
        if start <= cycle:
            base = (start, first)
    if base is None:
        raise AssertionError(f"no frame start logged at or before cycle {cycle}")
    return base[1] + (cycle - base[0]) // frame_cycles


def restart_take_errors(model, log, slot, entries, labels, slack):
    """The slot's restarts taken by u_corr against the 32-sample step limit of the lane model.

    The log gives the cycle each was taken but not when it was offered. Each is taken as offered two
    cycles after the one before it, the first cycle in which that one's step can show, and `slack`
    covers the register writes in between.
    """
    def block_of(cycle):
        return index_of_cycle(log, cycle) // lane.STEP_BLOCK

    takes = []
    previous = None
    for entry, label in zip(entries, labels):
        offered = entry["cycle"] if previous is None else previous + 2
        takes.append((label, offered, entry["cycle"]))
        previous = entry["cycle"]
    errors = lane.restart_take_errors(model.corr, slot, takes, block_of, slack)
    if model.corr.stale_updates:
        errors.append(f"(slot, apply index, restarts at its dump, restarts now) of updates applied across a "
                      f"restart: {model.corr.stale_updates[:4]}")
    return errors


async def stage_commit(firmware, first, second, apply_index):
    """Writes the staging words of a commit without the COMMIT write itself."""
    for word, value in enumerate(config_words(first)):
        await firmware.write("CFG_FIRST", value, word)
    if second is not None:
        for word, value in enumerate(config_words(second)):
            await firmware.write("CFG_SECOND", value, word)
    await firmware.write("APPLY_INDEX_LO", apply_index & 0xFFFF_FFFF)
    await firmware.write("APPLY_INDEX_HI", (apply_index >> 32) & 0xFFFF)


async def commit_in_cycle(top, cycle, slot, first, second, start, apply_index):
    """Starts the COMMIT write of staged words at the rising edge that ends `cycle` of the harness count.

    The write passes the register block in a fixed number of cycles when nothing holds it, so a test
    that has measured that latency can land a commit in a chosen cycle.
    """
    dut = top.dut
    now = int(dut.cycle.value)
    if cycle - now > 4 * FRAME_CYCLES:
        await top.wait_samples((cycle - now) // FRAME_CYCLES - 2)
    while int(dut.cycle.value) < cycle:
        await RisingEdge(dut.clk)
    issued = int(dut.cycle.value)
    pair = second is not None
    command = slot | (reg("COMMIT_PAIR") if pair else 0) | (reg("COMMIT_START") if start else 0)
    response = await top.tb.axil.write(reg("COMMIT"), command.to_bytes(4, "little"))
    if int(response.resp) != 0:
        raise AssertionError(f"commit to slot {slot} refused with response {int(response.resp)}")
    top.tb.firmware.commits.append(Commit(slot, int(pair), int(start), apply_index & ((1 << 48) - 1),
                                          replace(first), replace(second) if pair else lane.SlotConfig()))
    return issued

"""Acquisition model: capture, replay, powers, exhaustive search, pass tests and the job queue.

The search looks at every power of a bin, so nothing here follows the token that the chain carries.
"""

from dataclasses import dataclass, fields, replace

import numpy as np

from .lane import COS as CARRIER_COS
from .lane import SIN as CARRIER_SIN

INDEX_BITS = 48
INDEX_MASK = (1 << INDEX_BITS) - 1
WORD_MASK = (1 << 32) - 1
HYP_MASK = (1 << 16) - 1
CAPTURE_SAMPLES = 65536
MAX_BINS = 64
JOB_DEPTH = 8
DECIMATION = 5
EXCLUSION = 2
HANDOFF_LEAD = 1024
GEN_MASK = 0xF
# bk_corr shows a handoff restart taken in cycle T to the queue in T + 3 at the earliest, after a
# cycle in its port entry and the write
RESTART_NOTICE_DELAY = 3
# The integrity tail reads the generation this many cycles before its request is taken
TAIL_READ_LEAD = 4
# The job choice sees a request from the third cycle after it was taken. The model chooses at the
# end of a cycle, for the choice in the next one.
REQUEST_CHOICE_DELAY = 2
PERIOD_FRACTION_BITS = 12
NO_HYP = 0xFFFF
COHERENT_BITS = 20
MAGNITUDE_MAX = 32767
POWER_MAX = WORD_MASK

COS = (2, 1, -1, -2, -2, -1, 1, 2)
SIN = (1, 2, 2, 1, -1, -2, -2, -1)

CODE_SRC_MEMORY = 0
CODE_SRC_GOLD = 1

EV_HANDOFF = 9
EV_HANDOFF_CANCEL = 10
EV_ACQ_DONE = 11


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def index_diff(later, earlier):
    return wrap_signed(later - earlier, INDEX_BITS)


# Jobs

@dataclass
class Job:
    """bk_pkg::bk_acq_job_t, field for field."""

    stream: int = 0
    reacq: int = 0
    reuse: int = 0
    code_src: int = CODE_SRC_GOLD
    code_lane: int = 0
    code_index: int = 0
    code_length: int = 0
    lfsr1_init: int = 0
    lfsr2_init: int = 0
    period_samples: int = 0
    code_rate: int = 0
    center_freq: int = 0
    bin_step: int = 0
    bin_count: int = 0
    hyp_start: int = 0
    hyp_count: int = 0
    coherent: int = 0
    noncoherent: int = 0
    shift: int = 0
    capture_freq: int = 0
    threshold: int = 0
    ratio: int = 0
    target_valid: int = 0
    target_slot: int = 0

    def effective(self):
        return replace(
            self,
            period_samples=self.period_samples or 1,
            bin_count=min(self.bin_count or 1, MAX_BINS),
            hyp_count=self.hyp_count or 1,
            coherent=self.coherent or 1,
            noncoherent=self.noncoherent or 1,
        )

    def as_dict(self):
        return {item.name: getattr(self, item.name) for item in fields(self)}


@dataclass(frozen=True)
class Plan:
    """What bk_acqq derives from a job with effective values."""

    coherent_length: int
    total: int
    span: int
    capture_length: int
    passes: int
    cyclic: bool


def plan(job, num_pe):
    job = job.effective()
    coherent_length = job.coherent * job.period_samples
    total = job.noncoherent * coherent_length
    span = 2 * (job.hyp_start + job.hyp_count - 1) + total
    return Plan(
        coherent_length=coherent_length,
        total=total,
        span=span,
        capture_length=min(span, CAPTURE_SAMPLES),
        passes=-(-job.hyp_count // num_pe),
        cyclic=2 * job.hyp_count >= job.period_samples,
    )


def bin_freq(job, bin_number):
    return (job.center_freq + bin_number * job.bin_step) & WORD_MASK


def wipe_word(job, bin_number, capture_freq=None):
    """Replay word of a bin, taken against the word the capture was wiped at (the job's own if None)."""
    if capture_freq is None:
        capture_freq = job.capture_freq
    return (DECIMATION * (bin_freq(job, bin_number) - capture_freq)) & WORD_MASK


@dataclass(frozen=True)
class Segment:
    start: int
    length: int
    freq: int
    hyps: int


def segments(job, num_pe, capture_freq=None):
    """Every segment of a job in the order bk_acq asks for them."""
    job = job.effective()
    shape = plan(job, num_pe)
    out = []
    for bin_number in range(job.bin_count):
        for number in range(shape.passes):
            hyps = min(num_pe, job.hyp_count - number * num_pe)
            out.append(Segment(
                start=(2 * (job.hyp_start + number * num_pe)) % CAPTURE_SAMPLES,
                length=shape.total + 2 * (hyps - 1),
                freq=wipe_word(job, bin_number, capture_freq),
                hyps=hyps,
            ))
    return out


def min_segment_cycles(num_pe):
    return 3 * num_pe + num_pe // 8 + 24


# Capture

def capture_wipe(input_i, input_q, capture_freq):
    """Input samples times exp(-j phase) from the 64-entry table, the NCO at 0 on the first sample."""
    count = len(input_i)
    step = np.uint64(capture_freq & WORD_MASK)
    phase = (np.arange(count, dtype=np.uint64) * step) & np.uint64(WORD_MASK)
    entry = (phase >> np.uint64(26)).astype(np.int64)
    cos = np.asarray(CARRIER_COS, dtype=np.int64)[entry]
    sin = np.asarray(CARRIER_SIN, dtype=np.int64)[entry]
    input_i = np.asarray(input_i, dtype=np.int64)
    input_q = np.asarray(input_q, dtype=np.int64)
    return input_i * cos + input_q * sin, input_q * cos - input_i * sin


def decimate(input_i, input_q, shift, capture_freq=0):
    """Decimated I and Q from input samples starting at S0; blank input samples must already be zero.

    Blank samples still take their place, so the capture NCO advances on them.
    """
    count = len(input_i) // DECIMATION
    wiped = capture_wipe(input_i[:DECIMATION * count], input_q[:DECIMATION * count], capture_freq)
    out = []
    for component in wiped:
        total = component.reshape(count, DECIMATION).sum(axis=1)
        out.append(np.clip((total + (1 << (shift + 4))) >> (shift + 5), -8, 7))
    return out[0], out[1]


class CaptureMemory:
    """The 65,536-sample capture RAM, which knows which samples were ever written."""

    def __init__(self):
        self.i = np.zeros(CAPTURE_SAMPLES, dtype=np.int64)
        self.q = np.zeros(CAPTURE_SAMPLES, dtype=np.int64)
        self.known = np.zeros(CAPTURE_SAMPLES, dtype=bool)

    def store(self, d_i, d_q):
        count = len(d_i)
        self.i[:count] = d_i
        self.q[:count] = d_q
        self.known[:count] = True

    def read(self, start, length):
        addresses = (start + np.arange(length)) % CAPTURE_SAMPLES
        if not self.known[addresses].all():
            raise ValueError(f"segment at {start} of {length} reads samples that were never captured")
        return self.i[addresses], self.q[addresses]


# Replay wipe

def wipe(d_i, d_q, freq):
    phase = (np.arange(len(d_i), dtype=np.uint64) * np.uint64(freq)) & np.uint64(WORD_MASK)
    step = (phase >> np.uint64(29)).astype(np.int64)
    cos = np.asarray(COS, dtype=np.int64)[step]
    sin = np.asarray(SIN, dtype=np.int64)[step]
    d_i = np.asarray(d_i, dtype=np.int64)
    d_q = np.asarray(d_q, dtype=np.int64)
    wiped_i = d_i * cos + d_q * sin
    wiped_q = d_q * cos - d_i * sin
    return (wiped_i + 2) >> 2, (wiped_q + 2) >> 2


# Code

def code_samples(chips, code_rate, count):
    """+1 or -1 for code samples 0 .. count-1 from chip values (0 or 1) and the code NCO."""
    chips = np.asarray(chips, dtype=np.int64)
    numbers = (np.arange(count, dtype=object) * code_rate) // (1 << 32)
    numbers = np.asarray([int(number) % len(chips) for number in numbers], dtype=np.int64)
    return 1 - 2 * chips[numbers]


def period_of(code_length, code_rate):
    if code_rate == 0:
        return 65535
    return min(65535, -(-(code_length << 32) // code_rate))


def fine_period(code_length, code_rate):
    """Code period in decimated samples x 2^PERIOD_FRACTION_BITS, rounded up.

    A clamped period, and the period of a code of length 0, have no fraction.
    """
    whole = period_of(code_length, code_rate) or 1
    if code_length == 0 or code_rate == 0 or -(-(code_length << 32) // code_rate) > 65535:
        return whole << PERIOD_FRACTION_BITS
    return -(-(code_length << (32 + PERIOD_FRACTION_BITS)) // code_rate)


def handoff_period(job):
    """The handoff's code period in input samples x 2^PERIOD_FRACTION_BITS.

    A software job's period is whole. A reacquisition job's comes from its code length and rate.
    """
    job = job.effective()
    if not job.reacq:
        return DECIMATION * job.period_samples << PERIOD_FRACTION_BITS
    return DECIMATION * fine_period(job.code_length, job.code_rate)


# Powers

def pass_powers(memory, segment, code, coherent_length, noncoherent):
    """Powers of the segment's hypotheses, PE 0 first."""
    d_i, d_q = memory.read(segment.start, segment.length)
    out_i, out_q = wipe(d_i, d_q, segment.freq)
    total = coherent_length * noncoherent
    powers = []
    for k in range(segment.hyps):
        part_i = out_i[2 * k:2 * k + total] * code
        part_q = out_q[2 * k:2 * k + total] * code
        sums_i = part_i.reshape(noncoherent, coherent_length).sum(axis=1)
        sums_q = part_q.reshape(noncoherent, coherent_length).sum(axis=1)
        energy = 0
        for value_i, value_q in zip(sums_i, sums_q):
            magnitude_i = min(abs(wrap_signed(int(value_i), COHERENT_BITS)), MAGNITUDE_MAX)
            magnitude_q = min(abs(wrap_signed(int(value_q), COHERENT_BITS)), MAGNITUDE_MAX)
            energy += magnitude_i * magnitude_i + magnitude_q * magnitude_q
        powers.append(min(energy, POWER_MAX))
    return powers


def bin_powers(memory, job, chips, bin_number, num_pe, capture_freq=None):
    """Every hypothesis's power in one bin, j = 0 first."""
    job = job.effective()
    shape = plan(job, num_pe)
    code = code_samples(chips, job.code_rate, shape.total)
    powers = []
    for number in range(shape.passes):
        hyps = min(num_pe, job.hyp_count - number * num_pe)
        segment = Segment(
            start=(2 * (job.hyp_start + number * num_pe)) % CAPTURE_SAMPLES,
            length=shape.total + 2 * (hyps - 1),
            freq=wipe_word(job, bin_number, capture_freq),
            hyps=hyps,
        )
        powers += pass_powers(memory, segment, code, shape.coherent_length, job.noncoherent)
    return powers


# Exhaustive search

@dataclass(frozen=True)
class BinResult:
    bin: int
    best_hyp: int
    best_power: int
    second_hyp: int
    second_power: int

    def as_dict(self):
        return {item.name: getattr(self, item.name) for item in fields(self)}


def hyp_distance(first, second, cycle=None):
    distance = abs(first - second)
    if cycle:
        distance = min(distance, cycle - distance)
    return distance


def search_bin(powers, hyp_start=0, cyclic=False, bin_number=0):
    """Best and runner-up of one bin, by looking at every power.

    The best is the largest power and the runner-up the largest one more than EXCLUSION
    hypotheses away, each with ties to the lowest j. In a cyclic job the distance wraps at the
    hypothesis count. With nothing far enough away the runner-up is power 0 at NO_HYP.
    """
    powers = [int(power) for power in powers]
    cycle = len(powers) if cyclic else None
    best = 0
    for index, power in enumerate(powers):
        if power > powers[best]:
            best = index
    second = None
    for index, power in enumerate(powers):
        if hyp_distance(index, best, cycle) <= EXCLUSION:
            continue
        if second is None or power > powers[second]:
            second = index
    best_hyp = (hyp_start + best) & HYP_MASK
    if second is None:
        return BinResult(bin_number, best_hyp, powers[best], NO_HYP, 0)
    return BinResult(bin_number, best_hyp, powers[best], (hyp_start + second) & HYP_MASK,
                     powers[second])


def search(memory, job, chips, num_pe, capture_freq=None):
    """Bin results of a whole job, bin 0 first.

    `capture_freq` is the word the capture was wiped at, the job's own if None. A reuse job passes
    the word recorded with the capture it runs on.
    """
    job = job.effective()
    cyclic = plan(job, num_pe).cyclic
    return [search_bin(bin_powers(memory, job, chips, number, num_pe, capture_freq), job.hyp_start, cyclic,
                       number)
            for number in range(job.bin_count)]


def job_winner(bins):
    """The largest best power over the bins, the lower bin on a tie."""
    winner = None
    for result in bins:
        if winner is None or result.best_power > winner.best_power:
            winner = result
    return winner


def passes_tests(winner_power, second_power, threshold, ratio):
    return winner_power >= threshold and winner_power * 256 >= ratio * second_power


def handoff_index(s0, hypothesis, period, finish):
    """A = S0 + 10h + round(k x period / 2^PERIOD_FRACTION_BITS), k the smallest that reaches F + 1024.

    `period` is in input samples x 2^PERIOD_FRACTION_BITS, and halves round up.
    """
    base = (s0 + 10 * hypothesis) & INDEX_MASK
    distance = index_diff((finish + HANDOFF_LEAD) & INDEX_MASK, base)
    half = 1 << (PERIOD_FRACTION_BITS - 1)
    k = 0
    if distance > 0:
        # round(k P) >= D exactly when k P >= D x 2^FRAC - half
        k = -(-((distance << PERIOD_FRACTION_BITS) - half) // period)
    return (base + ((k * period + half) >> PERIOD_FRACTION_BITS)) & INDEX_MASK


def handoff_code_rate(code_rate):
    return (code_rate + 2) // DECIMATION


# Reacquisition jobs

@dataclass
class SlotCopy:
    """The fields of a slot's last committed config that a reacquisition job needs."""

    antenna: int = 0
    band: int = 0
    code_src: int = CODE_SRC_MEMORY
    code_index: int = 0
    code_length: int = 0
    lfsr1_init: int = 0
    lfsr2_init: int = 0


def reacq_job(request_slot, carr_freq, code_rate, slot, lane, settings):
    """The job bk_acqq builds from a request, the slot's copy and the reacquisition settings."""
    settings = settings.effective()
    rate = (DECIMATION * code_rate) & WORD_MASK
    period = period_of(slot.code_length, rate)
    bins = settings.bin_count
    center = (carr_freq - ((bins - 1) // 2) * wrap_signed(settings.bin_step, 32)) & WORD_MASK
    return Job(
        stream=2 * slot.antenna + slot.band,
        reacq=1,
        reuse=0,
        code_src=slot.code_src,
        code_lane=lane,
        code_index=slot.code_index,
        code_length=slot.code_length,
        lfsr1_init=slot.lfsr1_init,
        lfsr2_init=slot.lfsr2_init,
        period_samples=period,
        code_rate=rate,
        center_freq=center,
        bin_step=settings.bin_step,
        bin_count=settings.bin_count,
        hyp_start=0,
        hyp_count=-(-period // 2),
        coherent=settings.coherent,
        noncoherent=settings.noncoherent,
        shift=settings.shift,
        capture_freq=carr_freq & WORD_MASK,
        threshold=settings.threshold,
        ratio=settings.ratio,
        target_valid=1,
        target_slot=request_slot,
    )


# Result record

@dataclass
class Record:
    s0: int = 0
    stream: int = 0
    reused: int = 0
    recaptured: int = 0
    reacq: int = 0
    passed: int = 0
    handoff: int = 0
    cancelled: int = 0
    target_slot: int = 0
    target_valid: int = 0
    finish: int = 0
    bin_count: int = 0
    winner_hyp: int = 0
    winner_bin: int = 0
    winner_power: int = 0
    second_hyp: int = 0
    second_power: int = 0
    winner_freq: int = 0
    code_rate: int = 0
    apply_index: int = 0
    job_number: int = 0

    def words(self):
        word0 = (self.s0 | self.stream << 48 | self.reused << 50 | self.recaptured << 51
                 | self.reacq << 52 | self.passed << 53 | self.handoff << 54 | self.cancelled << 55
                 | self.target_slot << 56 | self.target_valid << 63)
        word1 = self.finish | self.bin_count << 48
        word2 = self.winner_hyp | self.winner_bin << 16 | self.winner_power << 32
        word3 = self.second_hyp | self.second_power << 32
        word4 = self.winner_freq | self.code_rate << 32
        return [word0, word1, word2, word3, word4, self.apply_index, self.job_number, 0]

    @classmethod
    def from_words(cls, words):
        word0, word1, word2, word3, word4, word5, word6, _ = words
        return cls(
            s0=word0 & INDEX_MASK,
            stream=(word0 >> 48) & 3,
            reused=(word0 >> 50) & 1,
            recaptured=(word0 >> 51) & 1,
            reacq=(word0 >> 52) & 1,
            passed=(word0 >> 53) & 1,
            handoff=(word0 >> 54) & 1,
            cancelled=(word0 >> 55) & 1,
            target_slot=(word0 >> 56) & 0x7F,
            target_valid=(word0 >> 63) & 1,
            finish=word1 & INDEX_MASK,
            bin_count=(word1 >> 48) & 0x7F,
            winner_hyp=word2 & HYP_MASK,
            winner_bin=(word2 >> 16) & 0x7F,
            winner_power=word2 >> 32,
            second_hyp=word3 & HYP_MASK,
            second_power=word3 >> 32,
            winner_freq=word4 & WORD_MASK,
            code_rate=word4 >> 32,
            apply_index=word5 & INDEX_MASK,
            job_number=word6 & HYP_MASK,
        )

    def as_dict(self):
        return {item.name: getattr(self, item.name) for item in fields(self)}


@dataclass(frozen=True)
class Restart:
    slot: int
    apply_index: int
    carr_freq: int
    code_rate: int


def outcome(job, bins, s0, finish, number, reused, recaptured, cancelled):
    """Record, restart (or None) and events of a finished job from its bin results."""
    job = job.effective()
    winner = job_winner(bins)
    second = bins[winner.bin]
    passed = passes_tests(winner.best_power, second.second_power, job.threshold, job.ratio)
    record = Record(
        s0=s0, stream=job.stream, reused=int(reused), recaptured=int(recaptured), reacq=job.reacq,
        passed=int(passed), cancelled=int(cancelled), target_slot=job.target_slot,
        target_valid=job.target_valid, finish=finish, bin_count=job.bin_count,
        winner_hyp=winner.best_hyp, winner_bin=winner.bin, winner_power=winner.best_power,
        second_hyp=second.second_hyp, second_power=second.second_power,
        winner_freq=bin_freq(job, winner.bin), code_rate=job.code_rate, job_number=number,
    )
    restart = None
    events = []
    target = job.target_slot if job.target_valid else 0
    if passed and job.target_valid and not cancelled:
        record.handoff = 1
        record.apply_index = handoff_index(s0, winner.best_hyp, handoff_period(job), finish)
        restart = Restart(job.target_slot, record.apply_index, record.winner_freq,
                          handoff_code_rate(job.code_rate))
        events.append((EV_HANDOFF, target, number))
    elif passed and job.target_valid:
        events.append((EV_HANDOFF_CANCEL, target, number))
    events.append((EV_ACQ_DONE, target, number | int(passed) << 16))
    return record, restart, events


# Job queue

@dataclass
class Queued:
    job: Job
    queued: int
    cancelled: bool = False
    handed: bool = False


@dataclass
class Request:
    carr_freq: int
    code_rate: int
    queued: int
    cancelled: bool = False


@dataclass
class CaptureRecord:
    valid: bool = False
    stream: int = 0
    length: int = 0
    s0: int = 0
    reacq: bool = False
    capture_freq: int = 0


@dataclass
class Started:
    """A job as it starts: what runs, whether it captures, and the flags of its record."""

    entry: Queued
    number: int
    capture: bool
    reused: bool
    recaptured: bool
    capture_freq: int = 0


class JobQueue:
    """bk_acqq's choices at transaction level: queue, requests, cancellation and reuse.

    The bench calls these methods in the order things happen at the unit's ports, one call per
    event, with the cycle in which the port saw it.
    """

    def __init__(self, slots, slots_per_lane, num_pe, settings=None):
        self.slots = slots
        self.slots_per_lane = slots_per_lane
        self.num_pe = num_pe
        self.settings = settings or Job()
        self.fifo = []
        self.requests = {}
        self.slot_copy = [SlotCopy() for _ in range(slots)]
        self.last_kind = "software"
        self.last_reacq_slot = slots - 1
        self.number = 0
        self.running = None
        self.capture = CaptureRecord()
        self.generation = [0] * slots

    # Inputs, each with the cycle in which bk_acqq sees it. Notices of one cycle go before a
    # request of that cycle, and before a handoff decision of that cycle.

    def push(self, job, cycle):
        if len(self.fifo) >= JOB_DEPTH:
            return False
        self.fifo.append(Queued(replace(job, reacq=0), cycle))
        return True

    def request(self, slot, carr_freq, code_rate, cycle, generation):
        """A request carrying the generation that the tail read. Returns whether it was kept.

        A request whose generation differs from the slot's present one is dropped, because a restart
        written since the read answers the loss.
        """
        if (generation & GEN_MASK) != self.generation[slot]:
            return False
        # A merged request queues the job again, so earlier notices no longer cancel it
        self.requests[slot] = Request(carr_freq, code_rate, cycle)
        return True

    def commit(self, slot, pair, start, first, cycle):
        """A commit notice, `first` being a SlotCopy of its first config. Its restart, if any, has a
        notice of its own."""
        self.slot_copy[slot] = first
        self._touch({slot, slot + 1} if pair else {slot}, cycle)

    def restart_notice(self, slot, pair, generation, cycle):
        """A restart written by bk_corr (a commit with start or a handoff), seen one cycle later."""
        self.generation[slot] = generation & GEN_MASK
        touched = {slot, slot + 1} if pair else {slot}
        self._touch(touched, cycle)
        for target in touched:
            request = self.requests.get(target)
            if request is not None and cycle > request.queued:
                del self.requests[target]

    def handoff_decided(self, cycle):
        """The running job's cancel decision was taken in `cycle`. A later notice leaves it alone."""
        if self.running is not None:
            self.running.handed = True

    def handoff_taken(self, cycle):
        """The running job's restart was taken. Its own restart notice comes later and touches others only."""
        if self.running is not None:
            self.running.handed = True

    def _touch(self, touched, cycle):
        entries = list(self.fifo)
        if self.running is not None and not self.running.handed:
            entries.append(self.running)
        for entry in entries:
            if entry.job.target_valid and entry.job.target_slot in touched and cycle > entry.queued:
                entry.cancelled = True
        for slot, request in self.requests.items():
            if slot in touched and cycle > request.queued:
                request.cancelled = True

    # Choices

    def pending_requests(self, lost_map, cycle=None):
        return sorted(slot for slot, request in self.requests.items() if (lost_map >> slot) & 1
                      and (cycle is None or request.queued + REQUEST_CHOICE_DELAY <= cycle))

    def next_kind(self, lost_map, cycle=None):
        software = bool(self.fifo)
        reacq = bool(self.pending_requests(lost_map, cycle))
        if software and reacq:
            return "reacq" if self.last_kind == "software" else "software"
        if software:
            return "software"
        if reacq:
            return "reacq"
        return None

    def start(self, lost_map, cycle=None):
        """Starts the next job at the end of `cycle`, or returns None when nothing waits."""
        kind = self.next_kind(lost_map, cycle)
        if kind is None:
            return None
        if kind == "software":
            entry = self.fifo.pop(0)
        else:
            pending = self.pending_requests(lost_map, cycle)
            slot = min(pending, key=lambda s: (s - self.last_reacq_slot - 1) % self.slots)
            request = self.requests.pop(slot)
            job = reacq_job(slot, request.carr_freq, request.code_rate, self.slot_copy[slot],
                            slot // self.slots_per_lane, self.settings)
            entry = Queued(job, request.queued, request.cancelled)
            self.last_reacq_slot = slot
        self.last_kind = kind
        job = entry.job.effective()
        length = plan(job, self.num_pe).capture_length
        reusable = (self.capture.valid and not self.capture.reacq and self.capture.stream == job.stream
                    and self.capture.length >= length)
        reuse = bool(job.reuse) and not job.reacq and reusable
        started = Started(entry, self.number, capture=not reuse, reused=reuse,
                          recaptured=bool(job.reuse) and not job.reacq and not reuse)
        self.number = (self.number + 1) & HYP_MASK
        self.running = entry
        if started.capture:
            self.capture = CaptureRecord(valid=False, stream=job.stream, length=length,
                                         reacq=bool(job.reacq), capture_freq=job.capture_freq & WORD_MASK)
        started.capture_freq = self.capture.capture_freq
        return started

    def capture_done(self, s0):
        self.capture.valid = True
        self.capture.s0 = s0

    def finish(self):
        entry, self.running = self.running, None
        return entry

"""Drivers and checks of the bk_acq bench, shared by its tests."""

import random
from dataclasses import dataclass, field

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from bk_model import acq
from bk_model import signal as signals
from structs import Package
from tbutil import start_from_random_state

NUM_PE = 16
CLOCK_NS = 2
PACKAGE = Package()
JOB = PACKAGE["bk_acq_job_t"]
BIN = PACKAGE["bk_acq_bin_t"]
COPY_CYCLES = 150

# Outputs that must be low while in reset and in the first cycle after it
RESET_LOW = ("search_ready", "segment_valid", "bin_valid", "result_rsp_valid")


def to_int(handle):
    return int(handle.value)


def code_values(chips, code_rate, numbers):
    """+1 or -1 of code samples at any sample numbers, negative ones too, from the code NCO."""
    chips = np.asarray(chips, dtype=np.int64)
    out = np.empty(len(numbers), dtype=np.int64)
    for position, number in enumerate(numbers):
        out[position] = 1 - 2 * chips[(int(number) * code_rate >> 32) % len(chips)]
    return out


def exact_rate(code_length, period):
    """A code rate that makes the code period exactly `period` decimated samples."""
    rate = -(-(code_length << 32) // period)
    assert acq.period_of(code_length, rate) == period
    return rate


def planted(rng, count, chips, code_rate, hypothesis, amplitude, freq_word=0, noise=1.0, offset=0.0):
    """Decimated samples holding the code started at sample 2h (plus `offset`) on a carrier."""
    numbers = np.arange(count)
    code = code_values(chips, code_rate, np.floor(numbers - 2 * hypothesis - offset).astype(np.int64))
    phase = 2 * np.pi * ((numbers * freq_word) % (1 << 32)) / 2**32
    value = amplitude * code * np.exp(1j * phase)
    value = value + noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    d_i = np.clip(np.rint(value.real), -8, 7).astype(np.int64)
    d_q = np.clip(np.rint(value.imag), -8, 7).astype(np.int64)
    return d_i, d_q


@dataclass
class Measured:
    """Timing of one search as the bench logs saw it, in cycles."""

    accepted: int
    segments: list = field(default_factory=list)
    bins: list = field(default_factory=list)


class AcqBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.memory = acq.CaptureMemory()
        self.chips = None
        self.written_bins = {}
        self.num_pe = NUM_PE

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await start_from_random_state(dut, ["clk"], ["rst_n"])
        dut.search_valid.value = 0
        dut.search_job.value = 0
        dut.search_coherent.value = 0
        dut.search_total.value = 0
        dut.search_cyclic.value = 0
        dut.result_req_valid.value = 0
        dut.result_req_bin.value = 0
        dut.code_table.value = 0
        dut.copy_cycles.value = COPY_CYCLES
        dut.segment_gap.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        self.num_pe = to_int(dut.pe_count)

    # Stimulus

    def load_capture(self, d_i, d_q, base=0):
        d_i = np.asarray(d_i, dtype=np.int64)
        d_q = np.asarray(d_q, dtype=np.int64)
        count = len(d_i)
        addresses = (base + np.arange(count)) % acq.CAPTURE_SAMPLES
        memory = self.dut.capture_mem
        for address, value_i, value_q in zip(addresses, d_i, d_q):
            memory[int(address)].value = ((int(value_i) & 15) << 4) | (int(value_q) & 15)
        self.memory.i[addresses] = d_i
        self.memory.q[addresses] = d_q
        self.memory.known[addresses] = True

    def load_code(self, chips):
        chips = [int(chip) & 1 for chip in chips]
        word = 0
        for number, chip in enumerate(chips):
            word |= chip << number
        self.dut.code_table.value = word
        self.chips = chips

    # Searches

    async def transfer(self, ready, limit=400_000):
        """Waits, from a falling edge with valid driven, for the rising edge that takes it.

        Returns the cycle of the transfer and ends at the falling edge after it. Ready is read in
        the middle of the cycle, because the simulator shows flops already updated at a rising edge.
        """
        for _ in range(limit):
            await ReadOnly()
            if ready.value == 1:
                cycle = to_int(self.dut.cycle)
                await FallingEdge(self.dut.clk)
                return cycle
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"{ready._name} stayed low for {limit} cycles")

    async def search(self, job, hold_cycles=0):
        """Runs one search to its last bin and returns the measured timing."""
        dut = self.dut
        job = job.effective()
        shape = acq.plan(job, self.num_pe)
        await FallingEdge(dut.clk)
        segments_before = to_int(dut.segment_count)
        bins_before = to_int(dut.bin_count)
        dut.search_job.value = JOB.pack(**job.as_dict())
        dut.search_coherent.value = shape.coherent_length
        dut.search_total.value = shape.total
        dut.search_cyclic.value = int(shape.cyclic)
        dut.search_valid.value = 1
        accepted = await self.transfer(dut.search_ready)
        dut.search_valid.value = 0

        await ClockCycles(dut.clk, 8)
        self.check_code_outputs(job)

        expected_bins = job.bin_count
        while (to_int(dut.bin_count) - bins_before) % 1024 < expected_bins:
            await ClockCycles(dut.clk, 32)
        await ClockCycles(dut.clk, 8)
        return self.read_logs(accepted, segments_before, bins_before, job)

    def check_code_outputs(self, job):
        dut = self.dut
        seen = {
            "code_src": to_int(dut.code_src),
            "code_index": to_int(dut.code_index),
            "code_length": to_int(dut.code_length),
        }
        wanted = {"code_src": job.code_src, "code_index": job.code_index, "code_length": job.code_length}
        if job.code_src == acq.CODE_SRC_GOLD:
            seen["lfsr1_init"] = to_int(dut.lfsr1_init)
            seen["lfsr2_init"] = to_int(dut.lfsr2_init)
            wanted["lfsr1_init"] = job.lfsr1_init
            wanted["lfsr2_init"] = job.lfsr2_init
        assert seen == wanted, f"code source settings {seen}, expected {wanted}"

    def read_logs(self, accepted, segments_before, bins_before, job):
        dut = self.dut
        measured = Measured(accepted)
        segment_count = (to_int(dut.segment_count) - segments_before) % 1024
        for offset in range(segment_count):
            number = (segments_before + offset) % 1024
            measured.segments.append({
                "start": to_int(dut.log_segment_start[number]),
                "length": to_int(dut.log_segment_length[number]),
                "freq": to_int(dut.log_segment_freq[number]),
                "min_cycles": to_int(dut.log_segment_min[number]),
                "taken": to_int(dut.log_taken_cycle[number]),
                "first": to_int(dut.log_first_cycle[number]),
                "last": to_int(dut.log_last_cycle[number]),
            })
        bin_count = (to_int(dut.bin_count) - bins_before) % 1024
        for offset in range(bin_count):
            number = (bins_before + offset) % 1024
            fields = BIN.unpack(to_int(dut.log_bin[number]))
            measured.bins.append({
                "result": acq.BinResult(**fields),
                "last": to_int(dut.log_bin_last[number]),
                "cycle": to_int(dut.log_bin_cycle[number]),
            })
        return measured

    # Checks

    def expected(self, job):
        return acq.search(self.memory, job, self.chips, self.num_pe)

    def check(self, job, measured, label=""):
        """Segments, bins and flags of one search against the model; returns the model's bins."""
        dut = self.dut
        job = job.effective()
        errors = []

        wanted_segments = acq.segments(job, self.num_pe)
        seen_segments = [(seen["start"], seen["length"], seen["freq"], seen["min_cycles"])
                         for seen in measured.segments]
        minimum = acq.min_segment_cycles(self.num_pe)
        wanted = [(s.start, s.length, s.freq, minimum) for s in wanted_segments]
        if seen_segments != wanted:
            errors.append(f"segments {seen_segments[:6]} (of {len(seen_segments)}), "
                          f"expected {wanted[:6]} (of {len(wanted)})")

        expected = self.expected(job)
        seen = [entry["result"] for entry in measured.bins]
        for number, want in enumerate(expected):
            got = seen[number] if number < len(seen) else None
            if got != want:
                errors.append(f"bin {number}: {got}, expected {want}")
        if len(seen) != len(expected):
            errors.append(f"{len(seen)} bin results, expected {len(expected)}")
        lasts = [entry["last"] for entry in measured.bins]
        if lasts != [0] * (len(lasts) - 1) + [1]:
            errors.append(f"bin_last flags {lasts}")

        if to_int(dut.code_during_copy):
            errors.append("the code source was stepped while the copy was busy")
        if to_int(dut.segment_dropped):
            errors.append("a segment request changed or dropped before it was taken")
        if job.code_src == acq.CODE_SRC_MEMORY:
            if not to_int(dut.copy_seen):
                errors.append("no code copy for a memory code")
            elif (to_int(dut.copy_lane), to_int(dut.copy_code)) != (job.code_lane, job.code_index):
                errors.append(f"copy of lane {to_int(dut.copy_lane)} code {to_int(dut.copy_code)}, "
                              f"expected lane {job.code_lane} code {job.code_index}")
        for result in expected:
            self.written_bins[result.bin] = result
        assert not errors, f"{label}: " + "; ".join(errors)
        return expected

    async def read_result(self, bin_number):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.result_req_valid.value = 1
        dut.result_req_bin.value = bin_number
        await FallingEdge(dut.clk)
        dut.result_req_valid.value = 0
        if dut.result_rsp_valid.value == 1:
            raise AssertionError(f"result response for bin {bin_number} came one cycle after the request")
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert dut.result_rsp_valid.value == 1, f"no result response two cycles after reading bin {bin_number}"
        value = BIN.unpack(to_int(dut.result_rsp))
        await FallingEdge(dut.clk)
        return acq.BinResult(**value)

    async def check_result_file(self, bins=range(acq.MAX_BINS)):
        for number in bins:
            got = await self.read_result(number)
            want = self.written_bins.get(number, acq.BinResult(0, 0, 0, 0, 0))
            assert got == want, f"result file bin {number}: {got}, expected {want}"


# Job makers

def gold_code(rng, degree=7):
    taps1, taps2 = signals.GOLD_PAIRS[degree]
    init1 = rng.randrange(1, 1 << degree)
    init2 = rng.randrange(1, 1 << degree)
    length = (1 << degree) - 1
    bits = signals.gold_bits(degree, taps1, taps2, init1, init2, length)
    return bits, init1, init2


def memory_chips(rng, length):
    return [rng.randrange(2) for _ in range(length)]


def random_job(rng, hyp_limit=48, span_limit=3000):
    """A random job and its code, small enough for the bench, with LC of at least 128."""
    source = rng.choice((acq.CODE_SRC_GOLD, acq.CODE_SRC_MEMORY))
    if source == acq.CODE_SRC_GOLD:
        chips, init1, init2 = gold_code(rng)
    else:
        chips, init1, init2 = memory_chips(rng, rng.randrange(8, 200)), 0, 0
    length = len(chips)
    rate = rng.choice((1 << 30, 1 << 31, rng.randrange(1 << 29, 3 << 30)))
    period = acq.period_of(length, rate)
    coherent = max(1, -(-128 // period)) + rng.randrange(0, 2)
    while coherent * period > 1400:
        rate = min(rate * 2, (1 << 32) - 1)
        period = acq.period_of(length, rate)
        coherent = max(1, -(-128 // period))
    noncoherent = rng.randrange(1, 4)
    while noncoherent > 1 and noncoherent * coherent * period > 2000:
        noncoherent -= 1
    hyp_count = rng.choice((rng.randrange(1, 6), rng.randrange(6, hyp_limit)))
    job = acq.Job(
        code_src=source,
        code_lane=rng.randrange(4),
        code_index=rng.randrange(14) if source == acq.CODE_SRC_MEMORY else rng.randrange(16),
        code_length=length,
        lfsr1_init=init1,
        lfsr2_init=init2,
        period_samples=period,
        code_rate=rate,
        center_freq=rng.randrange(1 << 32),
        bin_step=rng.randrange(1 << 32),
        bin_count=rng.randrange(1, 4),
        hyp_start=rng.randrange(0, 60),
        hyp_count=hyp_count,
        coherent=coherent,
        noncoherent=noncoherent,
        shift=rng.randrange(8),
        capture_freq=rng.randrange(1 << 32),
    )
    return job, chips

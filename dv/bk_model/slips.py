"""Dump-level pair correlator with slip and blockage faults."""

import math
from dataclasses import dataclass, field

import numpy as np

from .loopfloat import (L1_HZ, L5_HZ, SAMPLE_RATE, Baseline, Truth, chip_rate_to_word,
                        hz_to_word, triangle)

WORD = 1 << 32
REL_MASK = (1 << 48) - 1
INDEX_MASK = (1 << 48) - 1
ACC_MAX = (1 << 31) - 1

BANDS = {
    # band: carrier, chip rate, code length
    "L1": (L1_HZ, 1.023e6, 1023),
    "L5": (L5_HZ, 10.23e6, 10230),
}


def geometric(phase, rate, count):
    """Sum of exp(2 pi j (phase + rate k)) for k = 0 .. count - 1."""
    if count <= 0:
        return 0j
    step = 2j * math.pi * rate
    if abs(rate * count) < 1e-9:
        return count * np.exp(2j * math.pi * phase)
    return np.exp(2j * math.pi * phase) * (1 - np.exp(step * count)) / (1 - np.exp(step))


@dataclass
class Ramp:
    """Extra relative phase of the secondary antenna: `cycles` added linearly over `length`."""

    start: int
    length: int
    cycles: float

    def at(self, k):
        if k <= self.start:
            return 0.0
        if k >= self.start + self.length:
            return self.cycles
        return self.cycles * (k - self.start) / self.length


@dataclass
class PairChannel:
    """NCOs of one master-slave pair and the dumps they produce against the truth.

    Within a stretch of samples where every NCO word and fault profile is constant, the
    carrier, relative and code errors are linear in time, so each correlator sum is a geometric
    series and no samples are made. Truth comes from the floating-point model's Truth and
    Baseline, and noise is added per dump as in its correlator.
    """

    truth: Truth
    seed: int = 1
    start: int = 0
    noise_sigma: float = 2.5
    gain: float = 31.0
    spacing: float = 0.5
    ramps: list = field(default_factory=list)
    blockages: list = field(default_factory=list)
    rel_freq_error: float = 0.0

    def __post_init__(self):
        self.rng = np.random.default_rng(self.seed)
        self.index = self.start
        self.carr_freq = hz_to_word(self.truth.frequency(self.start / SAMPLE_RATE))
        self.code_rate = chip_rate_to_word(
            self.truth.chip_rate * (1 + self.truth.doppler / self.truth.carrier))
        t0 = self.start / SAMPLE_RATE
        rate = (self.truth.relative_phase(t0 + 1e-3) - self.truth.relative_phase(t0 - 1e-3)) / 2e-3
        self.rel_freq = hz_to_word(float(rate) + self.rel_freq_error)
        self.carr_phase = int(round((self.truth.carrier_phase(t0) % 1.0) * WORD))
        self.rel_phase = 0
        code0 = self.truth.code(t0) % self.truth.code_length
        if code0 > self.truth.code_length - 1e-3:
            code0 = 0.0
        self.code_phase = int(round(code0 * WORD))
        self.pending = None

    # Truth

    def rel_truth(self, k):
        """Secondary minus primary signal phase at sample k, faults included (cycles)."""
        value = float(self.truth.relative_phase(k / SAMPLE_RATE))
        for ramp in self.ramps:
            value += ramp.at(k)
        return value

    def blocked(self, k):
        return any(begin <= k < end for begin, end in self.blockages)

    def rel_nco(self):
        """Relative NCO phase in cycles at the current sample, signed."""
        value = self.rel_phase & REL_MASK
        if value >> 47:
            value -= 1 << 48
        return value / WORD

    def offset(self):
        """Relative NCO minus truth at the current sample: an integer once the slave is locked."""
        return self.rel_nco() - self.rel_truth(self.index)

    # Faults

    def jump(self, cycles):
        """A receiver-side fault: the relative phase register moves by whole cycles."""
        self.rel_phase = (self.rel_phase + (cycles << 32)) & REL_MASK

    # Updates

    def update(self, update):
        self.pending = dict(update)

    def _apply(self):
        pending = self.pending
        self.carr_freq = pending["carr_freq"]
        self.code_rate = pending["code_rate"]
        self.rel_freq = pending["rel_freq"]
        step = pending["rel_phase_step"]
        self.pending = None
        return step

    # Dumps

    def _breaks(self, begin, end):
        points = {begin, end}
        for ramp in self.ramps:
            points.update((ramp.start + 1, ramp.start + ramp.length))
        for low, high in self.blockages:
            points.update((low, high))
        return sorted(p for p in points if begin <= p <= end)

    def next_dump(self, periods=1):
        truth = self.truth
        target = periods * truth.code_length * WORD
        start = self.index

        if self.pending is not None and self.pending["apply_index"] <= start:
            step = self._apply()
            self.rel_phase = (self.rel_phase + step) & REL_MASK
        apply_at = None if self.pending is None else self.pending["apply_index"]

        # Length of the integration from the code NCO, with the update's rate after its sample
        if apply_at is None:
            length = -(-(target - self.code_phase) // self.code_rate)
        else:
            first = apply_at - start
            reached = self.code_phase + first * self.code_rate
            if reached >= target:
                length = -(-(target - self.code_phase) // self.code_rate)
            else:
                length = first + -(-(target - reached) // self.pending["code_rate"])
        end = start + length

        edges = self._breaks(start, end)
        if apply_at is not None and start < apply_at < end:
            edges = sorted(set(edges) | {apply_at})

        amp = self.gain * self.noise_sigma * math.sqrt(2.0 * 10.0 ** (truth.cn0 / 10.0) / SAMPLE_RATE)
        slave_amp = self.gain * self.noise_sigma * math.sqrt(
            2.0 * 10.0 ** (truth.slave_cn0 / 10.0) / SAMPLE_RATE)
        early = prompt = late = slave = 0j
        carr = self.carr_phase
        code = self.code_phase
        rel = self.rel_phase
        mid_t = (start + length / 2) / SAMPLE_RATE
        sign = float(truth.symbol_sign(np.array([truth.code(mid_t)]))[0])

        for low, high in zip(edges[:-1], edges[1:]):
            count = high - low
            if count <= 0:
                continue
            step = 0
            if apply_at is not None and low == apply_at:
                step = self._apply()
            t_low, t_high = low / SAMPLE_RATE, high / SAMPLE_RATE
            nco_low = carr / WORD
            nco_high = (carr + self.carr_freq * count) / WORD
            err_low = truth.carrier_phase(t_low) - nco_low
            err_high = truth.carrier_phase(t_high) - nco_high
            base = math.floor(err_low)
            rate = (err_high - err_low) / count

            tau = (code + self.code_rate * count / 2) / WORD - truth.code((t_low + t_high) / 2)
            tau -= truth.code_length * round(tau / truth.code_length)
            tri = [triangle(tau + self.spacing), triangle(tau), triangle(tau - self.spacing)]
            master = geometric(err_low - base, rate, count)
            early += amp * sign * tri[0] * master
            prompt += amp * sign * tri[1] * master
            late += amp * sign * tri[2] * master

            if not self.blocked(low):
                rel_low = self._signed(rel) / WORD
                rel_high = self._signed(rel + self.rel_freq * count + step) / WORD
                s_low = err_low + self.rel_truth(low) - rel_low
                s_high = err_high + self.rel_truth(high) - rel_high
                # The step lands after the first sample of the stretch
                s_rate = (s_high - s_low + step / WORD) / count if count > 1 else 0.0
                first = np.exp(2j * math.pi * (s_low - base))
                rest = geometric(s_low - base + s_rate - step / WORD, s_rate, count - 1) \
                    if step else geometric(s_low - base + s_rate, s_rate, count - 1)
                slave += slave_amp * sign * tri[1] * (first + rest)

            carr += self.carr_freq * count
            code += self.code_rate * count
            rel = (rel + self.rel_freq * count + step) & REL_MASK

        sigma = self.gain * self.noise_sigma * math.sqrt(length)
        d = self.spacing
        offsets = np.array([d, 0.0, -d])
        cov = triangle(offsets[:, None] - offsets[None, :])
        factor = np.linalg.cholesky(cov + 1e-12 * np.eye(3))
        real = factor @ self.rng.standard_normal(3)
        imag = factor @ self.rng.standard_normal(3)
        noise = sigma * (real + 1j * imag)
        early += noise[0]
        prompt += noise[1]
        late += noise[2]
        slave += sigma * complex(*self.rng.standard_normal(2))

        dump_index = end - 1
        self.carr_phase = carr
        self.code_phase = code - target
        self.rel_phase = rel
        self.index = end

        def q(value):
            return (int(np.clip(round(value.real), -ACC_MAX - 1, ACC_MAX)),
                    int(np.clip(round(value.imag), -ACC_MAX - 1, ACC_MAX)))

        ei, eq = q(early)
        pi, pq = q(prompt)
        li, lq = q(late)
        si, sq = q(slave)
        return {
            "index": dump_index & INDEX_MASK, "periods": periods, "samples": length,
            "early_i": ei, "early_q": eq, "prompt_i": pi, "prompt_q": pq,
            "late_i": li, "late_q": lq, "slave_i": si, "slave_q": sq,
            "carr_freq": self._signed32(self.carr_freq),
            "code_rate": self.code_rate & 0xFFFFFFFF,
            "rel_freq": self._signed32(self.rel_freq),
        }

    @staticmethod
    def _signed(value):
        value &= REL_MASK
        return value - (1 << 48) if value >> 47 else value

    @staticmethod
    def _signed32(value):
        value &= 0xFFFFFFFF
        return value - (1 << 32) if value >> 31 else value


def satellite(band, cn0, seed, start=0, yaw_rate=30.0, length=2.0, doppler=1500.0,
              data=True, heading=0.0, azimuth=None, elevation=None, offset=0.0,
              rel_freq_error=0.5):
    """A pair channel on one band of a satellite seen on a turning baseline.

    The NCOs start on the truth, with the code at chip 0 at the start sample so the first
    dump holds a whole period, and the relative word within rel_freq_error hertz of the truth.
    """
    carrier, chip_rate, code_length = BANDS[band]
    rng = np.random.default_rng(seed)
    azimuth = float(rng.uniform(0, 360)) if azimuth is None else azimuth
    elevation = float(rng.uniform(15, 70)) if elevation is None else elevation
    baseline = Baseline(length=length, yaw_rate=yaw_rate, heading=heading, azimuth=azimuth,
                        elevation=elevation, wavelength=299_792_458.0 / carrier, offset=offset)
    symbols = rng.integers(0, 2, 4096) if data else None
    doppler = doppler * carrier / L1_HZ
    t0 = start / SAMPLE_RATE
    code_rate = chip_rate * (1 + doppler / carrier)
    truth = Truth(doppler=doppler, phase=float(rng.uniform(0, 1)), code_phase=-code_rate * t0,
                  chip_rate=chip_rate, carrier=carrier, code_length=code_length, cn0=cn0,
                  symbol_periods=20, symbols=symbols, baseline=baseline)
    error = rel_freq_error * float(rng.uniform(-1, 1))
    return PairChannel(truth=truth, seed=seed + 1000, start=start, rel_freq_error=error)


def band_ratio_word(carrier0, carrier1):
    """BAND_RATIO: band 0 wavelength over band 1 wavelength, unsigned 2.30."""
    return int(round(carrier1 / carrier0 * (1 << 30)))


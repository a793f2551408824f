"""Pull-in sweep of the loop bench: signals, loop sets, the lock rule and the pull-in figures."""

import math
import random
from dataclasses import dataclass

import numpy as np

from bk_model import integ
from bk_model import loop as lm
from bk_model.loopfloat import L1_HZ, L5_HZ, Correlator, Truth, chip_rate_to_word, hz_to_word, wrap_half

# Pull-in figures of the loop specification
DOPPLER_ERROR = {"1ms": 100.0, "short": 100.0}
TRACK_WITHIN = {"1ms": 250, "short": 100}
TRACK_DUMPS = 200
COSTAS_LIMIT_DEGREES = 6.0

DOPPLERS = tuple(range(-5000, 5001, 500)) + (2460,)
SUBSET = (-5000, 2460, 5000)


@dataclass(frozen=True)
class Signal:
    chip_rate: float
    code_length: int
    carrier: float
    cn0: float
    design: lm.LoopDesign


def design(period, integration, chip_rate, carrier):
    return lm.LoopDesign(integration=integration, chip_rate=chip_rate, carrier=carrier,
                         **lm.PULL_IN_DESIGNS[period])


# The short codes of the top-level scenarios, at the SNR per dump of 45 dB-Hz at 1 ms
SHORT_CN0 = 45.0 + 10 * math.log10(1e-3 * 8.184e6 / 254)

SIGNALS = {
    (0, "1ms"): Signal(1.023e6, 1023, L1_HZ, 45.0, design("1ms", 1e-3, 1.023e6, L1_HZ)),
    (1, "1ms"): Signal(10.23e6, 10230, L5_HZ, 45.0, design("1ms", 1e-3, 10.23e6, L5_HZ)),
    (0, "short"): Signal(4.092e6, 127, L1_HZ, SHORT_CN0, design("short", 127 / 4.092e6, 4.092e6, L1_HZ)),
    (1, "short"): Signal(8.184e6, 254, L5_HZ, SHORT_CN0, design("short", 254 / 8.184e6, 8.184e6, L5_HZ)),
}


def sets_of(band, period):
    """Pull-in and tracking words of one signal."""
    words = lm.coefficient_set(SIGNALS[band, period].design)
    return words, lm.tracking_twin(words)


class LockRule:
    """PULL_IN to TRACK of a master as the integrity manager decides it, on a clean signal.

    Only the phase-lock average and the frequency count take part, because a clean dump is
    never degraded and never drops in power.
    """

    def __init__(self, thresholds=integ.DEFAULT_THRESHOLDS):
        self.thresholds = thresholds
        self.average = None
        self.count = 0
        self.frequency = False

    def locked(self, carr_disc, freq_disc):
        t = self.thresholds
        pli = integ.PT[min(abs(carr_disc) >> 8, 63)]
        self.average = pli if self.average is None else self.average + ((pli - self.average) >> t.pli_shift)
        self.count = min(self.count + 1, 255) if abs(freq_disc) <= t.freq_lock else 0
        self.frequency = self.frequency or self.count >= t.freq_dumps
        return self.average >= t.pli_lock and self.frequency


@dataclass
class Point:
    band: int
    period: str
    doppler: float
    error: float
    phase: float
    seed: int

    @property
    def name(self):
        return f"band {self.band} {self.period} {self.doppler:+.0f} Hz"


def points(period, dopplers, seed):
    """One point per band and Doppler, the Doppler error at the figure's edge with alternating sign."""
    rng = random.Random(seed)
    found = []
    for band in (0, 1):
        for number, doppler in enumerate(dopplers):
            sign = 1 if number % 2 == 0 else -1
            found.append(Point(band, period, float(doppler), sign * DOPPLER_ERROR[period], rng.random(),
                               rng.randrange(1 << 30)))
    return found


def correlator(point):
    signal = SIGNALS[point.band, point.period]
    truth = Truth(doppler=point.doppler, phase=point.phase, chip_rate=signal.chip_rate, carrier=signal.carrier,
                  code_length=signal.code_length, cn0=signal.cn0)
    start = point.doppler + point.error
    return Correlator(truth, seed=point.seed, carr_freq=hz_to_word(start),
                      code_rate=chip_rate_to_word(signal.chip_rate * (1 + start / signal.carrier)))


def costas_degrees(dump):
    return 360.0 * wrap_half(2 * dump.phase_error) / 2


@dataclass
class Outcome:
    point: Point
    track_at: int | None
    mean_error: float | None

    def problems(self):
        limit = TRACK_WITHIN[self.point.period]
        if self.track_at is None:
            return [f"{self.point.name}: no TRACK within {limit} dumps"]
        if self.mean_error > COSTAS_LIMIT_DEGREES:
            return [f"{self.point.name}: mean Costas error {self.mean_error:.2f} degrees over {TRACK_DUMPS} "
                    f"dumps, limit {COSTAS_LIMIT_DEGREES}"]
        return []

    def line(self):
        track = "none" if self.track_at is None else f"{self.track_at}"
        error = "-" if self.mean_error is None else f"{self.mean_error:.2f}"
        return (f"{self.point.name}: error {self.point.error:+.0f} Hz, TRACK after dump {track}, "
                f"mean Costas error {error} degrees")


async def run_point(point, step):
    """Pull-in then track. step(dump index, mode) runs one dump and returns (dump, carr_disc, freq_disc)."""
    rule = LockRule()
    mode = lm.LOOP_PULL_IN
    track_at = None
    errors = []
    for count in range(TRACK_WITHIN[point.period] + TRACK_DUMPS):
        dump, carr_disc, freq_disc = await step(count, mode)
        if mode == lm.LOOP_TRACK:
            errors.append(abs(costas_degrees(dump)))
            if len(errors) == TRACK_DUMPS:
                break
        elif rule.locked(carr_disc, freq_disc):
            track_at = count + 1
            mode = lm.LOOP_TRACK
        elif count + 1 >= TRACK_WITHIN[point.period]:
            break
    return Outcome(point, track_at, float(np.mean(errors)) if errors else None)

"""Spreading codes and sampled IF signals for two antennas and two bands."""

from dataclasses import dataclass, field

import numpy as np

SAMPLE_RATE = 20.46e6
SPEED_OF_LIGHT = 299_792_458.0
NUM_ANTENNAS = 2
NUM_BANDS = 2
NUM_STREAMS = NUM_ANTENNAS * NUM_BANDS
SAMPLE_MIN = -8
SAMPLE_MAX = 7


def stream_index(antenna, band):
    return NUM_BANDS * antenna + band


# Spreading codes
#
# A register of n stages holds x[n-1:0] and outputs x[0]. Each step shifts
# right and feeds the parity of x & taps into x[n-1]. The chip is +1 for
# bit 0 and -1 for bit 1.

def reverse_bits(value, width):
    return int(f"{value:0{width}b}"[::-1], 2)


def taps_from_polynomial(exponents, degree):
    """Taps for the characteristic polynomial 1 + sum of x^k over the exponents."""
    mask = 0
    for exponent in exponents:
        mask |= 1 << (degree - exponent)
    return mask


GOLD_PAIRS = {
    7: (taps_from_polynomial([3, 7], 7), taps_from_polynomial([1, 2, 3, 7], 7)),
    10: (taps_from_polynomial([3, 10], 10), taps_from_polynomial([2, 3, 6, 8, 9, 10], 10)),
    13: (taps_from_polynomial([9, 10, 12, 13], 13),
         taps_from_polynomial([1, 3, 4, 6, 7, 8, 12, 13], 13)),
}


def parity(value):
    return bin(value).count("1") & 1


def lfsr_step(degree, taps, state):
    return (state >> 1) | (parity(state & taps) << (degree - 1))


def lfsr_bits(degree, taps, state, count):
    bits = np.empty(count, dtype=np.uint8)
    for n in range(count):
        bits[n] = state & 1
        state = lfsr_step(degree, taps, state)
    return bits


def gold_bits(degree, taps1, taps2, init1, init2, length, reset_count=0):
    """Return one code period, both registers starting from their initial states.

    The first register is reloaded with init1 every reset_count chips when
    reset_count is non-zero, which is how a code longer than the shorter
    register's period is cut (10,230 chips from an 8,190-chip register).
    """
    if init1 == 0 or init2 == 0:
        raise ValueError("an LFSR initial state of zero never leaves zero")
    mask = (1 << degree) - 1
    state1 = init1 & mask
    state2 = init2 & mask
    bits = np.empty(length, dtype=np.uint8)
    for n in range(length):
        if reset_count and n and n % reset_count == 0:
            state1 = init1 & mask
        bits[n] = (state1 ^ state2) & 1
        state1 = lfsr_step(degree, taps1, state1)
        state2 = lfsr_step(degree, taps2, state2)
    return bits


def gold_code(degree, taps1, taps2, init1, init2, length, reset_count=0):
    bits = gold_bits(degree, taps1, taps2, init1, init2, length, reset_count)
    return bits_to_chips(bits)


def memory_code(length, seed):
    rng = np.random.default_rng(seed)
    return bits_to_chips(rng.integers(0, 2, size=length, dtype=np.uint8))


def bits_to_chips(bits):
    return (1 - 2 * np.asarray(bits, dtype=np.int8)).astype(np.int8)


def chips_to_bits(chips):
    return (np.asarray(chips) < 0).astype(np.uint8)


def pack_code_words(chips, word_chips=32):
    """Pack chips into words with chip n in bit n % word_chips of word n // word_chips."""
    bits = chips_to_bits(chips)
    words = []
    for start in range(0, len(bits), word_chips):
        word = 0
        for offset, bit in enumerate(bits[start:start + word_chips]):
            word |= int(bit) << offset
        words.append(word)
    return words


@dataclass
class CodeSpec:
    """A code as software loads it, with enough to rebuild the chips."""

    source: str
    length: int
    degree: int = 0
    taps1: int = 0
    taps2: int = 0
    init1: int = 0
    init2: int = 0
    reset_count: int = 0
    seed: int = 0

    def chips(self):
        if self.source == "gold":
            return gold_code(self.degree, self.taps1, self.taps2, self.init1, self.init2,
                             self.length, self.reset_count)
        if self.source == "memory":
            return memory_code(self.length, self.seed)
        raise ValueError(f"unknown code source {self.source}")


# Signal model

@dataclass
class Band:
    name: str
    if_hz: float
    carrier_hz: float
    code_rate: float

    @property
    def wavelength(self):
        return SPEED_OF_LIGHT / self.carrier_hz


@dataclass
class Satellite:
    azimuth_deg: float
    elevation_deg: float
    range_rate: float
    range_accel: float
    transmit_offset: float
    carrier_phase0: tuple
    codes: tuple
    cn0: float
    data_bits: np.ndarray = None
    data_rate: float = 50.0
    secondary: tuple = (None, None)
    data_offset: float = 0.0
    secondary_offset: int = 0

    def line_of_sight(self):
        azimuth = np.radians(self.azimuth_deg)
        elevation = np.radians(self.elevation_deg)
        return np.array([np.cos(elevation) * np.sin(azimuth),
                         np.cos(elevation) * np.cos(azimuth),
                         np.sin(elevation)])


@dataclass
class Baseline:
    """Antenna 1 relative to antenna 0, level and turning at a constant yaw rate."""

    length: float = 2.0
    yaw_rate_dps: float = 30.0
    heading0_deg: float = 0.0

    def heading(self, seconds):
        return np.radians(self.heading0_deg + self.yaw_rate_dps * seconds)

    def vector(self, seconds):
        heading = self.heading(seconds)
        return self.length * np.stack([np.sin(heading), np.cos(heading),
                                       np.zeros_like(heading)], axis=-1)

    def rate(self, seconds):
        heading = self.heading(seconds)
        omega = np.radians(self.yaw_rate_dps)
        return self.length * omega * np.stack([np.cos(heading), -np.sin(heading),
                                               np.zeros_like(heading)], axis=-1)


@dataclass
class Impairments:
    noise_sigma: float = 2.0
    dc_offset: tuple = ((0.0, 0.0),) * NUM_STREAMS
    blockage_start: float = 0.0
    blockage_length: float = 0.0
    pulse_rate: float = 0.0
    pulse_samples: int = 20
    pulse_amplitude: float = 40.0
    pulse_bands: tuple = (1,)
    gaps: tuple = ()
    blockage_bands: tuple = (0, 1)
    slips: tuple = ()
    relative_offset: float = 0.0

    def blocked(self, seconds):
        end = self.blockage_start + self.blockage_length
        return (self.blockage_length > 0) & (seconds >= self.blockage_start) & (seconds < end)

    def secondary_phase(self, seconds, band):
        """Carrier phase added to the secondary antenna on one band, in cycles.

        Each slip is a ramp of `cycles` over `length` seconds from `start`, so a length of 0 is a
        step. The relative offset is a constant on every band.
        """
        extra = np.full(np.shape(seconds), float(self.relative_offset))
        return extra + self.slip_phase(seconds, band, 1)

    def slip_phase(self, seconds, band, antenna):
        """Carrier phase of the slips placed on one antenna and band, in cycles."""
        extra = np.zeros(np.shape(seconds))
        for slip in self.slips:
            if band not in slip.bands or slip.antenna != antenna:
                continue
            if slip.length > 0:
                fraction = np.clip((seconds - slip.start) / slip.length, 0.0, 1.0)
            else:
                fraction = (seconds >= slip.start).astype(float)
            extra = extra + slip.cycles * fraction
        return extra


@dataclass
class Slip:
    """A carrier phase ramp on one antenna, the signal side of a cycle slip."""

    start: float
    length: float
    cycles: float
    bands: tuple = (0, 1)
    antenna: int = 1


@dataclass
class SignalModel:
    bands: tuple
    satellites: list
    baseline: Baseline
    impairments: Impairments
    seed: int = 1
    sample_rate: float = SAMPLE_RATE
    _pulses: dict = field(default_factory=dict, repr=False)

    def amplitude(self, satellite):
        # C/N0 = A^2 fs / (2 sigma^2) for a complex tone of amplitude A
        sigma = self.impairments.noise_sigma
        return np.sqrt(2.0 * sigma * sigma * 10.0 ** (satellite.cn0 / 10.0) / self.sample_rate)

    def _geometry(self, satellite, seconds):
        los = satellite.line_of_sight()
        projection = self.baseline.vector(seconds) @ los
        projection_rate = self.baseline.rate(seconds) @ los
        range0 = satellite.range_rate * seconds + 0.5 * satellite.range_accel * seconds ** 2
        range_rate0 = satellite.range_rate + satellite.range_accel * seconds
        ranges = np.stack([range0, range0 - projection])
        range_rates = np.stack([range_rate0, range_rate0 - projection_rate])
        return ranges, range_rates, projection

    def truth(self, samples):
        """Truth at the given sample indices, per satellite, antenna and band."""
        samples = np.asarray(samples, dtype=np.int64)
        seconds = samples / self.sample_rate
        count = len(samples)
        num_sats = len(self.satellites)
        shape = (count, num_sats, NUM_ANTENNAS, NUM_BANDS)
        code_phase = np.zeros(shape)
        carrier_phase = np.zeros(shape)
        carrier_freq = np.zeros(shape)
        relative_phase = np.zeros((count, num_sats, NUM_BANDS))
        data_bit = np.ones((count, num_sats), dtype=np.int8)
        for s, satellite in enumerate(self.satellites):
            ranges, range_rates, projection = self._geometry(satellite, seconds)
            for antenna in range(NUM_ANTENNAS):
                transmit = satellite.transmit_offset + seconds - ranges[antenna] / SPEED_OF_LIGHT
                for b, band in enumerate(self.bands):
                    length = len(satellite.codes[b])
                    code_phase[:, s, antenna, b] = np.mod(band.code_rate * transmit, length)
                    carrier_phase[:, s, antenna, b] = (satellite.carrier_phase0[b]
                                                       + band.if_hz * seconds
                                                       - ranges[antenna] / band.wavelength)
                    carrier_freq[:, s, antenna, b] = band.if_hz - range_rates[antenna] / band.wavelength
                    if antenna == 1:
                        carrier_phase[:, s, antenna, b] += self.impairments.secondary_phase(seconds, b)
                    else:
                        carrier_phase[:, s, antenna, b] += self.impairments.slip_phase(seconds, b, 0)
                if antenna == 0:
                    data_bit[:, s] = self._data(satellite, transmit)
            for b, band in enumerate(self.bands):
                relative_phase[:, s, b] = (projection / band.wavelength
                                           + self.impairments.secondary_phase(seconds, b)
                                           - self.impairments.slip_phase(seconds, b, 0))
        return {
            "sample": samples,
            "code_phase": code_phase,
            "carrier_phase": carrier_phase,
            "carrier_freq": carrier_freq,
            "relative_phase": relative_phase,
            "data_bit": data_bit,
            "blocked": self.impairments.blocked(seconds),
            "heading_deg": np.degrees(self.baseline.heading(seconds)),
        }

    def _data(self, satellite, transmit):
        if satellite.data_bits is None:
            return np.ones(len(transmit), dtype=np.int8)
        index = np.floor((transmit - satellite.data_offset) * satellite.data_rate).astype(np.int64)
        return satellite.data_bits[np.mod(index, len(satellite.data_bits))]

    def _pulse_starts(self, total):
        if "starts" not in self._pulses:
            rng = np.random.default_rng([self.seed, 7])
            impairments = self.impairments
            expected = impairments.pulse_rate * total / self.sample_rate
            number = rng.poisson(expected) if expected > 0 else 0
            starts = np.sort(rng.integers(0, max(total, 1), size=number))
            phases = rng.uniform(0.0, 1.0, size=number)
            self._pulses["starts"] = (starts, phases)
        return self._pulses["starts"]

    def valid(self, start, count):
        valid = np.ones(count, dtype=bool)
        for gap_start, gap_length in self.impairments.gaps:
            low = max(gap_start - start, 0)
            high = min(gap_start + gap_length - start, count)
            if high > low:
                valid[low:high] = False
        return valid

    def samples(self, start, count, total):
        """Quantized I and Q of the four streams, shape (4, count, 2), as int8."""
        samples = np.arange(start, start + count, dtype=np.int64)
        seconds = samples / self.sample_rate
        rng = np.random.default_rng([self.seed, 3, start])
        sigma = self.impairments.noise_sigma
        field_ = (rng.standard_normal((NUM_STREAMS, count))
                  + 1j * rng.standard_normal((NUM_STREAMS, count))) * sigma
        blocked = self.impairments.blocked(seconds)

        for satellite in self.satellites:
            amplitude = self.amplitude(satellite)
            ranges, _, _ = self._geometry(satellite, seconds)
            for antenna in range(NUM_ANTENNAS):
                transmit = satellite.transmit_offset + seconds - ranges[antenna] / SPEED_OF_LIGHT
                data = self._data(satellite, transmit)
                for b, band in enumerate(self.bands):
                    code = satellite.codes[b]
                    chip = np.mod(np.floor(band.code_rate * transmit).astype(np.int64), len(code))
                    replica = code[chip] * data
                    secondary = satellite.secondary[b]
                    if secondary is not None:
                        period = np.floor(band.code_rate * transmit / len(code)).astype(np.int64)
                        replica = replica * secondary[np.mod(period + satellite.secondary_offset, len(secondary))]
                    phase = (satellite.carrier_phase0[b] + band.if_hz * seconds
                             - ranges[antenna] / band.wavelength)
                    gain = amplitude
                    if antenna == 0:
                        phase = phase + self.impairments.slip_phase(seconds, b, 0)
                    if antenna == 1:
                        phase = phase + self.impairments.secondary_phase(seconds, b)
                        if b in self.impairments.blockage_bands:
                            gain = amplitude * np.where(blocked, 0.0, 1.0)
                    field_[stream_index(antenna, b)] += (gain * replica
                                                         * np.exp(2j * np.pi * np.mod(phase, 1.0)))

        starts, phases = self._pulse_starts(total)
        width = self.impairments.pulse_samples
        for pulse_start, pulse_phase in zip(starts, phases):
            low = max(pulse_start - start, 0)
            high = min(pulse_start + width - start, count)
            if high <= low:
                continue
            burst = self.impairments.pulse_amplitude * np.exp(2j * np.pi * pulse_phase)
            for band in self.impairments.pulse_bands:
                for antenna in range(NUM_ANTENNAS):
                    field_[stream_index(antenna, band), low:high] += burst

        offsets = np.asarray(self.impairments.dc_offset, dtype=float)
        real = field_.real + offsets[:, 0:1]
        imag = field_.imag + offsets[:, 1:2]
        iq = np.stack([real, imag], axis=-1)
        return np.clip(np.rint(iq), SAMPLE_MIN, SAMPLE_MAX).astype(np.int8)

    def pulse_windows(self, total):
        starts, _ = self._pulse_starts(total)
        return [(int(s), self.impairments.pulse_samples) for s in starts]

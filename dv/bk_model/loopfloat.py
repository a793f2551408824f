"""Floating-point loop model, signal truth and correlator outputs for one master-slave pair.

The correlator outputs are made at sample level for the signal and analytically for the
noise. Every sample of an integration gets the truth phase, code phase and symbol and the
exact NCO phases (integer words, updates applied at their apply sample), and the replica
products are summed over the integration. White noise of the given C/N0 is then added per
dump as a Gaussian vector with the covariance that sample-level noise would give: early,
prompt and late share the replica's autocorrelation, I and Q are independent, and the slave
antenna has its own noise. Quantization of the 4-bit samples and of the carrier table is not
modelled, so the C/N0 given is the one seen after those losses.
"""

import math
from dataclasses import dataclass, field

import numpy as np

from .loop import AID, DLL_K1, DLL_K2, FLL_K1, FLL_K2, PLL_K1, PLL_K2, PLL_K3, REL_K1, REL_K2

SAMPLE_RATE = 20.46e6
SPEED_OF_LIGHT = 299_792_458.0
L1_HZ = 1575.42e6
L5_HZ = 1176.45e6
UPDATE_DELAY = 256
NH10 = (0, 0, 0, 0, 1, 1, 0, 1, 0, 1)

WORD = 1 << 32


def hz_to_word(hz):
    """Carrier or relative frequency word (cycles per sample times 2^32)."""
    return int(round(hz / SAMPLE_RATE * WORD))


def word_to_hz(word):
    return word * SAMPLE_RATE / WORD


def chip_rate_to_word(chips_per_second):
    return int(round(chips_per_second / SAMPLE_RATE * WORD))


def wrap_half(x):
    """Wrap cycles into [-0.5, 0.5)."""
    return x - np.floor(x + 0.5)


# Truth

@dataclass
class Baseline:
    """Two antennas on a turning vehicle, seen from one satellite."""

    length: float = 2.0
    yaw_rate: float = 30.0
    heading: float = 0.0
    azimuth: float = 60.0
    elevation: float = 35.0
    wavelength: float = SPEED_OF_LIGHT / L1_HZ
    offset: float = 0.0

    def relative_phase(self, t):
        """Slave minus master carrier phase in cycles at time t (s)."""
        angle = np.radians(self.azimuth - self.heading - self.yaw_rate * t)
        cycles = self.length / self.wavelength * math.cos(math.radians(self.elevation))
        return self.offset + cycles * np.cos(angle)


@dataclass
class Truth:
    """Signal seen by the master antenna, plus the slave's relative phase.

    Phases are in cycles and code phases in chips, counted from the start of a data symbol
    at t = 0. The baseband carrier is the Doppler alone, and code Doppler follows carrier
    Doppler through the carrier-to-chip ratio.
    """

    doppler: float = 1500.0
    doppler_rate: float = 0.0
    phase: float = 0.0
    code_phase: float = 0.0
    chip_rate: float = 1.023e6
    carrier: float = L1_HZ
    code_length: int = 1023
    cn0: float = 45.0
    slave_cn0: float | None = None
    symbol_periods: int = 20
    symbols: np.ndarray | None = None
    secondary: tuple | None = None
    baseline: Baseline = field(default_factory=Baseline)
    slave_present: bool = True

    def __post_init__(self):
        if self.slave_cn0 is None:
            self.slave_cn0 = self.cn0

    def carrier_phase(self, t):
        return self.phase + self.doppler * t + 0.5 * self.doppler_rate * t * t

    def frequency(self, t):
        return self.doppler + self.doppler_rate * t

    def code(self, t):
        doppler_cycles = self.carrier_phase(t) - self.phase
        return self.code_phase + self.chip_rate * t + doppler_cycles * self.chip_rate / self.carrier

    def relative_phase(self, t):
        return self.baseline.relative_phase(t)

    def symbol_sign(self, code_chips):
        """Data times secondary-code sign for absolute code phases (chips)."""
        epoch = np.floor(code_chips / self.code_length).astype(np.int64)
        sign = np.ones(np.shape(code_chips))
        if self.symbols is not None:
            bits = np.asarray(self.symbols)
            index = np.floor_divide(epoch, self.symbol_periods) % len(bits)
            sign = sign * (1 - 2 * bits[index])
        if self.secondary is not None:
            chips = np.asarray(self.secondary)
            sign = sign * (1 - 2 * chips[epoch % len(chips)])
        return sign


def random_bits(count, seed):
    return np.random.default_rng(seed).integers(0, 2, count)


# Correlator outputs

def triangle(x):
    return np.maximum(0.0, 1.0 - np.abs(x))


@dataclass
class Dump:
    """One pair dump in hardware units, with the truth behind it."""

    index: int
    samples: int
    early: complex
    prompt: complex
    late: complex
    slave: complex
    carr_freq: int
    code_rate: int
    rel_freq: int
    phase_error: float
    code_error: float
    rel_error: float
    rel_phase: float
    rel_truth: float
    frequency_error: float
    symbol_changes: int

    def fields(self):
        """Accumulator fields as bk_dump_t names them."""
        return {
            "early_i": int(self.early.real), "early_q": int(self.early.imag),
            "prompt_i": int(self.prompt.real), "prompt_q": int(self.prompt.imag),
            "late_i": int(self.late.real), "late_q": int(self.late.imag),
            "slave_i": int(self.slave.real), "slave_q": int(self.slave.imag),
        }


class Correlator:
    """Carrier, code and relative NCOs of one pair, and the dumps they produce.

    NCO words are the hardware's: the carrier frequency and relative frequency in cycles per
    sample times 2^32 (signed), the code rate in chips per sample times 2^32. The phase used at
    sample k is the one before that sample's add, and an update applied at sample k is already
    used for the add of k, as is a relative phase step. A dump carries the index of its last
    sample, the sample of the code epoch.
    """

    ACC_MAX = (1 << 31) - 1

    def __init__(self, truth, periods=1, early_offset=0.5, noise_sigma=2.5, gain=31.0, seed=1,
                 start=0, carr_freq=None, code_rate=None, rel_freq=0, rel_phase=0.0,
                 carr_phase=0.0, noise=True):
        self.truth = truth
        self.periods = periods
        self.early_offset = early_offset
        self.noise_sigma = noise_sigma
        self.gain = gain
        self.noise = noise
        self.rng = np.random.default_rng(seed)
        self.index = start
        self.carr_freq = hz_to_word(truth.doppler) if carr_freq is None else carr_freq
        self.code_rate = chip_rate_to_word(truth.chip_rate) if code_rate is None else code_rate
        self.rel_freq = rel_freq
        self.carr_phase = int(round(carr_phase * WORD))
        self.rel_phase = int(round(rel_phase * WORD))
        self.code_phase = 0
        self.pending = None

    # Update path

    def update(self, carr_freq=None, code_rate=None, rel_freq=None, rel_phase_step=0, apply=None):
        """Queue new words, due UPDATE_DELAY samples after the last dump unless apply is given."""
        if apply is None:
            apply = self.index - 1 + UPDATE_DELAY
        self.pending = {
            "apply": apply,
            "carr_freq": self.carr_freq if carr_freq is None else carr_freq,
            "code_rate": self.code_rate if code_rate is None else code_rate,
            "rel_freq": self.rel_freq if rel_freq is None else rel_freq,
            "rel_phase_step": rel_phase_step,
        }

    def relative_phase(self):
        """Relative NCO phase in cycles at the current sample."""
        return self.rel_phase / WORD

    def amplitude(self, cn0):
        """Complex amplitude per sample for a C/N0 against noise of noise_sigma per component."""
        return self.noise_sigma * math.sqrt(2.0 * 10.0 ** (cn0 / 10.0) / SAMPLE_RATE)

    # Integration

    def _segments(self):
        """Rate segments of the next integration and its length, from the code NCO."""
        target = self.periods * self.truth.code_length * WORD
        pending = self.pending
        start = self.index
        if pending is not None and pending["apply"] <= start:
            self._apply(pending)
            pending = None
        if pending is None:
            length = -(-(target - self.code_phase) // self.code_rate)
            return [(start, length, self.carr_freq, self.code_rate, self.rel_freq, 0)], length
        first = pending["apply"] - start
        reached = self.code_phase + first * self.code_rate
        if reached >= target:
            length = -(-(target - self.code_phase) // self.code_rate)
            return [(start, length, self.carr_freq, self.code_rate, self.rel_freq, 0)], length
        rest = -(-(target - reached) // pending["code_rate"])
        segments = [
            (start, first, self.carr_freq, self.code_rate, self.rel_freq, 0),
            (pending["apply"], rest, pending["carr_freq"], pending["code_rate"],
             pending["rel_freq"], pending["rel_phase_step"]),
        ]
        return segments, first + rest

    def _apply(self, pending):
        self.carr_freq = pending["carr_freq"]
        self.code_rate = pending["code_rate"]
        self.rel_freq = pending["rel_freq"]
        self.rel_phase += pending["rel_phase_step"]
        self.pending = None

    def next_dump(self):
        """Run the NCOs to the next dump and return it."""
        truth = self.truth
        segments, length = self._segments()

        nco_carr = np.empty(length)
        nco_code = np.empty(length)
        nco_rel = np.empty(length)
        position = 0
        carr = self.carr_phase
        code = self.code_phase
        rel = self.rel_phase
        for _, count, carr_freq, code_rate, rel_freq, step in segments:
            if position:
                self._apply(self.pending)
            k = np.arange(count, dtype=np.float64)
            nco_carr[position:position + count] = (carr + carr_freq * k) / WORD
            nco_code[position:position + count] = (code + code_rate * k) / WORD
            nco_rel[position:position + count] = (rel + rel_freq * k + step * (k > 0)) / WORD
            carr += carr_freq * count
            code += code_rate * count
            rel += rel_freq * count + step
            position += count

        t = (self.index + np.arange(length)) / SAMPLE_RATE
        true_code = truth.code(t)
        relative = truth.relative_phase(t)
        sign = truth.symbol_sign(true_code)

        # Code errors against the replica, in chips, folded into one period
        length_chips = truth.code_length
        tau = nco_code - true_code
        tau = tau - length_chips * np.round(tau / length_chips)
        tau_slave = tau - relative * truth.chip_rate / truth.carrier

        phase_error = truth.carrier_phase(t) - nco_carr
        rotation = np.exp(2j * np.pi * (phase_error - np.round(phase_error[0])))
        slave_error = phase_error + relative - nco_rel
        slave_rotation = np.exp(2j * np.pi * (slave_error - np.round(slave_error[0])))

        amplitude = self.gain * self.amplitude(truth.cn0)
        slave_amplitude = 0.0
        if truth.slave_present:
            slave_amplitude = self.gain * self.amplitude(truth.slave_cn0)
        d = self.early_offset
        early = amplitude * np.sum(sign * triangle(tau + d) * rotation)
        prompt = amplitude * np.sum(sign * triangle(tau) * rotation)
        late = amplitude * np.sum(sign * triangle(tau - d) * rotation)
        slave = slave_amplitude * np.sum(sign * triangle(tau_slave) * slave_rotation)

        if self.noise:
            early, prompt, late, slave = self._add_noise(length, early, prompt, late, slave)

        # Advance the NCO state to the first sample of the next integration
        self.carr_phase = carr
        self.rel_phase = rel
        self.code_phase = code - self.periods * length_chips * WORD
        self.index += length

        end = self.index / SAMPLE_RATE
        dump_index = self.index - 1
        rel_truth = float(truth.relative_phase(end))
        return Dump(
            index=dump_index,
            samples=length,
            early=self._quantize(early),
            prompt=self._quantize(prompt),
            late=self._quantize(late),
            slave=self._quantize(slave),
            carr_freq=self.carr_freq,
            code_rate=self.code_rate,
            rel_freq=self.rel_freq,
            phase_error=float(wrap_half(np.mean(phase_error))),
            code_error=float(np.mean(tau)),
            rel_error=float(np.mean(relative - nco_rel)),
            rel_phase=self.relative_phase(),
            rel_truth=rel_truth,
            frequency_error=float(truth.frequency(end) - word_to_hz(self.carr_freq)),
            symbol_changes=int(np.count_nonzero(np.diff(sign))),
        )

    def _add_noise(self, length, early, prompt, late, slave):
        d = self.early_offset
        offsets = np.array([d, 0.0, -d])
        covariance = triangle(offsets[:, None] - offsets[None, :])
        sigma = self.gain * self.noise_sigma * math.sqrt(length)
        factor = np.linalg.cholesky(covariance + 1e-12 * np.eye(3))
        real = factor @ self.rng.standard_normal(3)
        imag = factor @ self.rng.standard_normal(3)
        master = sigma * (real + 1j * imag)
        slave_noise = sigma * complex(*self.rng.standard_normal(2))
        return early + master[0], prompt + master[1], late + master[2], slave + slave_noise

    def _quantize(self, value):
        i = int(np.clip(np.round(value.real), -self.ACC_MAX - 1, self.ACC_MAX))
        q = int(np.clip(np.round(value.imag), -self.ACC_MAX - 1, self.ACC_MAX))
        return complex(i, q)


# Floating-point loop

ANGLE_UNIT = 2.0 ** 16
RATIO_UNIT = 2.0 ** 14


class FloatLoop:
    """The loop filters of bk_loop in floating point, on exact discriminators.

    States and words are real numbers in NCO LSBs, and the gains are the unrounded values of
    the coefficient formulas, so this is the loop that the fixed-point one approximates. The
    FLL can also take the four-quadrant form atan2(cross, dot), which a data or secondary-code
    flip between two prompts upsets, to show what the data-insensitive form is for.
    """

    def __init__(self, pull_in_gains, track_gains, four_quadrant_fll=False):
        self.gains = {"pull_in": list(pull_in_gains), "track": list(track_gains)}
        self.four_quadrant_fll = four_quadrant_fll
        self.state = None
        self.previous = None

    def start(self, carr_freq, code_rate, rel_freq):
        self.state = {"acc": 0.0, "vel": float(carr_freq), "code": float(code_rate),
                      "rel": float(rel_freq)}
        self.previous = None

    def discriminators(self, early, prompt, late, slave):
        e_p = math.atan(prompt.imag / prompt.real) / (2 * math.pi) if prompt.real else 0.25
        if self.previous is None:
            e_f = 0.0
        elif self.four_quadrant_fll:
            e_f = np.angle(prompt * np.conj(self.previous)) / (2 * math.pi)
        else:
            product = prompt * np.conj(self.previous)
            cross = product.imag * np.sign(product.real)
            e_f = math.atan2(cross, abs(product.real)) / (2 * math.pi)
        total = abs(early) + abs(late)
        e_c = (abs(early) - abs(late)) / total if total else 0.0
        e_r = np.angle(slave * np.conj(prompt)) / (2 * math.pi) if slave is not None else 0.0
        return e_p, e_f, e_c, e_r

    def step(self, dump, mode="track", rel_mode="track"):
        """New words for one dump. Modes are pull_in, track, coast or seed."""
        if self.state is None:
            self.start(dump.carr_freq, dump.code_rate, dump.rel_freq)
        e_p, e_f, e_c, e_r = self.discriminators(dump.early, dump.prompt, dump.late, dump.slave)
        self.previous = dump.prompt
        ep, ef, ec, er = e_p * ANGLE_UNIT, e_f * ANGLE_UNIT, e_c * RATIO_UNIT, e_r * ANGLE_UNIT
        s = self.state
        result = {"e_p": e_p, "e_f": e_f, "e_c": e_c, "e_r": e_r, "rel_phase_step": 0.0}

        if mode == "coast":
            result["carr_freq"], result["code_rate"] = dump.carr_freq, dump.code_rate
        else:
            g = self.gains["pull_in" if mode == "pull_in" else "track"]
            s["acc"] += g[PLL_K3] * ep + g[FLL_K2] * ef
            s["vel"] += g[PLL_K2] * ep + g[FLL_K1] * ef + s["acc"]
            carr_freq = s["vel"] + g[PLL_K1] * ep
            s["code"] += g[DLL_K2] * ec + g[AID] * (carr_freq - dump.carr_freq)
            result["carr_freq"] = carr_freq
            result["code_rate"] = s["code"] + g[DLL_K1] * ec

        if rel_mode in ("pull_in", "track"):
            g = self.gains[rel_mode]
            s["rel"] += g[REL_K2] * er
            result["rel_freq"] = s["rel"] + g[REL_K1] * er
        else:
            result["rel_freq"] = dump.rel_freq
            if rel_mode == "seed":
                s["rel"] = float(dump.rel_freq)
                result["rel_phase_step"] = e_r
        return result

"""Bit-exact model of the loop processor (bk_loop)."""

import math
from collections import Counter
from dataclasses import dataclass

LOOP_PULL_IN = 0
LOOP_TRACK = 1
LOOP_COAST = 2
LOOP_SEED = 3

ROLE_OFF = 0
ROLE_SINGLE = 1
ROLE_MASTER = 2
ROLE_SLAVE = 3

PLL_K1, PLL_K2, PLL_K3, FLL_K1, FLL_K2, DLL_K1, DLL_K2, AID, REL_K1, REL_K2 = range(10)
COEF_WORDS = 16
NUM_SETS = 8

R_MAX = 0xC0000000
S_MIN = -8
S_MAX = 63
LATENCY = 60
INTERVAL = 16
MAX_HELD = 4

ANGLES = (131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
          652, 326, 163, 81, 41, 20, 10, 5)


def clamp(value, low, high):
    return max(low, min(high, value))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def angle_table():
    """The iteration angles, rounded with ties away from zero."""
    table = []
    for i in range(16):
        exact = 2 ** 20 * math.atan(2.0 ** -i) / (2 * math.pi)
        table.append(int(math.floor(exact + 0.5)))
    return tuple(table)


# Normalization

def magnitude_bits(values):
    largest = max(v if v >= 0 else -v - 1 for v in values)
    return min(largest.bit_length(), 31)


def normalize(values):
    """Common shift of a group and the scaled values."""
    n = 15 - magnitude_bits(values)
    if n >= 0:
        return n, [v << n for v in values]
    return n, [v >> -n for v in values]


# CORDIC

def shift_round(value, i):
    return value if i == 0 else (value + (1 << (i - 1))) >> i


def cordic_vector(vi, vq):
    """Circular vectoring of a normalized vector: (theta in 2^-16 cycle, magnitude M)."""
    x = 4 * vi
    y = 4 * vq
    z = 0
    if x < 0:
        x, y, z = -x, -y, -(1 << 19)
    for i in range(16):
        s = 1 if y >= 0 else -1
        x, y = x + s * shift_round(y, i), y - s * shift_round(x, i)
        z = signed(z + s * ANGLES[i], 20)
    theta = signed((z + 8) >> 4, 16)
    return theta, (x + 2) >> 2


def cordic_ratio(x, y):
    """Linear vectoring: y / x in units of 2^-14."""
    z = 0
    for i in range(16):
        s = 1 if y >= 0 else -1
        y = y - s * shift_round(x, i)
        z = z + s * (1 << (18 - i))
    return (z + 8) >> 4


def fold(angle):
    return signed(angle, 15)


def magnitude_out(m, n):
    if n >= 0:
        return m >> n
    return min(m << -n, (1 << 32) - 1)


# Coefficient words

def exponent(word):
    """The exponent field, signed, with the reserved codes below S_MIN taken as S_MIN."""
    return max(signed(word >> 16, 7), S_MIN)


def term(word, x):
    """Product of a gain word and an input, in 2^-32 of the output LSB."""
    m = signed(word, 16)
    s = exponent(word)
    p = m * x
    if s <= 16:
        return p << (16 - s)
    return (p + (1 << (s - 17))) >> (s - 16)


def gain_word(gain):
    """Largest exponent whose rounded mantissa fits, as software packs a gain."""
    if gain == 0:
        return 0
    for s in range(S_MAX, S_MIN - 1, -1):
        m = int(math.floor(gain * 2.0 ** (16 + s) + 0.5)) if gain > 0 else \
            -int(math.floor(-gain * 2.0 ** (16 + s) + 0.5))
        if -32768 <= m <= 32767:
            return ((s & 0x7F) << 16) | (m & 0xFFFF)
    raise ValueError(f"gain {gain} does not fit a coefficient word")


@dataclass
class LoopDesign:
    """Loop bandwidths and the signal that a coefficient set is computed for."""

    integration: float = 1e-3
    sample_rate: float = 20.46e6
    pll: float = 15.0
    fll: float = 5.0
    dll: float = 1.0
    rel: float = 10.0
    spacing: float = 1.0
    chip_rate: float = 1.023e6
    carrier: float = 1575.42e6
    a3: float = 1.1
    b3: float = 2.4
    a2: float = 1.414


# Sets of the pull-in figures of the loop specification, by dump period
PULL_IN_DESIGNS = {
    "1ms": {"pll": 50.0, "fll": 30.0, "dll": 2.0, "rel": 15.0, "a3": 3.0, "b3": 3.0},
    "short": {"pll": 1000.0, "fll": 250.0, "dll": 10.0, "rel": 50.0, "a3": 3.0, "b3": 3.0},
}


def coefficient_gains(design):
    """Gains of a set, by the formulas of the worked example."""
    t = design.integration
    u = 2.0 ** 32 / design.sample_rate
    w0 = design.pll / 0.7845
    w0f = design.fll / 0.53
    w0d = design.dll / 0.53
    w0r = design.rel / 0.53
    g = 2.0 / (2.0 - design.spacing)
    gains = [0.0] * COEF_WORDS
    gains[PLL_K1] = design.b3 * w0 * u / 2 ** 16
    gains[PLL_K2] = design.a3 * w0 ** 2 * t * u / 2 ** 16
    gains[PLL_K3] = w0 ** 3 * t ** 2 * u / 2 ** 16
    gains[FLL_K1] = design.a2 * w0f * u / 2 ** 16
    gains[FLL_K2] = w0f ** 2 * t * u / 2 ** 16
    gains[DLL_K1] = design.a2 * w0d * u / (2 ** 14 * g)
    gains[DLL_K2] = w0d ** 2 * t * u / (2 ** 14 * g)
    gains[AID] = design.chip_rate / design.carrier
    gains[REL_K1] = design.a2 * w0r * u / 2 ** 16
    gains[REL_K2] = w0r ** 2 * t * u / 2 ** 16
    return gains


def coefficient_set(design):
    """Sixteen words of a set. A zero FLL bandwidth gives the tracking twin."""
    words = [gain_word(g) for g in coefficient_gains(design)]
    if design.fll == 0:
        words[FLL_K1] = words[FLL_K2] = 0
    return words


def tracking_twin(words):
    words = list(words)
    words[FLL_K1] = words[FLL_K2] = 0
    return words


# Loop state

@dataclass(frozen=True)
class LoopState:
    acc: int = 0
    vel: int = 0
    code: int = 0
    rel: int = 0
    angle: int = 0
    gen: int = 0


@dataclass
class SlotFlags:
    known: bool = False
    chained: bool = False
    committed: LoopState | None = None
    spare: LoopState | None = None
    fresh: bool = False
    outstanding: bool = False
    parity_error: bool = False


class LoopModel:
    """Jobs, results and write-backs of bk_loop, slot by slot."""

    def __init__(self, slots=112):
        self.slots = slots
        self.saturated = Counter()
        self.reset()

    def reset(self):
        self.flags = [SlotFlags() for _ in range(self.slots)]

    def _clamp(self, name, value, low, high):
        if value < low:
            self.saturated[name + "_low"] += 1
        elif value > high:
            self.saturated[name + "_high"] += 1
        return clamp(value, low, high)

    def corrupt(self, slot):
        """A parity error in the committed copy of a slot, as a test would inject it."""
        self.flags[slot].parity_error = True

    def _term(self, word, x):
        if signed(word, 16) == -2 ** 15 and x == -2 ** 31:
            self.saturated["product_high"] += 1
        return term(word, x)

    def _magnitude(self, m, n):
        if n < 0 and m << -n > (1 << 32) - 1:
            self.saturated["magnitude_high"] += 1
        return magnitude_out(m, n)

    def job(self, dump, mode, rel_mode, pull_in_set, track_set, coef_sets):
        """Result of one job. dump is a dict of bk_dump_t fields, coef_sets eight lists of words."""
        slot = dump["slot"]
        flags = self.flags[slot]
        if flags.outstanding:
            raise RuntimeError(f"slot {slot} has a job without its write-back")
        pair = dump["role"] in (ROLE_MASTER, ROLE_SLAVE)
        if dump["role"] == ROLE_OFF:
            raise ValueError("a job of role OFF must not be offered")

        # Normalize and measure
        n_p, (pi, pq) = normalize([dump["prompt_i"], dump["prompt_q"]])
        theta_p, m_p = cordic_vector(pi, pq)
        if pair:
            n_s, (si, sq) = normalize([dump["slave_i"], dump["slave_q"]])
            theta_s, m_s = cordic_vector(si, sq)
        n_el, (ei, eq, li, lq) = normalize(
            [dump["early_i"], dump["early_q"], dump["late_i"], dump["late_q"]])
        _, m_e = cordic_vector(ei, eq)
        _, m_l = cordic_vector(li, lq)

        # Stored state or a fresh start
        parity_error = flags.parity_error
        stored = flags.committed
        usable = (flags.known and not parity_error and stored is not None
                  and not dump.get("restarted") and stored.gen == dump["generation"])
        if usable:
            state = stored
        else:
            state = LoopState(
                acc=0,
                vel=dump["carr_freq"] << 32,
                code=dump["code_rate"] << 32,
                rel=dump["rel_freq"] << 32,
            )

        # Discriminators
        e_p = fold(theta_p)
        e_f = fold(theta_p - state.angle) if usable and flags.chained else 0
        x = m_e + m_l
        e_c = cordic_ratio(x, m_e - m_l) if x else 0
        e_r = signed(theta_s - theta_p, 16) if pair else 0

        # Carrier and code filters
        product = self._term
        words = coef_sets[track_set if mode in (LOOP_TRACK, LOOP_SEED) else pull_in_set]
        if mode == LOOP_COAST:
            acc, vel, code = state.acc, state.vel, state.code
            carr_freq, code_rate = dump["carr_freq"], dump["code_rate"]
        else:
            acc = self._clamp(
                "acc", state.acc + product(words[PLL_K3], e_p) + product(words[FLL_K2], e_f),
                -2 ** 47, 2 ** 47 - 1)
            vel = self._clamp(
                "vel", state.vel + product(words[PLL_K2], e_p) + product(words[FLL_K1], e_f) + acc,
                -2 ** 63, 2 ** 63 - 1)
            carr_freq = self._clamp(
                "carr_freq", (vel + product(words[PLL_K1], e_p) + 2 ** 31) >> 32,
                -2 ** 31, 2 ** 31 - 1)
            delta = self._clamp("delta", carr_freq - dump["carr_freq"], -2 ** 31, 2 ** 31 - 1)
            code = self._clamp(
                "code", state.code + product(words[DLL_K2], e_c) + product(words[AID], delta),
                0, R_MAX << 32)
            code_rate = self._clamp(
                "code_rate", (code + product(words[DLL_K1], e_c) + 2 ** 31) >> 32, 0, R_MAX)

        # Relative filter
        rel_words = coef_sets[track_set if rel_mode == LOOP_TRACK else pull_in_set]
        rel = state.rel
        rel_freq = dump["rel_freq"]
        rel_step = 0
        if pair and rel_mode in (LOOP_PULL_IN, LOOP_TRACK):
            rel = self._clamp(
                "rel", state.rel + product(rel_words[REL_K2], e_r), -2 ** 63, 2 ** 63 - 1)
            rel_freq = self._clamp(
                "rel_freq", (rel + product(rel_words[REL_K1], e_r) + 2 ** 31) >> 32,
                -2 ** 31, 2 ** 31 - 1)
        elif pair and rel_mode == LOOP_SEED:
            rel = dump["rel_freq"] << 32
            rel_step = e_r << 16

        flags.spare = LoopState(acc=acc, vel=vel, code=code, rel=rel, angle=theta_p,
                                gen=dump["generation"])
        flags.fresh = not usable
        flags.outstanding = True

        return {
            "slot": slot,
            "role": dump["role"],
            "generation": dump["generation"],
            "index": dump["index"],
            "carr_disc": e_p,
            "freq_disc": e_f,
            "code_disc": e_c,
            "rel_disc": e_r,
            "prompt_mag": self._magnitude(m_p, n_p),
            "slave_mag": self._magnitude(m_s, n_s) if pair else 0,
            "carr_freq": carr_freq,
            "code_rate": code_rate,
            "rel_freq": rel_freq,
            "rel_phase_step": rel_step,
            "prompt_angle": theta_p,
            "state_error": int(flags.known and parity_error),
        }

    def writeback(self, slot, accept):
        flags = self.flags[slot]
        if not flags.outstanding:
            raise RuntimeError(f"write-back for slot {slot} without a job")
        flags.outstanding = False
        if accept:
            flags.committed = flags.spare
            flags.known = True
            flags.chained = True
            flags.parity_error = False
        else:
            flags.chained = False
            if flags.fresh:
                flags.known = False
        flags.spare = None

    def state(self, slot):
        """Committed loop state of a slot, or None when it is not known."""
        flags = self.flags[slot]
        return flags.committed if flags.known else None

"""Tests of the loop processor against the bit-exact loop model and signal truth."""

import math
import os
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from bk_model import loop as lm
from bk_model.loopfloat import (
    L5_HZ, NH10, Baseline, Correlator, FloatLoop, Truth, chip_rate_to_word, hz_to_word,
    random_bits, wrap_half,
)
import pullin
from loop_env import SLOTS, Channel, Job, LoopBench, dump_fields
from tbutil import watchdog

ROOT = Path(__file__).resolve().parents[3]
RESULTS = ROOT / "build" / "loop" / "results"

BOUND = 1 / 4096
ANGLE = 2.0 ** -16

# Coefficient sets of the closed-loop tests
L1_PULL_IN, L1_TRACK, L5_PULL_IN, L5_TRACK, LONG_PULL_IN, LONG_TRACK = range(6)
L1_DESIGN = lm.LoopDesign(pll=15.0, fll=10.0, dll=2.0, rel=15.0)
L5_DESIGN = lm.LoopDesign(pll=15.0, fll=10.0, dll=2.0, rel=15.0, chip_rate=10.23e6, carrier=L5_HZ)
LONG_DESIGN = lm.LoopDesign(integration=5e-3, pll=8.0, fll=4.0, dll=1.0, rel=8.0)


def seed():
    return cocotb.RANDOM_SEED


async def started(dut, cycles, **options):
    cocotb.start_soon(watchdog(dut.clk, cycles))
    bench = LoopBench(dut, seed=seed(), **options)
    await bench.start()
    return bench


def load_closed_loop_sets(bench):
    for number, design in ((L1_PULL_IN, L1_DESIGN), (L5_PULL_IN, L5_DESIGN),
                           (LONG_PULL_IN, LONG_DESIGN)):
        words = lm.coefficient_set(design)
        bench.set_coefficients(number, words)
        bench.set_coefficients(number + 1, lm.tracking_twin(words))


def vector(radius, cycles):
    angle = 2 * math.pi * cycles
    return int(round(radius * math.cos(angle))), int(round(radius * math.sin(angle)))


def exact_angle(i, q):
    return math.atan2(q, i) / (2 * math.pi)


def random_accumulator(rng):
    kind = rng.random()
    if kind < 0.6:
        radius = 2.0 ** rng.uniform(0, 31)
        i, q = vector(radius, rng.random())
        return max(-2 ** 31, min(2 ** 31 - 1, i)), max(-2 ** 31, min(2 ** 31 - 1, q))
    if kind < 0.8:
        return rng.randint(-2 ** 31, 2 ** 31 - 1), rng.randint(-2 ** 31, 2 ** 31 - 1)
    if kind < 0.9:
        return rng.randint(-4, 4), rng.randint(-4, 4)
    return rng.choice([-2 ** 31, 2 ** 31 - 1, 0, -1]), rng.choice([-2 ** 31, 2 ** 31 - 1, 0, -1])


def random_word(rng):
    if rng.random() < 0.2:
        return rng.getrandbits(32)
    return (rng.randint(0, 63) << 16) | rng.getrandbits(16)


def random_dump(rng, slot, generation, role=None):
    fields = {}
    for name in ("early", "prompt", "late", "slave"):
        fields[f"{name}_i"], fields[f"{name}_q"] = random_accumulator(rng)
    if role is None:
        role = rng.choice([lm.ROLE_SINGLE, lm.ROLE_MASTER, lm.ROLE_MASTER, lm.ROLE_SLAVE])
    if role == lm.ROLE_SINGLE:
        fields["slave_i"] = fields["slave_q"] = 0
    return dump_fields(
        slot, role=role, generation=generation, index=rng.getrandbits(48),
        carr_freq=rng.randint(-2 ** 31, 2 ** 31 - 1),
        code_rate=rng.choice([rng.getrandbits(32), rng.randint(0, lm.R_MAX), 0, lm.R_MAX]),
        rel_freq=rng.randint(-2 ** 31, 2 ** 31 - 1) if role != lm.ROLE_SINGLE else 0,
        **fields,
    )


def folded_error(measured, exact, period):
    """Difference of two angles in cycles, modulo the period, in [-period/2, period/2)."""
    difference = measured - exact
    return difference - period * math.floor(difference / period + 0.5)


# Bit-exact results

@cocotb.test()
async def loop_bitexact(dut):
    """Directed and random jobs against the bit-exact model."""
    bench = await started(dut, 400_000, backpressure=0.3)
    rng = random.Random(seed())
    example = lm.coefficient_set(lm.LoopDesign())
    assert [hex(word) for word in example[:10]] == [
        "0x14b42", "0x8546b", "0xe5dea", "0x35782", "0xa4abb",
        "0x44602", "0xe5fa8", "0x9551d", "0x25782", "0x84abb"], "worked example set"
    bench.set_coefficients(0, example)
    bench.set_coefficients(1, lm.tracking_twin(example))

    # Worked examples of the specification
    result = await bench.run(Job(dump_fields(
        0, role=lm.ROLE_SINGLE, prompt_i=3000, prompt_q=4000, early_i=2600, early_q=-300,
        late_i=1400, late_q=-200, carr_freq=hz_to_word(1000.0),
        code_rate=chip_rate_to_word(1.023e6))))
    seen = (result["prompt_angle"], result["prompt_mag"], result["code_disc"])
    assert seen == (9672, 8233, 4890), seen
    result = await bench.run(Job(dump_fields(1, role=lm.ROLE_MASTER)))
    seen = (result["prompt_angle"], result["prompt_mag"], result["code_disc"], result["slave_mag"])
    assert seen == (18183, 0, 0, 0), seen

    # Accumulator extremes on every vector
    extremes = [-2 ** 31, -2 ** 31 + 1, -1, 0, 1, 2 ** 31 - 1, 32767, -32768, 32768]
    for count in range(150):
        fields = {name: rng.choice(extremes) for name in (
            "early_i", "early_q", "prompt_i", "prompt_q", "late_i", "late_q", "slave_i", "slave_q")}
        bench.submit(Job(dump_fields(2 + count % 40, role=lm.ROLE_MASTER, generation=count % 16,
                                     carr_freq=rng.choice([-2 ** 31, 2 ** 31 - 1, 0]),
                                     code_rate=rng.choice([0, lm.R_MAX, 2 ** 32 - 1]),
                                     rel_freq=rng.choice([-2 ** 31, 2 ** 31 - 1, 0]), **fields),
                         mode=rng.randrange(4), rel_mode=rng.randrange(4)))
    await bench.drain()

    # Random traffic over every slot, sets and verdicts
    for number in range(lm.NUM_SETS):
        bench.set_coefficients(number, [random_word(rng) for _ in range(lm.COEF_WORDS)])
    generations = [rng.randrange(16) for _ in range(SLOTS)]
    for count in range(2500):
        slot = rng.randrange(SLOTS)
        if rng.random() < 0.05:
            generations[slot] = (generations[slot] + rng.randint(1, 15)) % 16
        bench.submit(Job(random_dump(rng, slot, generations[slot]),
                         mode=rng.randrange(4), rel_mode=rng.randrange(4),
                         pull_in_set=rng.randrange(8), track_set=rng.randrange(8),
                         accept=rng.random() < 0.85))
    await bench.drain()
    dut._log.info("%d jobs compared before the clamp runs", len(bench.taken))

    # Gains and NCO words at the ends of their formats drive every clamp of the filters
    bench.set_coefficients(2, [0x7FFF] * 10)
    bench.set_coefficients(3, [0x8000] * 10)
    bench.set_coefficients(4, [(63 << 16) | 0x7FFF, (17 << 16) | 0x8001, (16 << 16) | 0x0001,
                               (18 << 16) | 0xFFFF, 0xFFC0FFFF, (33 << 16) | 0x1234,
                               (47 << 16) | 0x8000, (1 << 16) | 0x7FFF, 0xFFFF_FFFF, 0x003F_0001])

    # The largest gains: S = -8, so every term is shifted left by 24
    bench.set_coefficients(5, [(0x78 << 16) | 0x8000, (0x78 << 16) | 0x7FFF] * 5)
    for words, sign in ((2, 1), (3, 1), (2, -1), (3, -1), (4, 1), (4, -1), (5, 1), (5, -1)):
        top, bottom = (2 ** 31 - 1, -2 ** 31) if sign > 0 else (-2 ** 31, 2 ** 31 - 1)
        carrier = [top] + [0] * 5 + [bottom] + [top] * 5
        for step, carr_freq in enumerate(carrier):
            prompt = vector(2 ** 20, 0.2 * sign)
            slave = vector(2 ** 20, 0.6 * sign)
            early = vector(2 ** 18 * (1 + step % 3), 0.2)
            late = vector(2 ** 18, 0.2)
            bench.submit(Job(
                dump_fields(50, generation=words, carr_freq=carr_freq,
                            code_rate=(2 ** 31 if step else (2 ** 32 - 1 if sign > 0 else 0)),
                            rel_freq=0 if step else top, prompt_i=prompt[0], prompt_q=prompt[1],
                            slave_i=slave[0], slave_q=slave[1], early_i=early[0],
                            early_q=early[1], late_i=late[0], late_q=late[1]),
                mode=lm.LOOP_PULL_IN, rel_mode=lm.LOOP_PULL_IN, pull_in_set=words,
                track_set=words))
    await bench.drain()
    clamps = {f"{name}_{end}" for end in ("low", "high") for name in (
        "acc", "vel", "carr_freq", "delta", "code", "code_rate", "rel", "rel_freq")}
    missing = (clamps | {"magnitude_high", "product_high"}) - set(bench.model.saturated)
    assert not missing, f"clamps never reached: {sorted(missing)}"
    bench.finish()


# CORDIC accuracy

@cocotb.test()
async def loop_cordic_accuracy(dut):
    """Prompt angle, Costas and differenced discriminators within 1/4096 cycle of exact."""
    rng = random.Random(seed())
    assert lm.angle_table() == lm.ANGLES, "iteration angles differ from their formula"

    # Every angle code through the model's CORDIC first, so the reference itself is in bound
    worst_model = 0.0
    for code in range(1 << 16):
        i, q = vector(2 ** 14 + (code % 7) * 2000, code * ANGLE)
        theta, _ = lm.cordic_vector(i, q)
        worst_model = max(worst_model, abs(folded_error(theta * ANGLE, exact_angle(i, q), 1.0)))
    dut._log.info("model CORDIC worst error %.3f units of 2^-16 cycle", worst_model / ANGLE)
    assert worst_model <= BOUND

    bench = await started(dut, 200_000)
    pairs = []
    for octant in range(8):
        for step in range(65):
            pairs.append((octant / 8 + step / (8 * 64), rng.random()))
    for octant in range(8):
        for offset in (-3, -1, 0, 1, 3):
            pairs.append((octant / 8 + offset * ANGLE / 4, octant / 8 - offset * ANGLE / 4))
    for _ in range(1500):
        pairs.append((rng.random(), rng.random()))

    jobs = []
    for count, (master, slave) in enumerate(pairs):
        radius_master = 2.0 ** rng.uniform(3, 31)
        radius_slave = 2.0 ** rng.uniform(3, 31)
        prompt = vector(min(radius_master, 2 ** 31 - 2), master)
        other = vector(min(radius_slave, 2 ** 31 - 2), slave)
        if count % 9 == 0:
            prompt = (abs(prompt[0]) * (1 if master < 0.25 or master > 0.75 else -1), 0)
        early, late = random_accumulator(rng), random_accumulator(rng)
        jobs.append(bench.submit(Job(dump_fields(
            count % SLOTS, role=lm.ROLE_MASTER, generation=count % 16,
            prompt_i=prompt[0], prompt_q=prompt[1], slave_i=other[0], slave_q=other[1],
            early_i=early[0], early_q=early[1], late_i=late[0], late_q=late[1]),
            mode=lm.LOOP_COAST, rel_mode=lm.LOOP_COAST)))
    await bench.drain()
    bench.finish()

    worst = {"prompt_angle": 0.0, "carr_disc": 0.0, "rel_disc": 0.0}
    for job in jobs:
        d, r = job.dump, job.result
        if (d["prompt_i"], d["prompt_q"]) == (0, 0):
            continue
        master = exact_angle(d["prompt_i"], d["prompt_q"])
        slave = exact_angle(d["slave_i"], d["slave_q"])
        errors = {
            "prompt_angle": folded_error(r["prompt_angle"] * ANGLE, master, 1.0),
            "carr_disc": folded_error(r["carr_disc"] * ANGLE, master, 0.5),
            "rel_disc": folded_error(r["rel_disc"] * ANGLE, slave - master, 1.0),
        }
        assert abs(r["carr_disc"] * ANGLE) <= 0.25
        for name, error in errors.items():
            worst[name] = max(worst[name], abs(error))
            assert abs(error) <= BOUND, (
                f"{name} off by {error / ANGLE:.2f} units of 2^-16 cycle for prompt "
                f"({d['prompt_i']}, {d['prompt_q']}) and slave ({d['slave_i']}, {d['slave_q']})")
    dut._log.info("%d jobs, worst errors in units of 2^-16 cycle: %s", len(jobs),
                  {name: round(value / ANGLE, 3) for name, value in worst.items()})


# Closed-loop pull-in

def l1_truth(doppler=1500.0, cn0=45.0, **options):
    return Truth(doppler=doppler, phase=0.31, cn0=cn0, **options)


def initial_words(truth, error_hz):
    doppler = truth.doppler + error_hz
    return {
        "carr_freq": hz_to_word(doppler),
        "code_rate": chip_rate_to_word(truth.chip_rate * (1 + doppler / truth.carrier)),
    }


async def pull_in(channel, pull_dumps, track_dumps):
    """Pull-in then track on the master; the dumps of each part, with their truth."""
    history = []
    for count in range(pull_dumps + track_dumps):
        mode = lm.LOOP_PULL_IN if count < pull_dumps else lm.LOOP_TRACK
        dump, _ = await channel.step(mode, lm.LOOP_COAST)
        history.append(dump)
    return history[:pull_dumps], history[pull_dumps:]


def check_lock(dut, name, pulled, tracked, frequency_bound=2.0, phase_bound=0.1):
    end_of_pull = np.array([d.frequency_error for d in pulled[-20:]])
    frequency = np.array([d.frequency_error for d in tracked])
    phase = np.array([wrap_half(2 * d.phase_error) / 2 for d in tracked])
    dut._log.info(
        "%s: frequency error %.2f Hz at the end of pull-in, %.3f Hz mean in track, "
        "Costas phase error %.4f cycle RMS and %.4f worst", name, end_of_pull.mean(),
        frequency.mean(), np.sqrt(np.mean(phase ** 2)), np.max(np.abs(phase)))
    assert abs(end_of_pull.mean()) < 5.0, f"{name}: pull-in left {end_of_pull.mean():.1f} Hz"
    assert abs(frequency.mean()) < frequency_bound, f"{name}: tracking frequency error"
    assert np.max(np.abs(phase)) < phase_bound, f"{name}: Costas phase error left the bound"


def float_pull_in(truth, design, error_hz, dumps, four_quadrant, seed_value):
    """Frequency error after a pull-in by the floating-point loop."""
    words = lm.coefficient_gains(design)
    correlator = Correlator(truth, seed=seed_value, **initial_words(truth, error_hz))
    loop = FloatLoop(words, words, four_quadrant_fll=four_quadrant)
    for _ in range(dumps):
        dump = correlator.next_dump()
        result = loop.step(dump, "pull_in", "coast")
        correlator.update(int(round(result["carr_freq"])), int(round(result["code_rate"])))
    return abs(np.mean([correlator.next_dump().frequency_error for _ in range(20)]))


@cocotb.test()
async def loop_pullin_data(dut):
    """FLL-assisted pull-in of an L1 single through 50 bps data."""
    bench = await started(dut, 300_000)
    load_closed_loop_sets(bench)
    truth = l1_truth(symbols=random_bits(100, seed()))
    correlator = Correlator(truth, seed=seed(), **initial_words(truth, 150.0))
    channel = Channel(bench, 4, correlator, pair=False, pull_in_set=L1_PULL_IN, track_set=L1_TRACK)
    pulled, tracked = await pull_in(channel, 600, 200)
    check_lock(dut, "50 bps", pulled, tracked)
    bench.finish()


@cocotb.test()
async def loop_pullin_nh10(dut):
    """FLL-assisted pull-in of an L5 single through NH10 before secondary sync."""
    bench = await started(dut, 300_000)
    load_closed_loop_sets(bench)
    truth = Truth(doppler=-2200.0, phase=0.7, cn0=45.0, chip_rate=10.23e6, carrier=L5_HZ,
                  code_length=10230, symbol_periods=10, symbols=random_bits(100, seed() + 1),
                  secondary=NH10)

    # The four-quadrant FLL must fail on this stimulus, or the test shows nothing
    naive = float_pull_in(truth, L5_DESIGN, 100.0, 600, True, seed())
    dut._log.info("four-quadrant FLL in floating point ends %.1f Hz off", naive)
    assert naive > 20.0, "stimulus does not upset a four-quadrant FLL"

    correlator = Correlator(truth, seed=seed(), **initial_words(truth, 100.0))
    channel = Channel(bench, 9, correlator, pair=False, pull_in_set=L5_PULL_IN, track_set=L5_TRACK)
    pulled, tracked = await pull_in(channel, 600, 200)
    check_lock(dut, "NH10", pulled, tracked)
    bench.finish()


@cocotb.test()
async def loop_bit_edge(dut):
    """5 ms integrations that straddle 50 bps bit edges, in pull-in and track."""
    bench = await started(dut, 200_000)
    load_closed_loop_sets(bench)
    bits = np.array([0, 1] * 40)
    truth = l1_truth(cn0=42.0, symbols=bits, code_phase=2 * 1023 + 0.05)
    correlator = Correlator(truth, periods=5, seed=seed(), **initial_words(truth, 25.0))
    channel = Channel(bench, 20, correlator, pair=False, pull_in_set=LONG_PULL_IN,
                      track_set=LONG_TRACK)
    pulled, tracked = await pull_in(channel, 200, 120)

    # One integration in four holds an edge, three fifths in, which leaves a fifth of the prompt
    straddling = [d for d in pulled + tracked if d.symbol_changes]
    dut._log.info("%d of %d dumps straddle a bit edge", len(straddling), len(pulled) + len(tracked))
    assert len(straddling) >= (len(pulled) + len(tracked)) // 5, "too few edges inside integrations"
    check_lock(dut, "bit edge", pulled, tracked, phase_bound=0.12)
    bench.finish()


# Pull-in sweep

SWEEP_SIGNALS = ((0, "1ms"), (1, "1ms"), (0, "short"), (1, "short"))


async def pullin_sweep(dut, name, dopplers, cycles):
    """Masters at the given Dopplers on both bands and both dump periods, all at once, one slot each."""
    bench = await started(dut, cycles)
    for number, (band, period) in enumerate(SWEEP_SIGNALS):
        pull, track = pullin.sets_of(band, period)
        bench.set_coefficients(2 * number, pull)
        bench.set_coefficients(2 * number + 1, track)

    async def sweep(point, slot):
        number = SWEEP_SIGNALS.index((point.band, point.period))
        channel = Channel(bench, slot, pullin.correlator(point), pull_in_set=2 * number,
                          track_set=2 * number + 1)

        async def step(count, mode):
            dump, result = await channel.step(mode, lm.LOOP_COAST)
            return dump, result["carr_disc"], result["freq_disc"]

        return await pullin.run_point(point, step)

    points = pullin.points("1ms", dopplers, seed()) + pullin.points("short", dopplers, seed() + 1)
    assert len(points) <= SLOTS
    tasks = [cocotb.start_soon(sweep(point, slot)) for slot, point in enumerate(points)]
    outcomes = [await task for task in tasks]
    lines = [outcome.line() for outcome in outcomes]
    problems = [problem for outcome in outcomes for problem in outcome.problems()]
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / f"{name}.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        dut._log.info(line)
    bench.finish()
    assert not problems, "\n".join(problems)


@cocotb.test()
async def loop_pullin_sweep(dut):
    """Pull-in at -5 kHz, 2.46 kHz and +5 kHz on both bands at 1 ms and 31 us, against the pull-in figures."""
    await pullin_sweep(dut, "loop_pullin_sweep", pullin.SUBSET, 2_000_000)


@cocotb.test()
async def loop_pullin_sweep_full(dut):
    """Pull-in from -5 kHz to +5 kHz in 500 Hz steps and at 2.46 kHz, both bands, 1 ms and 31 us."""
    await pullin_sweep(dut, "loop_pullin_sweep_full", pullin.DOPPLERS, 4_000_000)


# Relative phase

def rel_errors(dumps):
    error = np.array([d.rel_phase - d.rel_truth for d in dumps])
    return error - np.round(np.mean(error))


@cocotb.test()
async def loop_rel_half_wrap(dut):
    """Differenced discriminator and seed at the half-cycle wrap, open and closed loop."""
    bench = await started(dut, 300_000)
    load_closed_loop_sets(bench)

    # Slave half a cycle from the master, and a few units either side
    jobs = []
    rng = random.Random(seed())
    for count in range(120):
        master = rng.random() if count % 4 else rng.choice([0.5 - ANGLE, 0.5, -0.5 + ANGLE, 0.0])
        offset = 0.5 + rng.choice([-3, -1, 0, 1, 3]) * ANGLE
        prompt = vector(2 ** rng.uniform(12, 30), master)
        slave = vector(2 ** rng.uniform(12, 30), master + offset)
        jobs.append(bench.submit(Job(dump_fields(
            60 + count % 8, role=lm.ROLE_MASTER, generation=count % 16, prompt_i=prompt[0],
            prompt_q=prompt[1], slave_i=slave[0], slave_q=slave[1], rel_freq=hz_to_word(2.0)),
            mode=lm.LOOP_TRACK, rel_mode=lm.LOOP_SEED if count % 2 else lm.LOOP_TRACK,
            pull_in_set=L1_PULL_IN, track_set=L1_TRACK)))
    await bench.drain()
    for job in jobs:
        d, r = job.dump, job.result
        exact = exact_angle(d["slave_i"], d["slave_q"]) - exact_angle(d["prompt_i"], d["prompt_q"])
        assert abs(folded_error(r["rel_disc"] * ANGLE, exact, 1.0)) <= BOUND
        if job.rel_mode == lm.LOOP_SEED:
            assert r["rel_phase_step"] == r["rel_disc"] << 16
            assert abs(r["rel_phase_step"]) >= (1 << 31) - (8 << 16)

    # Closed loop: truth relative phase on the wrap when the slave is seeded from zero
    baseline = Baseline(yaw_rate=0.0, elevation=15.0)
    baseline.offset = 7.5 - float(baseline.relative_phase(0.0))
    truth = l1_truth(baseline=baseline, symbols=random_bits(60, seed()))
    correlator = Correlator(truth, seed=seed(), **initial_words(truth, 0.5))
    channel = Channel(bench, 30, correlator, pull_in_set=L1_PULL_IN, track_set=L1_TRACK)
    history = []
    for count in range(500):
        if count < 60:
            rel_mode = lm.LOOP_COAST
        elif count == 60:
            rel_mode = lm.LOOP_SEED
        else:
            rel_mode = lm.LOOP_TRACK
        dump, result = await channel.step(lm.LOOP_TRACK, rel_mode)
        if count == 60:
            dut._log.info("seed on the wrap: relative discriminator %d, step %d",
                          result["rel_disc"], result["rel_phase_step"])
            assert abs(result["rel_disc"]) > 0.4 / ANGLE
        if count > 60:
            history.append(dump)
    error = rel_errors(history[100:])
    dut._log.info("relative phase error on the wrap %.4f cycle RMS, %.4f worst",
                  np.sqrt(np.mean(error ** 2)), np.max(np.abs(error)))
    assert np.max(np.abs(error)) < 0.1, "relative phase slipped at the half-cycle wrap"
    bench.finish()


@cocotb.test()
async def loop_rel_phase_accuracy(dut):
    """Slave relative phase within 0.02 cycle RMS of truth over 1,000 dumps after lock."""
    bench = await started(dut, 600_000)
    load_closed_loop_sets(bench)
    baseline = Baseline(length=2.0, yaw_rate=30.0, elevation=15.0, azimuth=40.0, offset=0.27)
    truth = l1_truth(cn0=45.0, baseline=baseline, symbols=random_bits(200, seed()))
    correlator = Correlator(truth, seed=seed(), **initial_words(truth, 40.0))
    channel = Channel(bench, 14, correlator, pull_in_set=L1_PULL_IN, track_set=L1_TRACK)

    pull_dumps, seed_dump, settle, measured = 400, 450, 200, 1000
    history = []
    for count in range(seed_dump + settle + measured + 1):
        mode = lm.LOOP_PULL_IN if count < pull_dumps else lm.LOOP_TRACK
        if count < seed_dump:
            rel_mode = lm.LOOP_COAST
        elif count == seed_dump:
            rel_mode = lm.LOOP_SEED
        else:
            rel_mode = lm.LOOP_TRACK
        dump, _ = await channel.step(mode, rel_mode)
        history.append(dump)

    locked = history[seed_dump - 50:seed_dump]
    frequency = np.mean([d.frequency_error for d in locked])
    phase = np.max([abs(wrap_half(2 * d.phase_error) / 2) for d in locked])
    assert abs(frequency) < 2.0 and phase < 0.1, (
        f"master not locked before the seed: {frequency:.2f} Hz, {phase:.3f} cycle")
    window = history[seed_dump + settle + 1:]
    assert len(window) == measured
    error = rel_errors(window)
    rms = float(np.sqrt(np.mean(error ** 2)))
    message = (f"relative phase error {rms:.4f} cycle RMS over {measured} dumps "
               f"(worst {np.max(np.abs(error)):.4f}), limit 0.02")
    print(message)
    dut._log.info(message)
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / "rel_phase_rms.txt").write_text(
        f"{rms:.5f} cycle RMS, {measured} dumps at 45 dB-Hz, 2 m baseline at 30 deg/s, "
        f"1 ms, SEED {os.environ.get('COCOTB_RANDOM_SEED', 'not set')}\n")
    assert rms <= 0.02, message
    bench.finish()


# Throughput

@cocotb.test()
async def loop_burst_112(dut):
    """112 jobs offered together: one every 16 cycles, each result 60 cycles after its job."""
    bench = await started(dut, 20_000)
    rng = random.Random(seed())
    for number in range(lm.NUM_SETS):
        bench.set_coefficients(number, lm.coefficient_set(L1_DESIGN))

    first = bench.cycle
    jobs = [bench.submit(Job(random_dump(rng, slot, 0, role=lm.ROLE_SINGLE)))
            for slot in range(SLOTS)]
    await bench.drain()
    accepted = [job.accepted_at for job in jobs]
    intervals = np.diff(accepted)
    latency = jobs[-1].taken_at - first + 1
    message = (f"112 jobs: initiation interval {intervals.max()} cycles, last result "
               f"{latency} cycles after the jobs arrived")
    print(message)
    dut._log.info(message)
    assert intervals.max() <= lm.INTERVAL and intervals.min() == lm.INTERVAL
    assert all(job.taken_at == job.accepted_at + lm.LATENCY for job in jobs)
    assert latency <= (lm.INTERVAL - 1) + (SLOTS - 1) * lm.INTERVAL + lm.LATENCY + 1

    # Again with a slow reader: four held jobs close the port and nothing is lost or reordered
    bench.backpressure = 0.7
    jobs = [bench.submit(Job(random_dump(rng, slot, 0))) for slot in range(SLOTS)]
    await bench.drain()
    taken = [job.taken_at for job in jobs]
    assert taken == sorted(taken) and all(job.result is not None for job in jobs)
    dut._log.info("slow reader: %d jobs in %d cycles", len(jobs), taken[-1] - jobs[0].offered_at)
    bench.finish()


# Modes and write-back

def pair_dump(slot, generation, master, slave, early=(9000, 0), late=(7000, 0), **words):
    prompt = vector(60000, master)
    other = vector(45000, slave)
    early = vector(abs(complex(*early)), master)
    late = vector(abs(complex(*late)), master)
    return dump_fields(slot, role=lm.ROLE_MASTER, generation=generation, prompt_i=prompt[0],
                       prompt_q=prompt[1], slave_i=other[0], slave_q=other[1], early_i=early[0],
                       early_q=early[1], late_i=late[0], late_q=late[1],
                       carr_freq=words.get("carr_freq", hz_to_word(1200.0)),
                       code_rate=words.get("code_rate", chip_rate_to_word(1.023e6)),
                       rel_freq=words.get("rel_freq", hz_to_word(1.5)))


def same_except(first, second, ignored=()):
    skip = {"slot", "index", *ignored}
    return {name: (first[name], second[name]) for name in first
            if name not in skip and first[name] != second[name]}


@cocotb.test()
async def loop_modes(dut):
    """Pull-in, track, coast and seed, each against its rule and the model."""
    bench = await started(dut, 100_000)
    pull = lm.coefficient_set(L1_DESIGN)
    bench.set_coefficients(2, pull)
    bench.set_coefficients(5, lm.tracking_twin(pull))
    sequence = [(0.03, 0.21), (0.05, 0.24), (0.04, 0.26), (0.02, 0.22)]

    async def run(slot, mode, rel_mode, pull_in_set=2, track_set=5, steps=sequence, skip=()):
        results = []
        for count, (master, slave) in enumerate(steps):
            this_mode = mode[count] if isinstance(mode, list) else mode
            this_rel = rel_mode[count] if isinstance(rel_mode, list) else rel_mode
            if count in skip:
                continue
            results.append(await bench.run(Job(pair_dump(slot, 3, master, slave), mode=this_mode,
                                               rel_mode=this_rel, pull_in_set=pull_in_set,
                                               track_set=track_set)))
        return results

    # Pull-in takes the pull-in set and track the tracking set
    pulled = await run(10, lm.LOOP_PULL_IN, lm.LOOP_PULL_IN, pull_in_set=2, track_set=5)
    swapped = await run(12, lm.LOOP_TRACK, lm.LOOP_TRACK, pull_in_set=5, track_set=2)
    for a, b in zip(pulled, swapped):
        assert not same_except(a, b), same_except(a, b)
    tracked = await run(14, lm.LOOP_TRACK, lm.LOOP_TRACK)
    assert any(same_except(a, b) for a, b in zip(pulled[1:], tracked[1:])), "sets had no effect"

    # Seed on the carrier and code loops is track
    seeded = await run(16, lm.LOOP_SEED, lm.LOOP_TRACK)
    for a, b in zip(seeded, tracked):
        assert not same_except(a, b), same_except(a, b)

    # Coast holds the words and leaves the filters as they were, but for the stored angle
    coasting = await run(18, [lm.LOOP_TRACK, lm.LOOP_COAST, lm.LOOP_TRACK, lm.LOOP_TRACK],
                         [lm.LOOP_TRACK, lm.LOOP_COAST, lm.LOOP_TRACK, lm.LOOP_TRACK])
    skipped = await run(20, lm.LOOP_TRACK, lm.LOOP_TRACK, skip=(1,))
    held = coasting[1]
    dump = pair_dump(18, 3, *sequence[1])
    assert (held["carr_freq"], held["code_rate"], held["rel_freq"], held["rel_phase_step"]) == (
        dump["carr_freq"], dump["code_rate"], dump["rel_freq"], 0)
    assert not same_except(coasting[2], skipped[1], ignored=("freq_disc",))
    assert not same_except(coasting[3], skipped[2])

    # Relative seed steps by the discriminator and restarts the integrator from the dump's word
    seeds = await run(22, lm.LOOP_TRACK,
                      [lm.LOOP_TRACK, lm.LOOP_SEED, lm.LOOP_TRACK, lm.LOOP_TRACK])
    step = seeds[1]
    assert step["rel_phase_step"] == step["rel_disc"] << 16 and step["rel_disc"] != 0
    assert step["rel_freq"] == dump["rel_freq"]
    fresh = await run(24, lm.LOOP_TRACK, [lm.LOOP_SEED, lm.LOOP_TRACK, lm.LOOP_TRACK],
                      steps=sequence[1:])
    assert [r["rel_freq"] for r in seeds[2:]] == [r["rel_freq"] for r in fresh[1:]]

    # Relative coast, and the relative loop of a single
    coast_rel = await run(26, lm.LOOP_TRACK, lm.LOOP_COAST)
    for result in coast_rel:
        assert (result["rel_freq"], result["rel_phase_step"]) == (dump["rel_freq"], 0)
    single = await bench.run(Job(dict(pair_dump(28, 3, 0.1, 0.3), role=lm.ROLE_SINGLE, slave_i=0,
                                      slave_q=0, rel_freq=0), rel_mode=lm.LOOP_SEED))
    seen = (single["rel_disc"], single["slave_mag"], single["rel_freq"], single["rel_phase_step"])
    assert seen == (0, 0, 0, 0), seen
    bench.finish()


@cocotb.test()
async def loop_writeback_reject(dut):
    """A refused verdict leaves the loop state as it was and breaks the FLL chain."""
    bench = await started(dut, 100_000)
    pull = lm.coefficient_set(L1_DESIGN)
    bench.set_coefficients(0, pull)
    bench.set_coefficients(1, lm.tracking_twin(pull))
    steps = [(0.02, 0.3), (0.07, 0.33), (0.05, 0.28), (0.01, 0.31)]

    async def run(slot, mode, refuse=(), skip=(), generation=5, steps=steps):
        results = {}
        for count, (master, slave) in enumerate(steps):
            if count in skip:
                continue
            job = Job(pair_dump(slot, generation, master, slave), mode=mode,
                      rel_mode=lm.LOOP_TRACK, accept=count not in refuse)
            results[count] = await bench.run(job)
        return results

    # Tracking set: a refused job and a job never sent leave identical state
    refused = await run(40, lm.LOOP_TRACK, refuse=(1,))
    missing = await run(42, lm.LOOP_TRACK, skip=(1,))
    assert not same_except(refused[2], missing[2], ignored=("freq_disc",))
    assert refused[2]["freq_disc"] == 0 and missing[2]["freq_disc"] != 0
    assert not same_except(refused[3], missing[3])

    # Pull-in set: the FLL restarts its difference after the refused dump
    refused = await run(44, lm.LOOP_PULL_IN, refuse=(1,))
    assert refused[2]["freq_disc"] == 0 and refused[3]["freq_disc"] != 0

    # A refused first job leaves the slot unknown, so the next one starts afresh
    first = await run(46, lm.LOOP_TRACK, refuse=(0,))
    alone = await run(48, lm.LOOP_TRACK, skip=(0,))
    assert not same_except(first[1], alone[1])

    # Several refusals in a row
    many = await run(50, lm.LOOP_TRACK, refuse=(1, 2))
    once = await run(52, lm.LOOP_TRACK, skip=(1, 2))
    assert not same_except(many[3], once[3], ignored=("freq_disc",))

    # A new generation starts afresh even after accepted jobs
    await run(54, lm.LOOP_TRACK, steps=steps[:2])
    restarted = await run(54, lm.LOOP_TRACK, generation=6, steps=steps[2:])
    clean = await run(56, lm.LOOP_TRACK, generation=6, steps=steps[2:])
    assert not same_except(restarted[0], clean[0]) and not same_except(restarted[1], clean[1])
    bench.finish()


# Reset

@cocotb.test()
async def loop_reset(dut):
    """Reset in mid-traffic, write-backs during reset, and a job in the first cycle after it."""
    bench = await started(dut, 100_000, backpressure=0.2)
    rng = random.Random(seed())
    for number in range(lm.NUM_SETS):
        bench.set_coefficients(number, [random_word(rng) for _ in range(lm.COEF_WORDS)])

    # Give a few slots a history first
    late = []
    for count in range(60):
        bench.submit(Job(random_dump(rng, count % 6, 1), mode=lm.LOOP_TRACK,
                         rel_mode=lm.LOOP_TRACK))
    await bench.drain()

    for round_number in range(4):
        for count in range(30):
            bench.submit(Job(random_dump(rng, count % 6, 1), mode=rng.randrange(4),
                             rel_mode=rng.randrange(4), pull_in_set=rng.randrange(8),
                             track_set=rng.randrange(8)))
        for _ in range(rng.randrange(16)):
            await RisingEdge(dut.clk)
        while len(bench.held) < 2 + round_number % 3:
            await RisingEdge(dut.clk)

        # The head of the queue is the first job offered after the release
        head = bench.jobs[0]
        lost = len(bench.lost)
        releases = len(bench.released_at)
        bench.reset(cycles=rng.randint(2, 9), writeback=(head.slot, 1))
        while len(bench.released_at) == releases:
            await RisingEdge(dut.clk)
        assert len(bench.lost) > lost, "no job was in flight at the reset"
        await bench.drain()
        if head.accepted_at != lm.INTERVAL:
            late.append(f"reset {round_number}: first job accepted in cycle {head.accepted_at}")

        # Its slot forgot its loop state, so a never-used slot gives the same result
        twin = await bench.run(Job(dict(head.dump, slot=100 + round_number), mode=head.mode,
                                   rel_mode=head.rel_mode, pull_in_set=head.pull_in_set,
                                   track_set=head.track_set))
        assert not same_except(head.result, twin), same_except(head.result, twin)
        dut._log.info("reset %d: %d jobs lost, first job after it accepted in cycle %d",
                      round_number, len(bench.lost) - lost, head.accepted_at)
    bench.finish()
    assert not late and not bench.first_cycle_faults, "\n".join(late + bench.first_cycle_faults)

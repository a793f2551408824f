"""bk_acq tests against the exhaustive search of the acquisition model."""

from dataclasses import replace
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from acq_env import (
    JOB,
    NUM_PE,
    RESET_LOW,
    AcqBench,
    code_values,
    exact_rate,
    gold_code,
    memory_chips,
    planted,
    random_job,
    to_int,
)
from bk_model import acq
from tbutil import watchdog

ROOT = Path(__file__).resolve().parents[3]
PASS_LIMIT = 1024
SEARCH_LIMIT = 1_500_000


async def start_bench(dut, cycles):
    cocotb.start_soon(watchdog(dut.clk, cycles))
    bench = AcqBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    assert bench.num_pe == NUM_PE, f"the harness was built with {bench.num_pe} PEs, these tests assume {NUM_PE}"
    return bench


def noise_capture(rng, count):
    return rng.integers(-8, 8, count), rng.integers(-8, 8, count)


def shaped_capture(rng, chips, code_rate, span, blocks, amplitude=6):
    """I samples holding the code at hypothesis h over its own block of code samples.

    Hypothesis h gets s x c(n) at capture sample 2h + n for n in its block, so its power grows with
    the block length while other hypotheses see a random sum. `blocks` is [(h, first n, length)].
    """
    d_i = rng.integers(-1, 2, span)
    d_q = np.zeros(span, dtype=np.int64)
    for hypothesis, first, length in blocks:
        numbers = np.arange(first, first + length)
        d_i[2 * hypothesis + numbers] = amplitude * code_values(chips, code_rate, numbers)
    return d_i, d_q


def rising_job(code_length, hyp_count, hyp_start=0):
    period = 2 * code_length
    return acq.Job(
        code_src=acq.CODE_SRC_MEMORY, code_lane=1, code_index=5, code_length=code_length,
        period_samples=period, code_rate=exact_rate(code_length, period), center_freq=0, bin_step=0,
        bin_count=1, hyp_start=hyp_start, hyp_count=hyp_count, coherent=1, noncoherent=1,
    )


@cocotb.test()
async def acq_winner_random(dut):
    """Random jobs on noise and planted signals, with random capture words that the replay words are taken
    against, every bin and segment against the exhaustive model."""
    bench = await start_bench(dut, 900_000)
    rng = bench.np_rng

    for number in range(12):
        job, chips = random_job(bench.rng)
        shape = acq.plan(job, NUM_PE)
        bench.load_code(chips)
        if number % 3 == 2:
            d_i, d_q = noise_capture(rng, shape.span)
        else:
            truth = bench.rng.randrange(job.hyp_start, job.hyp_start + job.hyp_count)
            freq = acq.wipe_word(job, bench.rng.randrange(job.effective().bin_count))
            d_i, d_q = planted(rng, shape.span, chips, job.code_rate, truth, bench.rng.uniform(1, 4),
                               freq, noise=bench.rng.uniform(0.5, 3))
        bench.load_capture(d_i, d_q)
        # Slow replay starts and slow code copies on some jobs
        dut.segment_gap.value = bench.rng.choice((0, 0, 3, 40))
        dut.copy_cycles.value = bench.rng.choice((1, 150, 700))
        measured = await bench.search(job)
        bench.check(job, measured, f"job {number} {job}")

    # Reads that wrap around the capture RAM, then hypothesis numbers that wrap at 16 bits
    dut.segment_gap.value = 0
    chips = memory_chips(bench.rng, 64)
    bench.load_code(chips)
    for hyp_start in (32_760, 65_530):
        job = acq.Job(code_src=acq.CODE_SRC_MEMORY, code_lane=2, code_index=13, code_length=64,
                      period_samples=256, code_rate=1 << 30, center_freq=bench.rng.randrange(1 << 32),
                      bin_step=1 << 26, bin_count=2, hyp_start=hyp_start, hyp_count=30, coherent=1,
                      noncoherent=2)
        first = (2 * hyp_start) % acq.CAPTURE_SAMPLES
        count = acq.plan(job, NUM_PE).total + 2 * 30
        d_i, d_q = planted(rng, count, chips, 1 << 30, 7, 3.0)
        bench.load_capture(d_i, d_q, base=first)
        measured = await bench.search(job)
        bench.check(job, measured, f"hypotheses from {hyp_start}")

    # Too few hypotheses for a runner-up
    job = replace(job, hyp_start=100, hyp_count=3, bin_count=1)
    shape = acq.plan(job, NUM_PE)
    d_i, d_q = noise_capture(rng, shape.span)
    bench.load_capture(d_i, d_q)
    measured = await bench.search(job)
    expected = bench.check(job, measured, "three hypotheses")
    assert (expected[0].second_hyp, expected[0].second_power) == (acq.NO_HYP, 0)

    await bench.check_result_file()


@cocotb.test()
async def acq_rising_peak(dut):
    """Powers rising over four hypotheses: the runner-up is three before the best."""
    bench = await start_bench(dut, 400_000)
    rng = bench.np_rng
    code_length = 512
    hyp_count = 40
    job = rising_job(code_length, hyp_count)
    shape = acq.plan(job, NUM_PE)
    lengths = (110, 170, 230, 290)

    # Rising at the start, across the first pass boundary and at the end of the bin, then falling
    cases = [
        ("rising at j = 0 to 3", [0, 1, 2, 3], lengths),
        ("rising across the pass boundary", [14, 15, 16, 17], lengths),
        ("rising at the end of the bin", [36, 37, 38, 39], lengths),
        ("falling at j = 0 to 3", [0, 1, 2, 3], lengths[::-1]),
        ("rising then a lower peak far off", [20, 21, 22, 23, 31], (110, 170, 230, 290, 60)),
    ]
    for label, hyps, sizes in cases:
        for _ in range(20):
            chips = memory_chips(bench.rng, code_length)
            first = 0
            blocks = []
            for hypothesis, size in zip(hyps, sizes):
                blocks.append((hypothesis, first, size))
                first += size
            d_i, d_q = shaped_capture(rng, chips, job.code_rate, shape.span, blocks)
            memory = acq.CaptureMemory()
            memory.store(d_i, d_q)
            powers = acq.bin_powers(memory, job, chips, 0, NUM_PE)
            four = [powers[h] for h in hyps[:4]]
            steps = list(zip(four, four[1:]))
            monotonic = all(a < b for a, b in steps) or all(a > b for a, b in steps)
            ends = (hyps[3], hyps[0]) if four[3] > four[0] else (hyps[0], hyps[3])
            others = [p for j, p in enumerate(powers) if j not in hyps[:4]]
            if monotonic and min(four) > max(others):
                result = acq.search_bin(powers, 0, shape.cyclic)
                assert (result.best_hyp, result.second_hyp) == ends, f"{label}: stimulus gave {result}"
                break
        else:
            raise AssertionError(f"{label}: no stimulus in 20 attempts gave the wanted power shape")
        bench.load_code(chips)
        bench.load_capture(d_i, d_q)
        measured = await bench.search(job)
        expected = bench.check(job, measured, label)
        dut._log.info(f"{label}: powers {four}, model and design agree on {expected[0]}")


@cocotb.test()
async def acq_period_wrap(dut):
    """A peak at the period wrap in whole-period (cyclic) and partial-window jobs."""
    bench = await start_bench(dut, 800_000)
    rng = bench.np_rng
    code_length = 64
    period = 4 * code_length
    rate = exact_rate(code_length, period)
    chips = memory_chips(bench.rng, code_length)
    bench.load_code(chips)
    whole = period // 2

    cases = [
        # label, hyp_start, hyp_count, true delay in decimated samples
        ("cyclic, delay between the last and first hypothesis", 0, whole, 2 * whole - 1),
        ("cyclic, peak on hypothesis 1", 0, whole, 2),
        ("cyclic, peak on the last hypothesis", 0, whole, 2 * (whole - 1)),
        ("cyclic, one hypothesis past the period", 0, whole + 1, 2 * whole - 1),
        ("cyclic, odd period", 0, 65, 128),
        ("partial window across the wrap", whole - 6, 12, 2 * whole - 1),
        ("partial window, odd period, one peak at both ends", 0, 127, 254),
    ]
    for label, hyp_start, hyp_count, delay in cases:
        job_period = (129 if "cyclic" in label else 255) if "odd" in label else period
        job_rate = exact_rate(code_length, job_period) if "odd" in label else rate
        job = acq.Job(code_src=acq.CODE_SRC_MEMORY, code_lane=0, code_index=2, code_length=code_length,
                      period_samples=job_period, code_rate=job_rate, center_freq=0, bin_step=1 << 24,
                      bin_count=2, hyp_start=hyp_start, hyp_count=hyp_count, coherent=2, noncoherent=1)
        shape = acq.plan(job, NUM_PE)
        assert shape.cyclic == ("cyclic" in label), f"{label}: plan says cyclic = {shape.cyclic}"
        d_i, d_q = planted(rng, shape.span, chips, job_rate, 0, 4.0, 0, noise=0.7, offset=delay)
        bench.load_capture(d_i, d_q)
        measured = await bench.search(job)
        expected = bench.check(job, measured, label)
        dut._log.info(f"{label}: {expected[0]}")
        if label.startswith("partial window, odd"):
            assert (expected[0].best_hyp, expected[0].second_hyp) in ((0, 126), (126, 0)), \
                "the stimulus did not put one peak at both ends of the window"


@cocotb.test()
async def acq_ties(dut):
    """Equal powers go to the lowest hypothesis, for the best and for the runner-up."""
    bench = await start_bench(dut, 500_000)
    rng = bench.np_rng
    code_length = 32
    period = 4 * code_length
    rate = exact_rate(code_length, period)
    chips = memory_chips(bench.rng, code_length)
    bench.load_code(chips)

    # All powers zero: best at j = 0, runner-up at j = 3, in every bin
    job = acq.Job(code_src=acq.CODE_SRC_MEMORY, code_length=code_length, period_samples=period,
                  code_rate=rate, center_freq=1 << 28, bin_step=1 << 27, bin_count=3, hyp_start=9,
                  hyp_count=20, coherent=1, noncoherent=1)
    shape = acq.plan(job, NUM_PE)
    bench.load_capture(np.zeros(shape.span, dtype=np.int64), np.zeros(shape.span, dtype=np.int64))
    measured = await bench.search(job)
    expected = bench.check(job, measured, "all zero")
    assert all((r.best_hyp, r.second_hyp, r.best_power) == (9, 12, 0) for r in expected)

    # A capture that repeats every period gives equal powers one period apart
    job = replace(job, center_freq=0, bin_step=0, bin_count=2, hyp_start=0, hyp_count=period + 10)
    shape = acq.plan(job, NUM_PE)
    one_i, one_q = planted(rng, period, chips, rate, 5, 3.0, 0, noise=1.0)
    repeats = -(-shape.span // period)
    bench.load_capture(np.tile(one_i, repeats)[:shape.span], np.tile(one_q, repeats)[:shape.span])
    measured = await bench.search(job)
    expected = bench.check(job, measured, "periodic capture")
    powers = acq.bin_powers(bench.memory, job, chips, 0, NUM_PE)
    half = period // 2
    assert powers[5] == powers[5 + half] == powers[5 + 2 * half], "the stimulus did not repeat"
    assert (expected[0].best_hyp, expected[0].second_hyp) == (5, 5 + half)
    assert expected[0] == replace(expected[1], bin=0), "equal bins differ in the model"

    # Equal runner-up candidates on both sides of the best
    job = replace(job, bin_count=1, hyp_start=0, hyp_count=70)
    shape = acq.plan(job, NUM_PE)
    strong_i, strong_q = planted(rng, period, chips, rate, 30, 3.0, 0, noise=0.0)
    weak_i, weak_q = planted(rng, period, chips, rate, 3, 1.5, 0, noise=0.0)
    repeats = -(-shape.span // period)
    d_i = np.clip(np.tile(strong_i + weak_i, repeats)[:shape.span], -8, 7)
    d_q = np.clip(np.tile(strong_q + weak_q, repeats)[:shape.span], -8, 7)
    bench.load_capture(d_i, d_q)
    powers = acq.bin_powers(bench.memory, job, chips, 0, NUM_PE)
    assert powers[3] == powers[3 + half], "the stimulus did not repeat"
    measured = await bench.search(job)
    expected = bench.check(job, measured, "runner-up tie around the best")
    assert (expected[0].best_hyp, expected[0].second_hyp) == (30, 3), f"stimulus gave {expected[0]}"

    # Saturated powers: a slow code keeps several neighbours of the peak at 2^32 - 1
    code_length = 450
    period = 9000
    rate = exact_rate(code_length, period)
    chips = memory_chips(bench.rng, code_length)
    bench.load_code(chips)
    job = acq.Job(code_src=acq.CODE_SRC_MEMORY, code_length=code_length, period_samples=period,
                  code_rate=rate, bin_count=1, hyp_start=0, hyp_count=16, coherent=1, noncoherent=4)
    shape = acq.plan(job, NUM_PE)
    values = code_values(chips, rate, np.arange(shape.span) - 2 * 8)
    d_i = np.where(values > 0, -8, 7)
    bench.load_capture(d_i, d_i.copy())
    powers = acq.bin_powers(bench.memory, job, chips, 0, NUM_PE)
    saturated = [j for j, p in enumerate(powers) if p == acq.POWER_MAX]
    assert len(saturated) >= 4, f"the stimulus saturated only {saturated}"
    measured = await bench.search(job)
    expected = bench.check(job, measured, "saturated powers")
    assert (expected[0].best_hyp, expected[0].second_hyp) == (saturated[0], saturated[0] + 3)
    dut._log.info(f"saturated at {saturated}: {expected[0]}")


@cocotb.test()
async def acq_pass_budget(dut):
    """Every pass ends within 1,024 cycles of its last replayed sample; the target search, scaled."""
    bench = await start_bench(dut, 800_000)
    rng = bench.np_rng
    code_length = 256
    period = 4 * code_length
    rate = exact_rate(code_length, period)
    bits, init1, init2 = gold_code(bench.rng, 10)
    chips = list(bits[:code_length])

    # Four passes per bin like the target (16, 16, 16, 14), C x K = 4 as in a 4 ms search
    jobs = [
        acq.Job(code_src=acq.CODE_SRC_GOLD, code_index=3, code_length=code_length // 4, lfsr1_init=init1,
                lfsr2_init=init2, period_samples=period // 4, code_rate=rate, center_freq=0,
                bin_step=1 << 25, bin_count=3, hyp_start=0, hyp_count=4 * NUM_PE - 2, coherent=2,
                noncoherent=2),
        acq.Job(code_src=acq.CODE_SRC_GOLD, code_index=3, code_length=code_length, lfsr1_init=init1,
                lfsr2_init=init2, period_samples=period, code_rate=rate, center_freq=1 << 26,
                bin_step=1 << 25, bin_count=2, hyp_start=3, hyp_count=NUM_PE, coherent=1, noncoherent=1),
        acq.Job(code_src=acq.CODE_SRC_GOLD, code_index=3, code_length=code_length, lfsr1_init=init1,
                lfsr2_init=init2, period_samples=period, code_rate=rate, center_freq=0, bin_step=1 << 25,
                bin_count=2, hyp_start=0, hyp_count=NUM_PE + 1, coherent=1, noncoherent=1),
    ]
    worst_drain = 0
    worst_formula_excess = None
    drains = []
    gaps_within = []
    gaps_between = []
    setups = []
    scale_job = None
    for number, job in enumerate(jobs):
        job = job.effective()
        shape = acq.plan(job, NUM_PE)
        bench.load_code(chips[:job.code_length])
        d_i, d_q = planted(rng, shape.span, chips, job.code_rate, 21, 2.0, acq.wipe_word(job, 1))
        bench.load_capture(d_i, d_q)
        measured = await bench.search(job)
        bench.check(job, measured, f"budget job {number}")

        segments = acq.segments(job, NUM_PE)
        setups.append(measured.segments[0]["first"] - measured.accepted)
        for index, (segment, seen) in enumerate(zip(segments, measured.segments)):
            assert seen["last"] - seen["first"] + 1 == segment.length
            if index + 1 < len(segments):
                gap = measured.segments[index + 1]["first"] - seen["last"] - 1
                if (index + 1) % shape.passes == 0:
                    gaps_between.append(gap)
                else:
                    gaps_within.append(gap)
        for bin_number, entry in enumerate(measured.bins):
            last_segment = measured.segments[(bin_number + 1) * shape.passes - 1]
            hyps = segments[(bin_number + 1) * shape.passes - 1].hyps
            drain = entry["cycle"] - last_segment["last"]
            drains.append((drain, hyps))
            worst_drain = max(worst_drain, drain)
            excess = drain - (hyps + 68 + NUM_PE // 8 + 3)
            worst_formula_excess = max(excess, worst_formula_excess if worst_formula_excess is not None else excess)
        if number == 0:
            scale_job = (job, shape, measured)

    # The target search at the product size, from the figures measured here
    product_pe = 512
    product_n = 16_368
    product_hyps = 2_046
    product_bins = 21
    product_passes = -(-product_hyps // product_pe)
    last_pass_hyps = product_hyps - (product_passes - 1) * product_pe
    replayed = product_bins * sum(product_n + 2 * (min(product_pe, product_hyps - q * product_pe) - 1)
                                  for q in range(product_passes))
    gap_within = max(gaps_within)
    gap_between = max(gaps_between)
    gaps = product_bins * (product_passes - 1) * gap_within + (product_bins - 1) * gap_between
    job, shape, measured = scale_job
    test_last_hyps = acq.segments(job, NUM_PE)[-1].hyps
    test_drain = measured.bins[-1]["cycle"] - measured.segments[-1]["last"]
    drain = test_drain - test_last_hyps - NUM_PE // 8 + last_pass_hyps + product_pe // 8
    setup = max(setups)
    total = setup + replayed + gaps + drain

    lines = [
        "Acquisition cycle budget, measured on the bk_acq bench (make test BENCH=acq TESTCASE=acq_pass_budget)",
        f"Test size: {NUM_PE} PEs. Passes measured: {len(drains)} bin-closing passes in {len(jobs)} jobs.",
        f"Worst pass end after its last replayed sample: {worst_drain} cycles (limit {PASS_LIMIT})",
        f"Worst excess over Hq + 68 + NUM_PE/8 + 3, which counts from the sample entering the chain "
        f"rather than from the port: {worst_formula_excess} cycles",
        "Only a bin's last pass shows its end at the ports (bin_valid); the passes before it hand the "
        "token on inside the chain and are not timed here.",
        f"Drains (cycles, hypotheses of the pass): {drains}",
        f"Idle cycles between segments of one bin: worst {gap_within}; between bins: worst {gap_between}",
        f"Search set-up, request taken to first replayed sample: worst {setup} cycles (Gold code, no copy)",
        "",
        "Target search scaled to 512 PEs from the figures above (not simulated at that size):",
        f"2,046 hypotheses, 21 bins, N = {product_n}: {product_bins * product_passes} passes",
        f"  replayed samples             {replayed}",
        f"  idle between segments        {gaps}",
        f"  set-up                       {setup}",
        f"  last pass drain (scaled)     {drain}",
        f"  total                        {total} cycles (limit {SEARCH_LIMIT})",
        "The memory-code copy and bk_acqq's job handling are not part of this bench and not included.",
    ]
    results = ROOT / "build" / "acq" / "results"
    results.mkdir(parents=True, exist_ok=True)
    (results / "acq_budget.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        dut._log.info(line)

    assert worst_drain <= PASS_LIMIT, f"a pass ended {worst_drain} cycles after its last sample"
    assert total < SEARCH_LIMIT, f"the scaled target search takes {total} cycles"


@cocotb.test()
async def acq_reset(dut):
    """Reset in the middle of a search, and a search request in the first cycle after it."""
    bench = await start_bench(dut, 300_000)
    rng = bench.np_rng
    chips = memory_chips(bench.rng, 128)
    bench.load_code(chips)
    job = acq.Job(code_src=acq.CODE_SRC_MEMORY, code_lane=3, code_index=1, code_length=128,
                  period_samples=256, code_rate=1 << 31, center_freq=0, bin_step=1 << 25, bin_count=4,
                  hyp_start=4, hyp_count=40, coherent=1, noncoherent=2)
    shape = acq.plan(job, NUM_PE)
    d_i, d_q = planted(rng, shape.span, chips, job.code_rate, 30, 3.0, acq.wipe_word(job, 2))
    bench.load_capture(d_i, d_q)

    # A complete search first, so the result file holds entries that reset must clear
    measured = await bench.search(job)
    bench.check(job, measured, "before reset")

    # Second search, cut by reset once two bins are out
    await FallingEdge(dut.clk)
    present(dut, job)
    await bench.transfer(dut.search_ready)
    dut.search_valid.value = 0
    bins_before = to_int(dut.bin_count)
    while to_int(dut.bin_count) - bins_before < 2:
        await ClockCycles(dut.clk, 8)
    await ClockCycles(dut.clk, 300)
    assert to_int(dut.busy) == 1, "the search ended before the reset could cut it"

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(5):
        await ReadOnly()
        high = [name for name in RESET_LOW if getattr(dut, name).value != 0]
        assert not high, f"{high} high during reset"
        await FallingEdge(dut.clk)

    # Release and ask at once; the request must wait for a later cycle
    job = replace(job, bin_count=2, hyp_start=0, hyp_count=20)
    bench.written_bins = {}
    present(dut, job)
    dut.rst_n.value = 1
    await ReadOnly()
    high = [name for name in RESET_LOW if getattr(dut, name).value != 0]
    assert not high, f"{high} high in the first cycle after reset"
    measured = await bench.search(job)
    bench.check(job, measured, "first search after reset")
    await bench.check_result_file()


def present(dut, job):
    job = job.effective()
    shape = acq.plan(job, NUM_PE)
    dut.search_job.value = JOB.pack(**job.as_dict())
    dut.search_coherent.value = shape.coherent_length
    dut.search_total.value = shape.total
    dut.search_cyclic.value = int(shape.cyclic)
    dut.search_valid.value = 1

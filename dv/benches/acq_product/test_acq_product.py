"""bk_acq at 512 PEs: pass overhead and the target search, against the exhaustive model."""

from dataclasses import replace
from pathlib import Path

import cocotb

from acq_env import AcqBench, exact_rate, gold_code, planted
from bk_model import acq
from tbutil import watchdog

ROOT = Path(__file__).resolve().parents[3]
PRODUCT_PE = 512
PASS_LIMIT = 1024
SEARCH_LIMIT = 1_500_000
CODE_LENGTH = 1023
PERIOD = 4092


async def start_bench(dut, cycles):
    cocotb.start_soon(watchdog(dut.clk, cycles))
    bench = AcqBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    assert bench.num_pe == PRODUCT_PE, f"the harness was built with {bench.num_pe} PEs"
    return bench


def target_job(init1, init2, bins, coherent, noncoherent):
    return acq.Job(code_src=acq.CODE_SRC_GOLD, code_index=6, code_length=CODE_LENGTH, lfsr1_init=init1,
                   lfsr2_init=init2, period_samples=PERIOD, code_rate=exact_rate(CODE_LENGTH, PERIOD),
                   center_freq=(-10 << 22) & acq.WORD_MASK, bin_step=1 << 22, bin_count=bins, hyp_start=0,
                   hyp_count=2046, coherent=coherent, noncoherent=noncoherent)


def closing_drain(hyps, num_pe):
    """Cycles from a bin's last replayed sample to its bin_valid, as the pipeline gives them."""
    return hyps + 79 + num_pe // 8 - (hyps - 1) // 8


def timing(job, measured, num_pe):
    """Per-pass figures of one search from the bench logs."""
    segments = acq.segments(job, num_pe)
    shape = acq.plan(job, num_pe)
    assert len(measured.segments) == len(segments), "segment count differs from the plan"
    passes = []
    for index, (segment, seen) in enumerate(zip(segments, measured.segments)):
        assert seen["last"] - seen["first"] + 1 == segment.length, f"segment {index} sent " \
            f"{seen['last'] - seen['first'] + 1} samples, expected {segment.length}"
        closing = (index + 1) % shape.passes == 0
        if closing:
            end = measured.bins[index // shape.passes]["cycle"]
        else:
            end = measured.segments[index + 1]["first"] - 1
        passes.append({"hyps": segment.hyps, "length": segment.length, "closing": closing,
                       "overhead": end - seen["last"]})
    return passes


def write_lines(name, lines, log):
    results = ROOT / "build" / "acq_product" / "results"
    results.mkdir(parents=True, exist_ok=True)
    (results / name).write_text("\n".join(lines) + "\n")
    for line in lines:
        log.info(line)


async def run_target(dut, bench, job, truth_hyp, truth_bin):
    """Plants the code at one hypothesis and bin, searches, and checks every bin and the winner."""
    shape = acq.plan(job, bench.num_pe)
    bits, _, _ = bench.gold
    d_i, d_q = planted(bench.np_rng, shape.span, bits, job.code_rate, truth_hyp, 1.2,
                       acq.wipe_word(job, truth_bin), noise=2.0)
    bench.load_capture(d_i, d_q)
    measured = await bench.search(job)
    expected = bench.check(job, measured, "target search")
    winner = acq.job_winner(expected)
    assert (winner.bin, winner.best_hyp) == (truth_bin, truth_hyp), \
        f"the model's winner {winner} is not the planted hypothesis {truth_hyp} in bin {truth_bin}"
    return measured, expected, winner


@cocotb.test()
async def acq_product_pass(dut):
    """The target's four passes per bin (512, 512, 512, 510), then single-pass bins of 512, every pass timed."""
    bench = await start_bench(dut, 200_000)
    bits, init1, init2 = gold_code(bench.rng, 10)
    bench.gold = (bits, init1, init2)
    bench.load_code(bits)
    jobs = [
        (target_job(init1, init2, bins=2, coherent=1, noncoherent=1).effective(), 1300, 1),
        (replace(target_job(init1, init2, bins=2, coherent=1, noncoherent=1), hyp_start=1000,
                 hyp_count=PRODUCT_PE).effective(), 1200, 0),
    ]
    lines = [f"bk_acq at {bench.num_pe} PEs, N = {PERIOD} (make test BENCH=acq_product TESTCASE=acq_product_pass)",
             "Job  pass  hypotheses  replayed  cycles after the last replayed sample"]
    errors = []
    for number, (job, truth_hyp, truth_bin) in enumerate(jobs):
        measured, expected, winner = await run_target(dut, bench, job, truth_hyp, truth_bin)
        lines.append(f"Job {number}: {job.hyp_count} hypotheses from {job.hyp_start}, {job.bin_count} bins; winner "
                     f"{winner.best_hyp} in bin {winner.bin}, power {winner.best_power}, runner-up "
                     f"{expected[winner.bin].second_hyp} at {expected[winner.bin].second_power}, equal to the model")
        for index, entry in enumerate(timing(job, measured, bench.num_pe)):
            kind = "to bin_valid" if entry["closing"] else "to the next segment"
            lines.append(f"{number:3d}  {index:4d}  {entry['hyps']:10d}  {entry['length']:8d}  "
                         f"{entry['overhead']:5d} {kind}")
            if entry["overhead"] > PASS_LIMIT:
                errors.append(f"job {number} pass {index} took {entry['overhead']} cycles beyond its samples")
            wanted = closing_drain(entry["hyps"], bench.num_pe)
            if entry["closing"] and entry["overhead"] != wanted:
                errors.append(f"job {number} pass {index} closed its bin {entry['overhead']} cycles after its "
                              f"last sample, the pipeline gives {wanted}")
        lines.append(f"Job {number}: search taken to last bin_valid {measured.bins[-1]['cycle'] - measured.accepted} "
                     "cycles")
    lines.append("A pass that does not close its bin hands its token on inside the chain, so its end is not seen "
                 "at the ports; its figure is the idle time before the next segment.")
    write_lines("acq_product_pass.txt", lines, dut._log)
    assert not errors, "; ".join(errors)


@cocotb.test()
async def acq_target_search(dut):
    """The target search, 2,046 hypotheses, 21 bins, 4 ms, timed end to end."""
    bench = await start_bench(dut, 1_700_000)
    bits, init1, init2 = gold_code(bench.rng, 10)
    bench.gold = (bits, init1, init2)
    bench.load_code(bits)
    job = target_job(init1, init2, bins=21, coherent=2, noncoherent=2).effective()
    assert acq.plan(job, bench.num_pe).total == 16_368
    measured, expected, winner = await run_target(dut, bench, job, truth_hyp=777, truth_bin=13)

    passes = timing(job, measured, bench.num_pe)
    replayed = sum(entry["length"] for entry in passes)
    worst = max(entry["overhead"] for entry in passes)
    total = measured.bins[-1]["cycle"] - measured.accepted
    lines = [f"bk_acq at {bench.num_pe} PEs, 2,046 hypotheses, 21 bins, C = 2, K = 2, N = 16,368 "
             "(make test BENCH=acq_product TESTCASE=acq_target_search)",
             f"Passes: {len(passes)}, replayed samples: {replayed}",
             f"Worst pass overhead after its last replayed sample: {worst} cycles (limit {PASS_LIMIT})",
             f"Set-up, search taken to first replayed sample: {measured.segments[0]['first'] - measured.accepted}",
             f"Search taken to last bin_valid: {total} cycles (limit {SEARCH_LIMIT})",
             f"Winner {winner.best_hyp} in bin {winner.bin}, power {winner.best_power}, runner-up "
             f"{expected[winner.bin].second_hyp} at {expected[winner.bin].second_power}, every bin equal to the model",
             "Gold code, so no code copy; the job queue's own handling is not in this bench."]
    write_lines("acq_target_search.txt", lines, dut._log)
    assert worst <= PASS_LIMIT, f"a pass took {worst} cycles beyond its replayed samples"
    assert total < SEARCH_LIMIT, f"the target search took {total} cycles"

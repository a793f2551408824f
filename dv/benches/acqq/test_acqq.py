"""Job queue, capture reuse, tests and handoff of the acquisition path against the model."""

from fractions import Fraction

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from acqq_env import (
    FAIL_ALL,
    JOB,
    MASK32,
    NUM_PE,
    PACKAGE,
    RESET_LOW,
    ROLE_MASTER,
    ROLE_SINGLE,
    AcqqBench,
    kinds,
    lost_slots,
    reacq_settings,
    request_after_restart_run,
    slot_config,
    mix,
    small_job,
    stream_samples,
    to_int,
)
from bk_model import acq
from tbutil import watchdog

IQ = PACKAGE["bk_iq_t"]


async def start_bench(dut, cycles):
    cocotb.start_soon(watchdog(dut.clk, cycles))
    bench = AcqqBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    return bench


@cocotb.test()
async def acqq_order(dut):
    """Reacquisition ahead of software jobs, alternating when both wait; a full queue refuses."""
    bench = await start_bench(dut, 700_000)
    await lost_slots(bench, (2, 5, 9, 12))
    await bench.set_lost(bench.lost_map & ~(1 << 12))

    await bench.push(small_job(stream=1, bin_count=1, hyp_count=16))
    await bench.wait_busy()
    for tag in range(2, 10):
        await bench.push(small_job(stream=1, bin_count=tag, reuse=tag % 2, shift=3 * tag % 8))
    assert to_int(dut.job_queue_level) == 8 and dut.job_queue_full.value == 1, "the queue is not full at 8"
    await bench.check_full(40)
    for slot in (5, 2, 9, 12, 5):
        await bench.request(slot, 0x0456_0000 + slot, (1 << 30) // 5)

    # A tenth push waits at the full queue until a software job leaves it
    tenth = cocotb.start_soon(bench.push(small_job(stream=1, bin_count=10, shift=7)))
    await bench.wait_records(8)
    await tenth
    await bench.wait_records(13)
    assert to_int(dut.job_queue_level) == 0
    await bench.quiet(2000)
    bench.expect(to_int(dut.record_count) == 13, "a request whose slot is not LOST ran")
    await bench.set_lost(bench.lost_map | 1 << 12)
    await bench.wait_records(14)

    logs = bench.logs()
    records = bench.check(logs, bench.replay(logs), "order")
    order = kinds(records)
    wanted = [("S", 1), ("R", 2), ("S", 2), ("R", 5), ("S", 3), ("R", 9), ("S", 4), ("S", 5), ("S", 6),
              ("S", 7), ("S", 8), ("S", 9), ("S", 10), ("R", 12)]
    bench.expect(order == wanted, f"jobs ran in the order {order}, expected {wanted}")
    bench.expect([r.job_number for r in records] == list(range(14)), "jobs are not numbered 0 to 13")
    bench.expect(logs["push"][9] > logs["record"][1]["cycle"],
                 "the tenth push was taken before a software job left the queue")
    bench.verdict()


@cocotb.test()
async def acqq_reuse(dut):
    """A reacquisition capture between a software capture and its reuse jobs makes them capture again."""
    bench = await start_bench(dut, 700_000)
    await lost_slots(bench, (3,))
    await bench.set_lost(0)

    await bench.push(small_job(stream=1, bin_count=1, shift=2))
    await bench.wait_busy()
    await bench.push(small_job(stream=1, bin_count=2, reuse=1, shift=2))
    await bench.push(small_job(stream=1, bin_count=3, reuse=1, shift=5))
    await bench.push(small_job(stream=1, bin_count=4, reuse=1, hyp_count=16))
    await bench.push(small_job(stream=1, bin_count=5, reuse=1, hyp_count=4, shift=0))
    await bench.push(small_job(stream=2, bin_count=6, reuse=1))
    await bench.set_lost(1 << 3)
    await bench.request(3, 0x0123_4567, (1 << 30) // 5)

    await bench.wait_records(7)
    assert (dut.capture_valid.value, dut.capture_reacq.value, to_int(dut.capture_stream)) == (1, 0, 2)

    logs = bench.logs()
    records = bench.check(logs, bench.replay(logs), "reuse")
    flags = [(kind, r.reused, r.recaptured) for kind, r in zip(kinds(records), records)]
    wanted = [(("S", 1), 0, 0), (("R", 3), 0, 0), (("S", 2), 0, 1), (("S", 3), 1, 0), (("S", 4), 0, 1),
              (("S", 5), 1, 0), (("S", 6), 0, 1)]
    bench.expect(flags == wanted, f"reuse flags {flags}, expected {wanted}")
    bench.expect(len(logs["capture"]) == 5, f"{len(logs['capture'])} captures, expected 5")
    bench.verdict()


async def push_with_commit(bench, job, slot, config):
    """A push and a commit to `slot` taken in the same cycle."""
    dut = bench.dut
    while dut.job_ready.value != 1:
        await FallingEdge(dut.clk)
    dut.job.value = JOB.pack(**job.as_dict())
    dut.job_valid.value = 1
    cycle = bench.now()
    await bench.commit(slot, config)
    dut.job_valid.value = 0
    bench.pushes.append((cycle, job))
    assert bench.commits[-1][0] == cycle


@cocotb.test()
async def acqq_handoff(dut):
    """Passing jobs hand off at S0 + 10h + kP; later commits and restarts cancel, earlier ones do not."""
    bench = await start_bench(dut, 900_000)
    rng = bench.rng
    dut.stall.value = 7

    # Handoff with every output stalled now and then
    await bench.push(small_job(stream=0, target_valid=1, target_slot=6, hyp_count=12,
                               center_freq=(-3 << 22) & 0xFFFF_FFFF, bin_step=1 << 22, bin_count=3))
    await bench.wait_busy()

    # Commit after the push cancels; commit before the push does not
    await bench.push(small_job(stream=0, reuse=1, target_valid=1, target_slot=7))
    await bench.quiet(50)
    await bench.commit(7, slot_config(rng))
    await bench.commit(8, slot_config(rng))
    await bench.quiet(50)
    await bench.push(small_job(stream=0, reuse=1, target_valid=1, target_slot=8, hyp_start=40,
                               code_rate=(1 << 30) + 13))

    # Commit in the push's own cycle, then a second job for the slot that the first one's handoff cancels
    small = small_job(stream=0, reuse=1, target_valid=1, target_slot=10, bin_count=2)
    await push_with_commit(bench, small, 10, slot_config(rng))
    await bench.quiet(50)
    await bench.push(small_job(stream=0, reuse=1, target_valid=1, target_slot=10, bin_count=3))

    # A failing job is marked cancelled too; a job without a target
    await bench.push(small_job(stream=0, reuse=1, target_valid=1, target_slot=11, threshold=FAIL_ALL))
    await bench.quiet(50)
    await bench.commit(11, slot_config(rng))
    await bench.push(small_job(stream=0, reuse=1, target_valid=0, target_slot=3, ratio=0xFFFF))
    await bench.wait_records(7)

    # A pair commit to 8 touches 9, which the running job targets
    dut.stall.value = 0
    await bench.push(small_job(stream=0, target_valid=1, target_slot=9))
    await bench.wait_busy()
    await bench.commit(8, slot_config(rng, role=ROLE_MASTER), pair=True)
    await bench.wait_records(8)

    # A commit after a job has handed off does not touch that job
    restarts = to_int(dut.restart_count)
    await bench.push(small_job(stream=0, reuse=1, target_valid=1, target_slot=12, bin_count=2))
    while to_int(dut.restart_count) == restarts:
        await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    await bench.commit(12, slot_config(rng))
    await bench.wait_records(9)

    logs = bench.logs()
    expectations = bench.replay(logs)
    records = bench.check(logs, expectations, "handoff")
    summary = [(r.target_slot, r.passed, r.handoff, r.cancelled) for r in records]
    wanted = [(6, 1, 1, 0), (7, 1, 0, 1), (8, 1, 1, 0), (10, 1, 1, 0), (10, 1, 0, 1), (11, 0, 0, 1),
              (3, None, 0, 0), (9, 1, 0, 1), (12, 1, 1, 0)]
    same = len(summary) == len(wanted) and all(
        got[0] == want[0] and got[2:] == want[2:] and (want[1] is None or got[1] == want[1])
        for got, want in zip(summary, wanted))
    bench.expect(same, f"(target, passed, handoff, cancelled) {summary}, expected {wanted}")

    # The apply index is the first S0 + 10h + kP at least 1,024 samples after the finish
    for record in records:
        if record.handoff:
            period = 5 * 128
            ahead = acq.index_diff(record.apply_index, record.finish + 1024)
            bench.expect(0 <= ahead < period, f"apply index {record.apply_index} is {ahead} past finish + 1024")
            bench.expect(acq.index_diff(record.apply_index, record.s0 + 10 * record.winner_hyp) % period == 0,
                         f"apply index {record.apply_index} is not S0 + 10h + kP")
    dut._log.info(f"handoffs {[(r['slot'], r['apply_index']) for r in logs['restart']]}")
    bench.verdict()


@cocotb.test()
async def acqq_handoff_fine_period(dut):
    """Reacquisitions at code rates just below and just above nominal hand off on a code epoch.

    A rate a hair below nominal rounds the whole decimated period up from 128 to 129, so a handoff
    that steps by whole periods drifts 5 input samples per period. Long jobs make k large.
    """
    bench = await start_bench(dut, 1_500_000)
    nominal = (1 << 30) // 5
    rates = {4: 214_748_341, 7: 214_748_538, 9: nominal - 1}
    for slot, rate in rates.items():
        await bench.commit(slot, slot_config(bench.rng, code_src=acq.CODE_SRC_MEMORY, code_rate=rate))
    bench.set_settings(reacq_settings(bin_count=16, coherent=4, noncoherent=4, threshold=0))
    await bench.set_lost(sum(1 << slot for slot in rates))
    for slot, rate in rates.items():
        await bench.request(slot, 0x0040_0000 * slot, rate)
    await bench.wait_records(len(rates))

    logs = bench.logs()
    records = bench.check(logs, bench.replay(logs), "fine period")
    bench.expect([(r.target_slot, r.handoff) for r in records] == [(slot, 1) for slot in rates],
                 f"(slot, handoff) {[(r.target_slot, r.handoff) for r in records]}")

    # Against exact code epochs, S0 + 10h + k x 32 x 2^32 / r, independently of the model
    for record in records:
        length = 32
        true_period = Fraction(length << 32, rates[record.target_slot])
        base = record.s0 + 10 * record.winner_hyp
        k = round(Fraction(record.apply_index - base) / true_period)
        miss = record.apply_index - base - k * true_period
        lead = record.apply_index - (record.finish + acq.HANDOFF_LEAD)
        dut._log.info(f"slot {record.target_slot}: period {float(true_period):.5f}, k {k}, "
                      f"apply index {record.apply_index}, {float(miss):+.4f} samples from the epoch")
        bench.expect(abs(miss) <= 1, f"slot {record.target_slot}: apply index {record.apply_index} is "
                                     f"{float(miss):+.3f} samples from code epoch {k}")
        bench.expect(0 <= lead < true_period + 1, f"slot {record.target_slot}: apply index is {lead} "
                                                  f"samples past the finish plus the lead")
        bench.expect(k >= 25, f"slot {record.target_slot}: k is only {k}")
    bench.verdict()


@cocotb.test()
async def acqq_reacq_retry(dut):
    """A failed or cancelled reacquisition leaves its request clear until it is asked again."""
    bench = await start_bench(dut, 900_000)
    rng = bench.rng
    slot_rate = (1 << 30) // 5 + 3
    await bench.commit(5, slot_config(rng, antenna=1, band=0, code_src=acq.CODE_SRC_MEMORY, code_index=4,
                                      code_rate=slot_rate))
    await bench.commit(6, slot_config(rng, code_src=acq.CODE_SRC_GOLD, code_index=7))
    await bench.commit(14, slot_config(rng))
    bench.set_settings(reacq_settings(bin_count=3, shift=1))
    await bench.set_lost((1 << 5) | (1 << 6) | (1 << 14))

    # A failing reacquisition runs once and is not asked again by the queue itself
    await bench.request(5, 0x00A0_0000, slot_rate)
    await bench.wait_records(1)
    await bench.quiet(30_000)
    assert to_int(dut.record_count) == 1, "a failed reacquisition ran again without a new request"

    # While a software job runs: slot 5 asked again (the integrity manager does so after REACQ_DELAY)
    # twice with a commit between, and the second request queues it again; 14 asked and then
    # restarted; 6 asked and then committed; 13 not LOST
    await bench.push(small_job(stream=3, bin_count=2))
    await bench.wait_busy()
    bench.set_settings(reacq_settings(bin_count=3, shift=1, threshold=0))
    await bench.request(5, 0x00A0_1000, slot_rate)
    await bench.quiet(20)
    await bench.commit(5, slot_config(rng, antenna=1, band=0, code_src=acq.CODE_SRC_MEMORY, code_index=4,
                                      code_rate=slot_rate))
    await bench.quiet(20)
    await bench.request(5, 0x00A0_1000, slot_rate)
    await bench.request(14, 0x0010_0000, slot_rate)
    await bench.request(6, 0x0020_0000, slot_rate)
    await bench.request(13, 0x0030_0000, slot_rate)
    await bench.quiet(50)
    await bench.commit(14, slot_config(rng), start=True)
    await bench.commit(6, slot_config(rng, code_src=acq.CODE_SRC_GOLD, code_index=7))
    await bench.wait_records(4)
    await bench.quiet(30_000)
    assert to_int(dut.record_count) == 4, "a request cleared by a restart, or of a slot not LOST, ran"

    logs = bench.logs()
    records = bench.check(logs, bench.replay(logs), "reacquisition")
    summary = [(r.reacq, r.target_slot, r.passed, r.handoff, r.cancelled) for r in records]
    wanted = [(1, 5, 0, 0, 0), (0, 0, 1, 0, 0), (1, 6, 1, 0, 1), (1, 5, 1, 1, 0)]
    bench.expect(summary == wanted, f"(reacq, slot, passed, handoff, cancelled) {summary}, expected {wanted}")
    bench.expect(len(logs["restart"]) == 1 and logs["restart"][0]["code_rate"] == slot_rate,
                 "the handoff does not give back the slot's code rate")
    bench.verdict()


QUEUE_COMPUTE = 13


@cocotb.test()
async def acqq_cancel_during_handoff(dut):
    """A commit to the target while the handoff words are computed cancels the handoff, one after its restart does not."""
    bench = await start_bench(dut, 600_000)
    rng = bench.rng
    for number, delay in enumerate((0, 40)):
        slot = 6 + number
        done = to_int(dut.record_count)
        await bench.push(small_job(stream=0, reuse=int(number > 0), target_valid=1, target_slot=slot))
        while to_int(dut.u_acqq.state) != QUEUE_COMPUTE:
            await FallingEdge(dut.clk)
        if delay:
            await bench.quiet(delay)
        assert to_int(dut.u_acqq.state) == QUEUE_COMPUTE, f"the handoff words took under {delay} cycles"
        await bench.commit(slot, slot_config(rng))
        await bench.wait_records(done + 1)

    # A commit in the cycle after the restart is taken, with the record held back
    dut.stall.value = 4
    await bench.push(small_job(stream=0, reuse=1, target_valid=1, target_slot=8))
    while dut.restart_valid.value != 1:
        await FallingEdge(dut.clk)
    await bench.quiet(1)
    await bench.commit(8, slot_config(rng))
    await bench.wait_records(3)
    await bench.quiet(2000)

    logs = bench.logs()
    records = bench.check(logs, bench.replay(logs), "cancel during handoff")
    summary = [(r.target_slot, r.passed, r.handoff, r.cancelled) for r in records]
    wanted = [(6, 1, 0, 1), (7, 1, 0, 1), (8, 1, 1, 0)]
    bench.expect(summary == wanted, f"(target, passed, handoff, cancelled) {summary}, expected {wanted}")
    bench.expect([restart["slot"] for restart in logs["restart"]] == [8],
                 f"restarts {logs['restart']}, expected one to slot 8")
    bench.verdict()


@cocotb.test()
async def acqq_request_after_restart(dut):
    """Requests taken 0 to 7 cycles after a host start notice and after a handoff restart, tail read 4 cycles early.

    The harness stamps each request with its generation of the slot 4 cycles before the request.
    After a start notice in cycle c the restart notice comes in c + 1, so requests in c (cleared)
    and c + 1 to c + 4 (compared) are dropped and those in c + 5 to c + 7 stand. After a handoff
    taken in K the notice comes in K + 3, so requests in K to K + 6 are dropped and K + 7 stands.
    """
    bench = await start_bench(dut, 900_000)
    await request_after_restart_run(bench, acq.TAIL_READ_LEAD, range(8))


@cocotb.test()
async def acqq_pass_tests(dut):
    """Threshold and ratio at their exact limits: W >= threshold and 256 W >= ratio R."""
    bench = await start_bench(dut, 400_000)
    await bench.push(small_job(stream=0, bin_count=3, hyp_count=20))
    await bench.wait_records(1)
    logs = bench.logs()
    first = bench.replay(logs)[0]
    winner = acq.job_winner(first["expected_bins"])
    power = winner.best_power
    second = first["expected_bins"][winner.bin].second_power
    ratio = power * 256 // second
    assert 0 < ratio < 0xFFFF, f"winner {power} and runner-up {second} give no usable ratio"

    limits = [(power, 0, True), (power + 1, 0, False), (0, ratio, True), (0, ratio + 1, False),
              (power, ratio, True)]
    for slot, (threshold, job_ratio, _) in enumerate(limits, start=1):
        await bench.push(small_job(stream=0, bin_count=3, hyp_count=20, reuse=1, threshold=threshold,
                                   ratio=job_ratio, target_valid=1, target_slot=slot))
    await bench.wait_records(1 + len(limits))
    logs = bench.logs()
    records = bench.check(logs, bench.replay(logs), "pass tests")
    passed = [bool(r.passed) for r in records[1:]]
    bench.expect(passed == [want for *_, want in limits],
                 f"passed {passed} for (threshold, ratio) {limits} with W {power} and R {second}")
    bench.verdict()


@cocotb.test()
async def acqq_bin_ties(dut):
    """Bins with equal best powers: the lowest bin wins."""
    bench = await start_bench(dut, 300_000)
    await bench.push(small_job(stream=3, center_freq=1, bin_step=1, bin_count=4))
    await bench.push(small_job(stream=3, reuse=1, center_freq=(-5) & 0xFFFF_FFFF, bin_step=2, bin_count=5))
    await bench.wait_records(2)
    logs = bench.logs()
    expectations = bench.replay(logs)
    records = bench.check(logs, expectations, "bin ties")
    first = expectations[0]["expected_bins"]
    assert len({(b.best_hyp, b.best_power) for b in first}) == 1, "the bins of the first job differ"
    bench.expect(records[0].winner_bin == 0, f"winner bin {records[0].winner_bin} among equal bins")
    dut._log.info(f"second job: bins {expectations[1]['expected_bins']}, winner bin {records[1].winner_bin}")
    bench.verdict()


async def check_reset_low(bench, what):
    await ReadOnly()
    high = [name for name in RESET_LOW if getattr(bench.dut, name).value != 0]
    assert not high, f"{high} high {what}"


async def reset_now(bench, cycles=5):
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(cycles):
        await check_reset_low(bench, "during reset")
        await FallingEdge(dut.clk)


def forget(bench):
    bench.pushes = []
    bench.requests = []
    bench.commits = []
    bench.lost_changes = [(0, bench.lost_map)]
    bench.settings_changes = [(0, bench.settings)]
    bench.decisions = []


@cocotb.test()
async def acqq_reset(dut):
    """Reset during a capture and during a search, and a push in the first cycle after each."""
    bench = await start_bench(dut, 600_000)
    await lost_slots(bench, (5,))

    # Reset while the first job captures, with jobs queued and a request set
    await bench.push(small_job(stream=1, bin_count=2, target_valid=1, target_slot=4))
    await bench.wait_busy()
    await bench.push(small_job(stream=1, reuse=1))
    await bench.request(5, 0x0040_0000, (1 << 30) // 5)
    await bench.quiet(2000)
    assert dut.snap_busy.value == 1, "the capture is not running"
    await reset_now(bench)

    # First cycle after reset: a reuse job is presented at once and must wait; nothing is left over
    job = small_job(stream=1, reuse=1, bin_count=3)
    dut.job.value = JOB.pack(**job.as_dict())
    dut.job_valid.value = 1
    dut.rst_n.value = 1
    await check_reset_low(bench, "in the first cycle after reset")
    forget(bench)
    await FallingEdge(dut.clk)
    cycle = await bench.transfer(dut.job_ready)
    dut.job_valid.value = 0
    bench.pushes.append((cycle, job))
    await bench.wait_records(1)
    await bench.quiet(3000)
    bench.expect(to_int(dut.record_count) == 1 and dut.acq_busy.value == 0,
                 "a request or queued job survived the reset")

    logs = bench.logs()
    records = bench.check(logs, bench.replay(logs), "after the reset in capture")
    bench.expect((records[0].job_number, records[0].recaptured, records[0].bin_count) == (0, 1, 3),
                 f"first job after reset {records[0]}")

    # Reset while a many-bin search replays, then a push in the first cycle after it
    await bench.push(small_job(stream=1, reuse=1, bin_count=12, hyp_count=40))
    while to_int(dut.bin_count) < 3 + 3:
        await ClockCycles(dut.clk, 8)
    assert dut.acq_chain_busy.value == 1, "the search is not running"
    await reset_now(bench, cycles=2)
    job = small_job(stream=2, bin_count=2)
    dut.job.value = JOB.pack(**job.as_dict())
    dut.job_valid.value = 1
    dut.rst_n.value = 1
    await check_reset_low(bench, "in the first cycle after the second reset")
    forget(bench)
    await FallingEdge(dut.clk)
    cycle = await bench.transfer(dut.job_ready)
    dut.job_valid.value = 0
    bench.pushes.append((cycle, job))
    await bench.wait_records(1)
    await bench.quiet(3000)
    bench.expect(to_int(dut.record_count) == 1 and dut.acq_busy.value == 0,
                 "a queued job survived the second reset")
    logs = bench.logs()
    records = bench.check(logs, bench.replay(logs), "after the reset in search")
    bench.expect((records[0].job_number, records[0].bin_count, records[0].reused) == (0, 2, 0),
                 f"first job after the second reset {records[0]}")
    bench.verdict()


class ReplayWatch:
    """Segments taken by bk_snap and the replay samples it sends, cycle by cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.taken = []
        self.replays = []
        self.errors = []
        self.running = True

    async def run(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle = to_int(dut.cycle)
            if dut.segment_valid.value == 1 and dut.segment_ready.value == 1:
                self.taken.append({"cycle": cycle, "start": to_int(dut.segment_start),
                                   "length": to_int(dut.segment_length), "freq": to_int(dut.segment_freq),
                                   "min_cycles": to_int(dut.segment_min_cycles)})
            if dut.replay_valid.value != 1:
                continue
            if dut.replay_first.value == 1:
                self.replays.append({"first": cycle, "last": cycle, "count": 1})
            elif not self.replays or self.replays[-1]["last"] != cycle - 1:
                self.errors.append(f"replay sample in cycle {cycle} does not follow its segment's previous one")
            else:
                self.replays[-1]["last"] = cycle
                self.replays[-1]["count"] += 1


def check_segments(bench, watch, jobs, first_segment, label):
    """The segments of `jobs` from the model, and their replay timing; returns the index after them."""
    spacing = acq.min_segment_cycles(NUM_PE)
    number = first_segment
    for job in jobs:
        wanted = acq.segments(job, NUM_PE)
        taken = watch.taken[number:number + len(wanted)]
        replays = watch.replays[number:number + len(wanted)]
        seen = [(s["start"], s["length"], s["freq"], s["min_cycles"]) for s in taken]
        expected = [(s.start, s.length, s.freq, spacing) for s in wanted]
        bench.expect(seen == expected, f"{label}: segments {seen[:4]} (of {len(seen)}), "
                                       f"expected {expected[:4]} (of {len(expected)})")
        counts = [r["count"] for r in replays]
        bench.expect(counts == [s.length for s in wanted], f"{label}: replayed {counts}, expected "
                                                           f"{[s.length for s in wanted]}")

        # Within a job the next segment is ready in time, so a start waits only for the spacing
        for previous, current, segment in zip(replays, replays[1:], wanted):
            gap = current["first"] - previous["first"]
            bench.expect(gap == max(segment.length, spacing),
                         f"{label}: segment after cycle {previous['first']} ({segment.length} samples) "
                         f"followed {gap} cycles later, expected {max(segment.length, spacing)}")
        number += len(wanted)

    for previous, current in zip(watch.replays[first_segment:number], watch.replays[first_segment + 1:number]):
        bench.expect(current["first"] - previous["first"] >= spacing,
                     f"{label}: segments started in cycles {previous['first']} and {current['first']}, "
                     f"less than {spacing} apart")
    return number


@cocotb.test()
async def acqq_short_segments(dut):
    """Passes shorter than the segment spacing get idle cycles; the shortest legal passes give the model's bins."""
    bench = await start_bench(dut, 200_000)
    watch = ReplayWatch(dut)
    watcher = cocotb.start_soon(watch.run())

    # Shortest legal coherent interval (128 samples) with few hypotheses and many bins
    legal = [
        small_job(stream=1, hyp_start=3, hyp_count=17, bin_count=6, bin_step=(-3 << 22) & 0xFFFF_FFFF),
        small_job(stream=1, reuse=1, hyp_count=1, bin_count=12, center_freq=5 << 21, bin_step=1 << 23),
        small_job(stream=1, reuse=1, hyp_start=9, hyp_count=3, bin_count=8, bin_step=3 << 21),
        small_job(stream=1, reuse=1, hyp_count=16, bin_count=4, center_freq=(-1 << 24) & 0xFFFF_FFFF),
    ]
    for job in legal:
        await bench.push(job)
    await bench.wait_records(len(legal))
    await bench.quiet(200)
    logs = bench.logs()
    bench.check(logs, bench.replay(logs), "legal passes")
    done = check_segments(bench, watch, legal, 0, "legal passes")

    # Passes under the spacing need coherent intervals below the 128-sample minimum. Their powers
    # are not specified, so only the segments and their replay timing are checked here.
    short = [
        small_job(stream=1, reuse=1, code_length=16, period_samples=64, hyp_count=2, bin_count=8,
                  bin_step=1 << 22),
        small_job(stream=1, reuse=1, code_length=4, period_samples=16, coherent=2, hyp_count=1,
                  bin_count=16, bin_step=1 << 22),
    ]
    wanted = sum(len(acq.segments(job, NUM_PE)) for job in short)
    for job in short:
        await bench.push(job)

    # A chain that stalls on a crowded pass is reported by the checks below, not by the watchdog
    last = done + wanted - 1
    limit = bench.now() + 4 * wanted * acq.min_segment_cycles(NUM_PE) + 20_000
    while bench.now() < limit and (min(len(watch.replays), len(watch.taken)) <= last
                                   or watch.replays[last]["count"] < watch.taken[last]["length"]):
        await ClockCycles(dut.clk, 16)
    await bench.quiet(2 * acq.min_segment_cycles(NUM_PE))
    watch.running = False
    await watcher

    check_segments(bench, watch, short, done, "short passes")
    bench.expect(len(watch.replays) == done + wanted,
                 f"{len(watch.replays)} segments replayed, expected {done + wanted}")
    bench.expect(not watch.errors, f"replay gaps: {watch.errors[:4]}")
    dut._log.info(f"segment starts of the short passes: {[r['first'] for r in watch.replays[done:done + 6]]}")
    bench.verdict()


class ReplaySamples:
    """Every replay sample bk_snap sends, one list per segment."""

    def __init__(self, dut):
        self.dut = dut
        self.segments = []
        self.freqs = []
        self.errors = []
        self.running = True

    async def run(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if dut.segment_valid.value == 1 and dut.segment_ready.value == 1:
                self.freqs.append(to_int(dut.segment_freq))
            if dut.replay_valid.value != 1:
                continue
            sample = IQ.unpack(to_int(dut.replay_sample))
            if dut.replay_first.value == 1:
                self.segments.append([])
            elif not self.segments:
                self.errors.append(f"replay sample in cycle {to_int(dut.cycle)} before any replay_first")
                continue
            self.segments[-1].append((sample["i"], sample["q"]))


def blank_frame(index, seed):
    """The harness's blank or blanked flag of a frame."""
    hashed = mix(index & MASK32, seed)
    return ((hashed >> 3) & 63) == 0 or ((hashed >> 9) & 63) == 1


def model_replays(bench, expectations):
    """The model's replay samples of every job's segments, with the capture each job runs on."""
    memory = acq.CaptureMemory()
    freqs = []
    samples = []
    wiped_against = []
    for want in expectations:
        job = want["job"]
        started = want["started"]
        if started.capture:
            length = acq.DECIMATION * want["shape"].capture_length
            values_i, values_q = stream_samples(want["s0"], length, job.stream, bench.sample_seed,
                                                bench.blank_enable)
            memory.store(*acq.decimate(values_i, values_q, job.shift, job.capture_freq))
        wiped_against.append(started.capture_freq)
        for segment in acq.segments(job, NUM_PE, started.capture_freq):
            out_i, out_q = acq.wipe(*memory.read(segment.start, segment.length), segment.freq)
            freqs.append(segment.freq)
            samples.append(list(zip(out_i.tolist(), out_q.tolist())))
    return freqs, samples, wiped_against


@cocotb.test()
async def acqq_capture_wipe(dut):
    """Captures wiped at non-zero words over blank and blanked frames with shifts of 0 to 7: every
    replay sample equals the model's, a reuse job replays against its capture's word, and a
    reacquisition job captures at the slot's carrier."""
    bench = await start_bench(dut, 600_000)
    watch = ReplaySamples(dut)
    watcher = cocotb.start_soon(watch.run())
    rng = bench.rng

    def word():
        return rng.randrange(1 << 32)

    # Four software captures and a reuse of the last one with a word of its own
    jobs = []
    for stream, shift in ((1, 0), (2, 3), (3, 5), (0, 7)):
        capture_freq = word()
        jobs.append(small_job(stream=stream, shift=shift, coherent=4, bin_count=2, capture_freq=capture_freq,
                              center_freq=(capture_freq + rng.randrange(-1 << 24, 1 << 24)) & MASK32,
                              bin_step=rng.randrange(1 << 25)))
    jobs.append(small_job(stream=0, reuse=1, shift=2, coherent=4, hyp_count=6, bin_count=3, capture_freq=word(),
                          center_freq=word(), bin_step=rng.randrange(1 << 25)))
    for job in jobs:
        await bench.push(job)
    await bench.wait_records(len(jobs))

    # A reacquisition job, which captures at the request's carrier word
    slot = 6
    await lost_slots(bench, (slot,), reacq_settings(bin_count=3, bin_step=1 << 23, shift=4))
    carrier = (-0x0765_4321) & MASK32
    await bench.request(slot, carrier, (1 << 30) // 5)
    await bench.wait_records(len(jobs) + 1)
    await bench.quiet(2 * acq.min_segment_cycles(NUM_PE))
    watch.running = False
    await watcher

    logs = bench.logs()
    expectations = bench.replay(logs)
    records = bench.check(logs, expectations, "capture wipe")
    flags = [(r.reacq, r.reused, r.recaptured) for r in records]
    bench.expect(flags == [(0, 0, 0)] * 4 + [(0, 1, 0), (1, 0, 0)], f"record (reacq, reused, recaptured) {flags}")

    freqs, wanted, wiped_against = model_replays(bench, expectations)
    bench.expect(wiped_against[4] == jobs[3].capture_freq and wiped_against[5] == carrier,
                 f"model capture words {wiped_against}: the reuse job must take job 3's, the "
                 f"reacquisition job the carrier 0x{carrier:08x}")
    bench.expect(watch.freqs == freqs, f"segment words {[hex(f) for f in watch.freqs[:6]]}, model "
                                       f"{[hex(f) for f in freqs[:6]]}")
    bench.expect(len(watch.segments) == len(wanted),
                 f"{len(watch.segments)} segments replayed, the model has {len(wanted)}")
    for number, (seen, want) in enumerate(zip(watch.segments, wanted)):
        if seen != want:
            first = next((n for n, (a, b) in enumerate(zip(seen, want)) if a != b), min(len(seen), len(want)))
            bench.expect(False, f"segment {number}: {len(seen)} samples (model {len(want)}), first difference at "
                                f"sample {first}: {seen[first:first + 3]}, model {want[first:first + 3]}")
            break
    bench.expect(not watch.errors, f"replay errors: {watch.errors[:4]}")

    # The stimulus must make the word matter: the same frames without the wipe give other samples
    first = expectations[0]
    values_i, values_q = stream_samples(first["s0"], acq.DECIMATION * first["shape"].capture_length,
                                        jobs[0].stream, bench.sample_seed, bench.blank_enable)
    plain = acq.decimate(values_i, values_q, jobs[0].shift)
    wiped = acq.decimate(values_i, values_q, jobs[0].shift, jobs[0].capture_freq)
    differ = int((plain[0] != wiped[0]).sum() + (plain[1] != wiped[1]).sum())
    bench.expect(differ > first["shape"].capture_length // 2, f"only {differ} components change with the wipe")
    blanks = sum(1 for offset in range(acq.DECIMATION * first["shape"].capture_length)
                 if blank_frame(first["s0"] + offset, bench.sample_seed))
    bench.expect(blanks > 0, "the first capture took no blank or blanked frame")
    dut._log.info(f"{len(wanted)} segments, {sum(map(len, wanted))} replay samples compared; {blanks} zero "
                  f"input samples in the first capture, {differ} components changed by its wipe")
    bench.verdict()


SWEEP_TARGET = 6
# (name, pair, start, restart stall): the stall holds restart_ready low now and then, so the
# handoff restart is taken some cycles after the decision
SWEEP_KINDS = (("single", False, False, 0), ("single start", False, True, 0), ("pair", True, False, 0),
               ("pair start", True, True, 0), ("single, restart held", False, False, 1),
               ("pair start, restart held", True, True, 1))


async def handoff_trial(bench, job, stall, commit=None):
    """One passing job for the target from a fresh reset, with an optional commit offered in a set cycle.

    Every trial starts from the same reset and pushes the same job in the same cycle, so the
    decision and the handoff land in the same cycles unless the commit changes them. Returns the
    logs and the (taken, notice) cycles of the commit.
    """
    dut = bench.dut
    await reset_now(bench)
    dut.stall.value = stall
    dut.rst_n.value = 1
    forget(bench)
    await bench.quiet(8)
    await bench.push(job)
    cycles = None
    if commit is not None:
        cycle, pair, start = commit
        assert bench.now() < cycle, f"the commit for cycle {cycle} comes too late"
        while bench.now() < cycle:
            await FallingEdge(dut.clk)
        config = slot_config(bench.rng, role=ROLE_MASTER if pair else ROLE_SINGLE)
        cycles = await bench.offer_commit(SWEEP_TARGET, config, pair=pair, start=start)
    await bench.wait_records(1)
    await bench.quiet(400)
    return bench.logs(), cycles


@cocotb.test()
async def acqq_commit_around_decision(dut):
    """A commit to the handoff's target offered in every cycle from 4 before the decision to 4 after the restart.

    Commits leave bk_corr's port entry as they do there (never while restart_hold or a restart is up,
    nor while the restart waits in its own entry) and their notices follow one cycle later. A commit
    that leaves before the decision cancels the handoff and is reported. One offered from the decision
    until the cycle after the restart is taken leaves two cycles after the restart was taken and
    leaves the handoff standing, as does a later one. No record is both handed off and cancelled.
    """
    bench = await start_bench(dut, 4_000_000)
    job = small_job(stream=0, target_valid=1, target_slot=SWEEP_TARGET)
    outcomes = []
    for name, pair, start, stall in SWEEP_KINDS:
        logs, _ = await handoff_trial(bench, job, stall)
        bench.check(logs, bench.replay(logs), f"{name}, no commit")
        if len(bench.decisions) != 1 or len(logs["restart"]) != 1:
            bench.expect(False, f"{name}: decisions {bench.decisions} and restarts {logs['restart']} without a "
                                f"commit, expected one of each")
            continue
        decision = bench.decisions[0]
        restart_cycle = logs["restart"][0]["cycle"]
        dut._log.info(f"{name}: decision in cycle {decision}, restart taken in {restart_cycle}")
        bench.expect(restart_cycle > decision, f"{name}: restart taken in {restart_cycle}, not after the "
                                               f"decision in {decision}")

        for offset in range(-4, restart_cycle - decision + 5):
            cycle = decision + offset
            label = f"{name} commit offered in D{offset:+d}"
            logs, (taken, notice) = await handoff_trial(bench, job, stall, (cycle, pair, start))
            records = bench.check(logs, bench.replay(logs), label)
            seen = offset < 0
            if offset < 0:
                wanted_taken = cycle
            elif cycle <= restart_cycle + 1:
                wanted_taken = restart_cycle + 2
            else:
                wanted_taken = cycle
            bench.expect(bench.decisions == [decision], f"{label}: decisions in {bench.decisions}, "
                                                        f"expected {decision}")
            bench.expect(taken == wanted_taken, f"{label}: taken in D{taken - decision:+d}, expected "
                                                f"D{wanted_taken - decision:+d}")
            if not records:
                bench.expect(False, f"{label}: no record")
                continue
            record = records[0]
            outcomes.append((name, offset, taken - decision, record.handoff, record.cancelled))
            bench.expect((record.handoff, record.cancelled) == (int(not seen), int(seen)),
                         f"{label}: HANDOFF {record.handoff} and CANCELLED {record.cancelled}, "
                         f"expected {int(not seen)} and {int(seen)}")
            restarts = [entry["cycle"] for entry in logs["restart"]]
            bench.expect(restarts == ([] if seen else [restart_cycle]),
                         f"{label}: restarts taken in cycles {restarts}, expected {[] if seen else [restart_cycle]}")
            cancels = [event for event in logs["event"] if event["kind"] == acq.EV_HANDOFF_CANCEL]
            bench.expect(len(cancels) == int(seen), f"{label}: {len(cancels)} HANDOFF_CANCEL events")
    dut._log.info(f"(kind, offer, taken, handoff, cancelled) relative to D: {outcomes}")
    bench.verdict()

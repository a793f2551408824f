"""Software jobs, reacquisition requests, commits and restarts mixed under the job queue proof's properties."""

from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from acqq_env import ROLE_MASTER, AcqqBench, slot_config, small_job, to_int
from bk_model import acq
from tbutil import start_from_random_state, watchdog

SLOTS = 16


async def start_bench(dut, cycles):
    # Reset with idle inputs before the bench starts its clock, so that no edge meets unknown state
    # on the four-state simulator
    for name in ("job_valid", "job", "reacq_valid", "reacq", "lost_map", "reacq_settings", "commit_taken",
                 "commit", "sample_seed", "blank_enable", "code_table", "copy_cycles", "stall"):
        getattr(dut, name).value = 0
    await start_from_random_state(dut, ["clk"], ["rst_n"])
    cocotb.start_soon(watchdog(dut.clk, cycles))
    bench = AcqqBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    return bench


async def commit_between_handoffs(bench, slot, config, **options):
    """A commit, held back while the queue decides on or offers a handoff restart, as the correlator does."""
    dut = bench.dut
    while True:
        await ReadOnly()
        if dut.restart_valid.value != 1 and dut.restart_hold.value != 1:
            break
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    await bench.commit(slot, config, **options)


def checker(dut):
    return dut.u_acqq.u_formal_checker


@cocotb.test()
async def queue_mix(dut):
    """Random pushes, requests and commits; every job is checked by the bound properties."""
    bench = await start_bench(dut, 1_500_000)
    rng = bench.rng
    dut.stall.value = 7

    lost = (1, 4, 6, 11)
    for slot in lost:
        await bench.commit(slot, slot_config(rng, code_src=acq.CODE_SRC_MEMORY))
    bench.set_settings(acq.Job(bin_count=1, bin_step=1 << 22, coherent=1, noncoherent=1, shift=1,
                               threshold=0, ratio=0))
    await bench.set_lost(sum(1 << slot for slot in lost))

    jobs = 0
    while jobs < 14:
        choice = rng.random()
        if choice < 0.45 and to_int(dut.job_queue_level) < 8:
            target = rng.randrange(SLOTS)
            await bench.push(small_job(stream=rng.randrange(2), reuse=rng.randrange(2),
                                       target_valid=int(rng.random() < 0.8), target_slot=target,
                                       bin_count=rng.randrange(1, 3)))
            jobs += 1
        elif choice < 0.65:
            slot = rng.choice(lost)
            await bench.request(slot, rng.randrange(1 << 32), (1 << 30) // 5)
            jobs += 1
        elif choice < 0.85:
            slot = rng.randrange(0, SLOTS, 2) if rng.random() < 0.3 else rng.randrange(SLOTS)
            pair = slot % 2 == 0 and rng.random() < 0.3
            role = ROLE_MASTER if pair else 1
            await commit_between_handoffs(bench, slot, slot_config(rng, role=role), pair=pair,
                                          start=rng.random() < 0.3)
        await bench.quiet(rng.randrange(200, 4000))

    await bench.quiet(200_000)
    while to_int(dut.job_queue_level) != 0 or dut.acq_busy.value == 1:
        await ClockCycles(dut.clk, 256)
    await FallingEdge(dut.clk)

    # Merged and cleared requests leave fewer jobs than offers, so top up with software jobs
    books = checker(dut)
    while to_int(books.jobs_started) < 12:
        await bench.push(small_job(stream=rng.randrange(2), target_valid=1, target_slot=rng.randrange(SLOTS)))
        await bench.wait_records(to_int(dut.record_count) + 1)
    started = to_int(books.jobs_started)
    handoffs = to_int(books.handoffs)
    cancels = to_int(books.cancels_seen)
    alternations = to_int(books.alternations)
    dut._log.info(f"jobs {started}, handoffs {handoffs}, cancelled {cancels}, choices with both kinds "
                  f"waiting {alternations}")
    assert started >= 12, f"only {started} jobs ran under the checker"
    assert handoffs >= 2, f"only {handoffs} handoffs were checked"
    assert cancels >= 1, "no cancelled job was checked"
    assert alternations >= 1, "no choice with both kinds waiting was checked"
    assert to_int(books.records) == started


@cocotb.test()
async def queue_full_alternation(dut):
    """A full software queue beside several lost slots, so both kinds wait at every choice."""
    bench = await start_bench(dut, 1_500_000)
    rng = bench.rng

    lost = (0, 3, 9, 14)
    for slot in lost:
        await bench.commit(slot, slot_config(rng, code_src=acq.CODE_SRC_MEMORY))
    bench.set_settings(acq.Job(bin_count=1, bin_step=1 << 22, coherent=1, noncoherent=1, shift=1,
                               threshold=0xFFFF_FFFF, ratio=0))
    await bench.set_lost(sum(1 << slot for slot in lost))

    await bench.push(small_job(stream=1, bin_count=1))
    await bench.wait_busy()
    for tag in range(2, 10):
        await bench.push(small_job(stream=1, bin_count=1 + tag % 3, reuse=1, target_valid=1,
                                   target_slot=rng.randrange(SLOTS)))
    for slot in lost:
        await bench.request(slot, rng.randrange(1 << 32), (1 << 30) // 5)
    await bench.wait_records(13)

    books = checker(dut)
    alternations = to_int(books.alternations)
    dut._log.info(f"jobs {to_int(books.jobs_started)}, choices with both kinds waiting {alternations}")
    assert alternations >= 4, f"only {alternations} choices had both kinds waiting"
    assert to_int(books.records) == 13

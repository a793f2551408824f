"""Tests of the lock detector and integrity manager."""

import math
import random
from collections import deque
from dataclasses import replace
from pathlib import Path

import cocotb

import campaign
from backend import BenchBackend
from bk_model import integ as im
from bk_model import loop as lm
from bk_model import slips
from integ_env import (IntegBench, commit_fields, phasor_dump, slot_config)
from tbutil import watchdog

PERIOD = 20460
SATELLITES = 28
CLEAN_ROUNDS = 240
SLIP_ROUNDS = 400
BLOCKAGE_ROUNDS = 190

# Thresholds for directed tests: quick locks and short counts
DIRECTED = replace(im.DEFAULT_THRESHOLDS, pli_drop=6554, pli_shift=2, mag_shift=3, dev_shift=3,
                   cn0_dumps=4, freq_lock=1311, freq_dumps=3, relock=3277, recover_dumps=3,
                   loss_dumps=6, lock_dumps=3)


async def setup(dut, cycles=200_000, thresholds=DIRECTED):
    cocotb.start_soon(watchdog(dut.clk, cycles))
    bench = IntegBench(dut, seed=cocotb.RANDOM_SEED)
    bench.set_coefficients(campaign.coefficient_sets())
    bench.set_thresholds(thresholds.words())
    await bench.start()
    return bench


class Channel:
    """A single or a master and slave pair driven with dumps of chosen angles."""

    def __init__(self, bench, slot, pair=True, band=0, index=1000, sets=(0, 1), period=PERIOD):
        self.bench = bench
        self.slot = slot
        self.pair = pair
        self.band = band
        self.index = index
        self.sets = sets
        self.period = period
        self.generation = 0

    def start(self, periods=1, sec_enable=0, sec_index=0):
        role = im.ROLE_MASTER if self.pair else im.ROLE_SINGLE
        first = slot_config(role, self.band, periods, *self.sets, sec_enable=sec_enable,
                            sec_index=sec_index)
        second = slot_config(im.ROLE_SLAVE, self.band) if self.pair else None
        self.bench.commit(commit_fields(self.slot, first, second))
        self.generation = (self.generation + 1) & 0xF

    def make(self, **values):
        role = im.ROLE_MASTER if self.pair else im.ROLE_SINGLE
        self.index = (self.index + self.period) & ((1 << 48) - 1)
        generation = values.pop("generation", self.generation)
        values.setdefault("samples", self.period)
        return phasor_dump(self.slot, generation, self.index, role=role, **values)

    async def dump(self, **values):
        job = self.bench.submit(self.make(**values))
        await self.bench.drain(extra=8)
        return job

    async def status(self, slave=False):
        bench = self.bench
        slot = self.slot + (1 if slave else 0)
        bench.host_request(slot)
        await bench.drain(extra=1)
        return bench.host_results[-1][1]


def events_of(bench, start=0, kinds=None):
    found = [(ev["kind"], ev["slot"], ev["detail"]) for _, ev in bench.popped[start:]]
    return [ev for ev in found if kinds is None or ev[0] in kinds]


def expect(bench, condition, text):
    if not condition:
        bench.fail(text)


async def to_track(pair, dumps=12, **values):
    """Good dumps until master and slave are valid."""
    for _ in range(dumps):
        job = await pair.dump(**values)
        outcome = job.outcome
        if outcome.master.valid and (not pair.pair or outcome.slave.valid):
            return job
    pair.bench.fail(f"slot {pair.slot} did not reach TRACK in {dumps} dumps")
    return job


@cocotb.test()
async def integ_states(dut):
    """Normal operation: restart, pull-in, track, and a slave's wait, seed and track."""
    bench = await setup(dut)
    pair = Channel(bench, 10)
    single = Channel(bench, 21, pair=False, index=5000)
    pair.start()
    single.start()
    await bench.drain()

    seen = []
    for _ in range(9):
        job = await pair.dump(phase=0.01, rel=0.02)
        status = await pair.status()
        slave = await pair.status(slave=True)
        seen.append((status["state"], slave["state"], status["valid"], slave["valid"],
                     job.dut_mode[0], job.dut_mode[1]))
    want = [
        (im.CH_PULL_IN, im.SL_WAIT_MASTER, 0, 0, lm.LOOP_PULL_IN, lm.LOOP_COAST),
        (im.CH_PULL_IN, im.SL_WAIT_MASTER, 0, 0, lm.LOOP_PULL_IN, lm.LOOP_COAST),
        (im.CH_TRACK, im.SL_SEED, 1, 0, lm.LOOP_PULL_IN, lm.LOOP_COAST),
        (im.CH_TRACK, im.SL_SEED, 1, 0, lm.LOOP_TRACK, lm.LOOP_SEED),
        (im.CH_TRACK, im.SL_SEED, 1, 0, lm.LOOP_TRACK, lm.LOOP_TRACK),
        (im.CH_TRACK, im.SL_SEED, 1, 0, lm.LOOP_TRACK, lm.LOOP_TRACK),
        (im.CH_TRACK, im.SL_SEED, 1, 0, lm.LOOP_TRACK, lm.LOOP_TRACK),
        (im.CH_TRACK, im.SL_TRACK, 1, 1, lm.LOOP_TRACK, lm.LOOP_TRACK),
        (im.CH_TRACK, im.SL_TRACK, 1, 1, lm.LOOP_TRACK, lm.LOOP_TRACK),
    ]
    for number, (got, expected) in enumerate(zip(seen, want)):
        expect(bench, got == expected,
               f"pair dump {number}: (state, slave state, valid, slave valid, mode, relative "
               f"mode) {got}, expected {expected}")

    want_events = [
        (im.EV_STATE, 10, 0x201), (im.EV_STATE, 11, 0x200),
        (im.EV_STATE, 10, 0x912), (im.EV_STATE, 11, 0x001),
        (im.EV_SLIP, 11, im.CAUSE_RESEED),
        (im.EV_STATE, 11, 0x912),
    ]
    expect(bench, events_of(bench) == want_events, f"events {events_of(bench)}")

    states = []
    for _ in range(4):
        job = await single.dump(phase=-0.01)
        states.append((job.outcome.master.state, job.dut_mode[0], job.dut_mode[1]))
    want = [(im.CH_PULL_IN, lm.LOOP_PULL_IN, lm.LOOP_COAST)] * 2 + \
        [(im.CH_TRACK, lm.LOOP_PULL_IN, lm.LOOP_COAST), (im.CH_TRACK, lm.LOOP_TRACK, lm.LOOP_COAST)]
    expect(bench, states == want, f"single (state, mode, relative mode) {states}")
    bench.check_counters()
    bench.check("integ_states")


@cocotb.test()
async def integ_sets(dut):
    """Pull-in and tracking sets come from the chain's config copy, and modes from the state."""
    bench = await setup(dut)
    pair = Channel(bench, 30, sets=(5, 6))
    single = Channel(bench, 41, pair=False, sets=(3, 4), index=7000)
    pair.start()
    single.start()
    await bench.drain()

    log = []
    for _ in range(5):
        for channel in (pair, single):
            job = await channel.dump(phase=0.005)
            log.append((channel.slot, job.dut_mode, job.outcome.master.state))
    for slot, (mode, rel_mode, pull_in, track), state in log:
        sets = (5, 6) if slot == 30 else (3, 4)
        expect(bench, (pull_in, track) == sets, f"slot {slot} got sets {(pull_in, track)}")
    modes = [mode[0] for slot, mode, _ in log if slot == 30]
    expect(bench, modes == [lm.LOOP_PULL_IN] * 3 + [lm.LOOP_TRACK] * 2, f"modes {modes}")

    # A commit without a restart changes the sets of the next job only
    first = slot_config(im.ROLE_MASTER, 0, 1, 2, 7)
    bench.commit(commit_fields(30, first, slot_config(im.ROLE_SLAVE, 0), start=0))
    await bench.drain()
    job = await pair.dump(phase=0.005)
    expect(bench, job.dut_mode[2:] == (2, 7), f"sets after the commit {job.dut_mode[2:]}")
    expect(bench, job.outcome.master.state == im.CH_TRACK, "the commit restarted the slot")

    # DEGRADED coasts, and tracking resumes with the tracking set
    job = await pair.dump(phase=0.005, degraded=1)
    modes = []
    for _ in range(4):
        job = await pair.dump(phase=0.005)
        modes.append(job.dut_mode[0])
    expect(bench, modes == [lm.LOOP_COAST] * 3 + [lm.LOOP_TRACK], f"modes after DEGRADED {modes}")
    bench.check_counters()
    bench.check("integ_sets")


@cocotb.test()
async def integ_writer(dut):
    """Updates due 256 samples after the dump, generation checked, none from COAST."""
    bench = await setup(dut)
    pair = Channel(bench, 12)
    pair.start()
    await bench.drain()
    jobs = [await pair.dump(phase=0.01) for _ in range(6)]
    for job in jobs:
        expect(bench, job.update is not None, f"no update for index {job.dump['index']}")
        if job.update is not None:
            expect(bench, job.update["apply_index"] == job.dump["index"] + 256,
                   f"apply index {job.update['apply_index']} for a dump at {job.dump['index']}")
            expect(bench, job.update["seq"] == 0, "seq is not 0")

    # A restart written in bk_corr: the last dump of the old generation loses its update
    discards = bench.counters()["discard_count"]
    bench.set_corr(12, generation=pair.generation + 1)
    job = await pair.dump(phase=0.01)
    expect(bench, job.outcome.accepted and job.update is None,
           "an update of the old generation was not dropped")
    expect(bench, bench.counters()["discard_count"] == discards + 1, "discard_count did not move")
    pair.generation += 1
    job = await pair.dump(phase=0.01)
    expect(bench, job.update is not None and job.update["generation"] == pair.generation,
           "the first job of the new generation has no update")
    await to_track(pair, phase=0.01)

    # Host status reads in every cycle while the writer uses bk_corr's status port
    bench.set_corr(12, config_pending=1)
    job = bench.submit(pair.make(phase=0.01))
    reads = 0
    while not job.done.is_set():
        if bench.host_slot is None and bench.host_pending is None:
            bench.host_request(12 + reads % 2)
            reads += 1
        await bench.wait_cycles(1)
    await bench.drain()
    expect(bench, job.update is not None, "the update was lost beside host reads")
    bench.set_corr(12, config_pending=0)

    # DEGRADED and LOST write nothing
    before = len(bench.update_log)
    job = await pair.dump(phase=0.01, degraded=1)
    expect(bench, job.outcome.master.state == im.CH_DEGRADED, "degraded dump did not degrade")
    for _ in range(6):
        job = await pair.dump(phase=0.01, degraded=1)
    expect(bench, job.outcome.master.state == im.CH_LOST, "the slot is not LOST")
    for _ in range(2):
        await pair.dump(phase=0.01)
    expect(bench, len(bench.update_log) == before, "an update left in DEGRADED or LOST")

    # Updates held by bk_corr leave in job order
    others = [Channel(bench, slot, pair=False, index=9000 + slot) for slot in (80, 84, 88, 92)]
    for channel in others:
        channel.start()
    await bench.drain()
    bench.update_ready_rate = 0.0
    jobs = [bench.submit(channel.make(phase=0.0)) for channel in others]
    await bench.wait_cycles(400)
    bench.update_ready_rate = 0.3
    await bench.drain()
    order = [u["slot"] for u in bench.update_log[-4:]]
    expect(bench, order == [80, 84, 88, 92], f"held updates left as {order}")
    bench.update_ready_rate = 1.0
    bench.check_counters()
    bench.check("integ_writer")


@cocotb.test()
async def integ_epoch_copy(dut):
    """Status as of the epoch: the entry or its copy, read in every cycle of a passing job."""
    bench = await setup(dut)
    pair = Channel(bench, 14)
    pair.start()
    await bench.drain()
    await to_track(pair, phase=0.01)

    # Before the first epoch the live entries are read
    bench.meas_request(14)
    bench.meas_request(15)
    await bench.drain()
    expect(bench, [slot for slot, _ in bench.meas_results] == [14, 15],
           f"reads before the first epoch {bench.meas_results}")
    for slot, seen in bench.meas_results[-2:]:
        expect(bench, seen["valid"] == 1 and seen["state"] == im.CH_TRACK,
               f"slot {slot} before the first epoch reads {seen}")

    # A slip before the epoch, then the epoch
    await pair.dump(phase=0.01, rel=0.3)
    epoch = pair.index + 100
    bench.epoch(epoch)
    await bench.drain()
    bench.meas_request(15)
    await bench.drain()
    before = bench.meas_results[-1][1]
    expect(bench, before["slip"] == 1 and before["valid"] == 0, f"status as of the epoch {before}")

    # Read the slave's epoch status in every cycle while its first job after the epoch passes
    job = bench.submit(pair.make(phase=0.01))
    reads = 0
    waited = bench.meas_waited
    while not job.done.is_set():
        bench.meas_request(15)
        reads += 1
        await bench.wait_cycles(1)
    await bench.drain()
    for slot, seen in bench.meas_results[-reads:]:
        expect(bench, seen == before, f"status as of the epoch changed under a job: {seen}")
    expect(bench, bench.meas_waited > waited,
           "no read waited behind the head's or the tail's reads of the job")

    # The live entry moved on, and the copy holds at the next epoch only until it is replaced
    live = await pair.status(slave=True)
    expect(bench, live["slip_count"] == before["slip_count"], "slip count moved")
    for _ in range(8):
        await pair.dump(phase=0.01)
    bench.epoch(pair.index + 50)
    await bench.drain()
    bench.meas_request(15)
    bench.meas_request(14)
    await bench.drain()
    after = bench.meas_results[-2][1]
    expect(bench, after["slip"] == 1, "the re-seed slip of this interval is missing")
    for _ in range(3):
        await pair.dump(phase=0.01)
    bench.epoch(pair.index + 50)
    await bench.drain()
    bench.meas_request(15)
    await bench.drain()
    clean = bench.meas_results[-1][1]
    expect(bench, clean["slip"] == 0 and clean["valid"] == 1 and clean["locked"] == 1,
           f"a clean interval reads {clean}")

    # A restart keeps the slip count and, within the interval, the slip flag
    await pair.dump(phase=0.01, rel=0.3)
    count = (await pair.status(slave=True))["slip_count"]
    pair.start()
    await bench.drain()
    await pair.dump(phase=0.01)
    bench.epoch(pair.index + 50)
    await bench.drain()
    bench.meas_request(15)
    await bench.drain()
    restarted = bench.meas_results[-1][1]
    expect(bench, restarted["slip"] == 1 and restarted["slip_count"] == count
           and restarted["state"] == im.SL_WAIT_MASTER and restarted["valid"] == 0,
           f"after a restart in the interval the slave reads {restarted}")
    bench.check_counters()
    bench.check("integ_epoch_copy")


async def band_pairs(bench):
    """Pair 1 on L5 (band 0) and pair 3 on L1 (band 1), partners, both valid."""
    bench.set_band_ratio(slips.band_ratio_word(slips.L5_HZ, slips.L1_HZ))
    bench.set_partner(1, 3)
    low = Channel(bench, 2, band=0)
    high = Channel(bench, 6, band=1, index=1100)
    low.start()
    high.start()
    await bench.drain()
    await to_track(low, phase=0.01)
    await to_track(high, phase=0.01)
    return low, high


async def band_epoch(bench, low, high, phase_low, phase_high):
    epoch = max(low.index, high.index) + 100
    bench.epoch(epoch)
    bench.band([(3, phase_low), (7, phase_high)])
    for slot in (2, 3, 6, 7):
        bench.meas_request(slot)
    await bench.drain()
    return bench.verdicts[-1]


@cocotb.test()
async def integ_between_band_in_flight(dut):
    """A between-band slip while a job of that slave is in the chain is folded in by the next job."""
    bench = await setup(dut)
    low, high = await band_pairs(bench)
    cycle = 1 << 32
    phases = [0, 0]
    verdicts = []
    for _ in range(3):
        await low.dump(phase=0.01)
        await high.dump(phase=0.01)
        phases = [phases[0] + cycle * 2, phases[1] + int(cycle * 2 * 1575.42 / 1176.45)]
        verdicts.append(await band_epoch(bench, low, high, *phases))
    expect(bench, verdicts == [0, 0, 0], f"consistent phases flagged: {verdicts}")

    # Jump L1 by a cycle, with a job of slave 7 past the head during the check
    await low.dump(phase=0.01)
    job = bench.submit(high.make(phase=0.01))
    await bench.until(lambda: "head" in job.cycles)
    phases = [phases[0] + cycle * 2, phases[1] + int(cycle * 2 * 1575.42 / 1176.45) + cycle]
    bench.epoch(max(low.index, high.index) + 100)
    bench.band([(3, phases[0]), (7, phases[1])])
    await bench.drain()
    verdict = bench.verdicts[-1]
    expect(bench, verdict == (1 << 3) | (1 << 7), f"verdict {verdict:#x}")
    in_flight = [ev for ev in job.outcome.events if ev["kind"] == im.EV_SLIP]
    expect(bench, not in_flight, f"the job in flight folded the slip: {in_flight}")

    slips_before = bench.counters()["slip_count"]
    job_low = await low.dump(phase=0.01)
    job_high = await high.dump(phase=0.01)
    for name, folded, slot in (("L5", job_low, 3), ("L1", job_high, 7)):
        found = [(ev["kind"], ev["slot"], ev["detail"]) for ev in folded.outcome.events]
        expect(bench, (im.EV_SLIP, slot, im.CAUSE_BETWEEN_BAND) in found,
               f"{name} slave's next job did not fold the slip: {found}")
        expect(bench, folded.outcome.slave.state == im.SL_TRACK, "a folded slip changed the state")
    expect(bench, bench.counters()["slip_count"] == slips_before + 2, "slips not counted")
    status = await high.status(slave=True)
    expect(bench, status["slip_count"] == 2, f"slave 7 slip count {status['slip_count']}")

    # Dirty in this interval, so the next epoch compares nothing
    phases = [phases[0], phases[1] + cycle]
    verdict = await band_epoch(bench, low, high, *phases)
    expect(bench, verdict == 0, f"a dirty interval was compared: {verdict:#x}")
    bench.check_counters()
    bench.check("integ_between_band_in_flight")


@cocotb.test()
async def integ_between_band_coast(dut):
    """The healthy band is not flagged while the other coasts or re-seeds."""
    bench = await setup(dut)
    low, high = await band_pairs(bench)
    start = len(bench.popped)
    cycle = 1 << 32
    phases = [0, 0]
    verdicts = []
    step_low, step_high = cycle // 3, int(cycle // 3 * 1575.42 / 1176.45)

    async def epoch_round(low_values, jump_low=0):
        await low.dump(**low_values)
        await high.dump(phase=0.01)
        phases[0] += step_low + jump_low
        phases[1] += step_high
        verdicts.append(await band_epoch(bench, low, high, *phases))

    for _ in range(2):
        await epoch_round({"phase": 0.01})
    # L5 slave loses its signal and coasts, off by most of a cycle per epoch
    await epoch_round({"phase": 0.01, "slave_mag": 1000}, jump_low=cycle * 3 // 4)
    for _ in range(2):
        await epoch_round({"phase": 0.01, "slave_mag": 1000}, jump_low=cycle * 3 // 4)
    # It recovers and re-seeds while the phases still disagree
    for _ in range(8):
        await epoch_round({"phase": 0.01}, jump_low=cycle // 2)
    coasting = list(verdicts)
    expect(bench, not any(coasting), f"flagged while a slave coasted or re-seeded: {coasting}")
    high_slips = [ev for ev in events_of(bench, start) if ev[0] == im.EV_SLIP and ev[1] == 7]
    expect(bench, not high_slips, f"the healthy L1 slave was flagged: {high_slips}")

    # Both valid again for two epochs: the check is back and sees a jump
    for _ in range(3):
        await epoch_round({"phase": 0.01})
    await epoch_round({"phase": 0.01}, jump_low=cycle)
    expect(bench, verdicts[-1] == (1 << 3) | (1 << 7), f"verdicts after recovery {verdicts[-4:]}")
    bench.check_counters()
    bench.check("integ_between_band_coast")


@cocotb.test()
async def integ_epoch_interval(dut):
    """Epochs one sample after each 1,024-sample dump, so every job reaches the tail after the epoch
    of its own interval. Each record's slip flag covers exactly the jobs of its interval, a slave
    with no job in an interval reads 0 for it, and the between-band check returns once both
    slaves have had two clean intervals after a slip."""
    bench = await setup(dut)
    bench.set_band_ratio(slips.band_ratio_word(slips.L5_HZ, slips.L1_HZ))
    bench.set_partner(1, 3)
    low = Channel(bench, 2, band=0, period=1024)
    high = Channel(bench, 6, band=1, index=1100, period=1024)
    low.start()
    high.start()
    await bench.drain()
    jobs = {3: [], 7: []}
    for channel, slave in ((low, 3), (high, 7)):
        for _ in range(12):
            job = await channel.dump(phase=0.01)
            jobs[slave].append(job)
            if job.outcome.master.valid and job.outcome.slave.valid:
                break
        expect(bench, job.outcome.slave.valid, f"slave {slave} did not reach TRACK")

    # Rounds: the L5 values, whether L5 dumps, and an L1 jump in cycles
    plan = [({}, True, 0)] * 3 + [({"rel": 0.3}, True, 0), ({}, False, 0)]
    plan += [({}, True, 0)] * 14 + [({}, True, 1)]
    cycle = 1 << 32
    phases = [0, 0]
    seen = {3: [], 7: []}
    want = {3: [], 7: []}
    verdicts = []
    for values, low_dumps, jump in plan:
        if low_dumps:
            jobs[3].append(bench.submit(low.make(phase=0.01, **values)))
        else:
            low.index += low.period
        jobs[7].append(bench.submit(high.make(phase=0.01)))
        bench.epoch(high.index + 1)
        await bench.drain()
        phases = [phases[0] + 2 * cycle,
                  phases[1] + int(2 * cycle * 1575.42 / 1176.45) + jump * cycle]
        bench.band([(3, phases[0]), (7, phases[1])])
        bench.meas_request(3)
        bench.meas_request(7)
        await bench.drain()
        verdicts.append(bench.verdicts[-1])
        for slot, status in bench.meas_results[-2:]:
            seen[slot].append(status["slip"])

        # The slave's own slips of the interval, from the model's events of its jobs
        for slave in (3, 7):
            own = [ev for job in jobs[slave] for ev in job.outcome.events
                   if ev["kind"] == im.EV_SLIP and ev["slot"] == slave
                   and ev["detail"] != im.CAUSE_BETWEEN_BAND]
            want[slave].append(int(bool(own)))
            jobs[slave] = []

    dut._log.info(f"slip flags by epoch {seen}, verdicts {[hex(v) for v in verdicts]}")
    for slave in (3, 7):
        expect(bench, seen[slave] == want[slave],
               f"slip flags of slave {slave} by epoch {seen[slave]}, expected {want[slave]}")
    expect(bench, want[3][0] == 1 and want[3][3] == 1 and want[3][4] == 0 and sum(want[3]) == 3,
           f"the L5 slave's slips fell in other intervals than planned: {want[3]}")
    expect(bench, verdicts == [0] * (len(plan) - 1) + [(1 << 3) | (1 << 7)],
           f"verdicts {verdicts}")
    bench.check_counters()
    bench.check("integ_epoch_interval")


@cocotb.test()
async def integ_events(dut):
    """The event queue: 64 entries, fixed priority, a full queue drops and counts, pop."""
    bench = await setup(dut)
    bench.pop_events = False
    await bench.wait_cycles(4)
    bench.event_model = im.EventQueue()

    # Fill from bk_corr: 64 enter, 6 are dropped, and every late event counts for its slot
    for number in range(70):
        bench.port_event("corr", im.EV_LATE_UPDATE, slot=number % 3, detail=number, index=number)
    await bench.drain(extra=8)
    counts = bench.counters()
    expect(bench, counts["event_drop_count"] == 6, f"drop count {counts['event_drop_count']}")
    expect(bench, bench.dropped == 6 and bench.pushed == 64,
           f"pushed {bench.pushed} and dropped {bench.dropped} pulses")
    for slot in range(3):
        status = await Channel(bench, slot).status()
        want = sum(1 for number in range(70) if number % 3 == slot)
        expect(bench, status["late_count"] == want, f"late count of slot {slot}")
    taken = [offer for _, _, offer in bench.port_taken]
    bench.expected_events["corr"] = deque(taken[:64])
    bench.pop_events = True
    await bench.wait_cycles(70)
    expect(bench, len(bench.popped) == 64, f"{len(bench.popped)} entries popped")
    expect(bench, not bench.flags & 0x8000, "event_valid still high after popping everything")

    # Priority: the front end, then by type number, whatever the order of arrival
    bench.pop_events = False
    start = len(bench.port_taken)
    bench.set_sample_index(777)
    await bench.wait_cycles(2)
    bench.fe_event(False)
    bench.fe_event(True)
    bench.expect_fe_event(False, 777)
    bench.expect_fe_event(True, 777)
    await bench.wait_cycles(1)
    bench.port_event("dma", im.EV_RING_DROP, detail=2, index=5)
    bench.port_event("meas", im.EV_EPOCH_SKIP, index=6)
    bench.port_event("acq", im.EV_HANDOFF, slot=9, detail=3, index=7)
    bench.port_event("corr", im.EV_CODE_PARITY, slot=4, detail=0x812, index=8)
    bench.port_event("acq", im.EV_ACQ_DONE, slot=9, detail=0x10003, index=9)
    bench.port_event("corr", im.EV_DUMP_OVERRUN, slot=5, detail=1, index=10)
    await bench.drain(extra=8)
    # Each port takes its own events in order, and the skid entries hold them for the queue
    order = {}
    for _, name, offer in bench.port_taken[start:]:
        order.setdefault(name, []).append(offer["kind"])
    want = {"corr": [im.EV_CODE_PARITY, im.EV_DUMP_OVERRUN], "acq": [im.EV_HANDOFF, im.EV_ACQ_DONE],
            "meas": [im.EV_EPOCH_SKIP], "dma": [im.EV_RING_DROP]}
    expect(bench, order == want, f"ports took {order}")
    bench.pop_events = True
    await bench.wait_cycles(20)
    kinds = [ev["kind"] for _, ev in bench.popped[64:]]
    want = [im.EV_FE_UNDERFLOW, im.EV_FE_OVERFLOW, im.EV_CODE_PARITY, im.EV_DUMP_OVERRUN,
            im.EV_HANDOFF, im.EV_ACQ_DONE, im.EV_EPOCH_SKIP, im.EV_RING_DROP]
    expect(bench, kinds == want, f"queue order {kinds}")

    # A held overflow register drops a second pulse, and it is counted
    bench.pop_events = False
    drops = bench.counters()["event_drop_count"]
    bench.fe_event(False)
    bench.fe_event(True)
    bench.expect_fe_event(False, 777)
    bench.expect_fe_event(True, 777)
    await bench.wait_cycles(1)
    bench.fe_event(True)
    await bench.wait_cycles(6)
    expect(bench, bench.counters()["event_drop_count"] == drops + 1,
           "a pulse into a full front-end register was not dropped")

    # A full queue drops an event even when a pop comes in the same cycle
    for number in range(62):
        bench.port_event("dma", im.EV_RING_DROP, detail=number % 3, index=number)
    await bench.drain(extra=4)
    drops = bench.counters()["event_drop_count"]
    bench.port_event("meas", im.EV_EPOCH_SKIP, index=99)
    bench.pop_events = True
    await bench.wait_cycles(1)
    bench.pop_events = False
    await bench.wait_cycles(4)
    expect(bench, bench.counters()["event_drop_count"] == drops + 1,
           "an event into a full queue with a pop in the same cycle was not dropped")
    bench.expected_events["meas"].clear()
    bench.pop_events = True
    await bench.wait_cycles(80)
    expect(bench, not bench.flags & 0x8000, "event_valid after emptying the queue")

    # Pop of an empty queue, and a pop with a new event in one cycle
    await bench.wait_cycles(4)
    before = len(bench.popped)
    for number in range(10):
        bench.port_event("corr", im.EV_DUMP_OVERRUN, slot=number, detail=number % 4, index=number)
    await bench.drain(extra=12)
    expect(bench, len(bench.popped) == before + 10, "events lost while popping")
    expect(bench, bench.event_model.drop_count == bench.counters()["event_drop_count"],
           f"drop count {bench.counters()['event_drop_count']}, the model has "
           f"{bench.event_model.drop_count}")
    expect(bench, not bench.event_model.entries, "the model's queue is not empty")
    bench.check_counters()
    bench.check("integ_events")


@cocotb.test()
async def integ_master_lost(dut):
    """A master losing lock while its slave still has signal."""
    bench = await setup(dut)
    pair = Channel(bench, 50)
    pair.start()
    await bench.drain()
    await to_track(pair, phase=0.01)
    start = len(bench.popped)

    job = await pair.dump(phase=0.01, mag=2000, slave_mag=30000)
    found = events_of(bench, start)
    expect(bench, (im.EV_STATE, 50, 0x523) in found, f"master events {found}")
    expect(bench, (im.EV_STATE, 51, 0x620) in found, f"slave events {found}")
    expect(bench, job.outcome.slave.valid == 0 and job.update is None, "slave still valid")
    modes = []
    for _ in range(6):
        job = await pair.dump(phase=0.01, mag=2000, slave_mag=30000)
        modes.append(job.dut_mode[:2])
    expect(bench, modes == [(lm.LOOP_COAST, lm.LOOP_COAST)] * 6, f"modes while lost {modes}")
    expect(bench, job.outcome.master.state == im.CH_LOST, "master not LOST")
    expect(bench, bench.lost_map() == 1 << 50, f"lost_map {bench.lost_map():#x}")
    requests = [r for _, r in bench.reacq_log]
    expect(bench, len(requests) == 1 and requests[0]["slot"] == 50,
           f"reacquisition requests {requests}")

    # The handoff restarts the pair; the slave re-seeds once the master tracks again
    pair.start()
    await bench.drain()
    job = await pair.dump(phase=0.02)
    expect(bench, job.outcome.master.state == im.CH_PULL_IN, "restart did not pull in")
    expect(bench, bench.lost_map() == 0, "lost_map still set")
    job = await to_track(pair, phase=0.02)
    bench.check_counters()
    bench.check("integ_master_lost")


# Words of a short-code pair with four-period data bits, whose power test waits eight dumps
NOISE_WORDS = replace(im.DEFAULT_THRESHOLDS, pli_shift=1, mag_shift=3, dev_shift=3, freq_dumps=3,
                      bit_periods=4, bit_edges=3, recover_dumps=2, loss_dumps=2, lock_dumps=3)


@cocotb.test()
async def integ_degraded_noise(dut):
    """A DEGRADED master or single needs its phase lock to count a dump as good, so noise that
    passes the power test does not bring it back to TRACK. A pair whose primary antenna loses the
    satellite one dump after the master reached TRACK, while the power test still waits, and a
    single that passed its lock test on noise and learnt its means there, both go LOST after
    LOSS_DUMPS bad dumps, ask for reacquisition and report no valid status until restarted."""
    bench = await setup(dut, thresholds=NOISE_WORDS)
    rng = random.Random(cocotb.RANDOM_SEED)

    async def epoch_status(channel):
        bench.epoch(channel.index + 100)
        bench.meas_request(channel.slot)
        await bench.drain()
        return bench.meas_results[-1][1]

    def noise(mag=3000, lucky=False):
        # Discriminators of noise, or of noise that happens to sit near zero phase and frequency
        if lucky:
            error, frequency = rng.randint(-2000, 2000), rng.randint(-4000, 4000)
        else:
            error = rng.choice((-1, 1)) * rng.randint(9000, 16000)
            frequency = rng.randint(-20000, 20000)
        return loop_result(carr_disc=error, rel_disc=rng.randint(-32000, 32000),
                           mag=mag + rng.randint(-800, 800), slave_mag=30000, freq_disc=frequency)

    cases = []

    # Pair: TRACK, then seven dumps of noise on the primary antenna
    pair = Channel(bench, 40, period=1024)
    pair.start()
    await bench.drain()
    for _ in range(8):
        job = await chosen_dump(pair, loop_result(mag=30000 + rng.randint(-600, 600)))
        if job.outcome.master.state == im.CH_TRACK:
            break
    expect(bench, job.outcome.master.state == im.CH_TRACK, "the master did not reach TRACK")
    blocked = []
    for _ in range(7):
        await chosen_dump(pair, noise(mag=2000))
        blocked.append(await epoch_status(pair))
    cases.append(("pair", pair, blocked))

    # Single: its lock test passes on noise, and its means settle there before the noise turns
    single = Channel(bench, 25, pair=False, index=pair.index + 4096, period=1024)
    single.start()
    await bench.drain()
    for _ in range(12):
        job = await chosen_dump(single, noise(lucky=True))
    expect(bench, job.outcome.master.state == im.CH_TRACK, "the single did not pass on noise")
    blocked = []
    for _ in range(7):
        await chosen_dump(single, noise())
        blocked.append(await epoch_status(single))
    cases.append(("single", single, blocked))

    # States and validity as the status port reports them, against the rule
    for name, channel, blocked in cases:
        states = [status["state"] for status in blocked]
        dut._log.info(f"{name}: states on noise {states}, valid "
                      f"{[status['valid'] for status in blocked]}")
        expect(bench, im.CH_DEGRADED in states, f"{name}: never left TRACK on noise: {states}")
        if im.CH_DEGRADED in states:
            first = states.index(im.CH_DEGRADED)
            lost_at = first + NOISE_WORDS.loss_dumps - 1
            want = [im.CH_TRACK] * first + [im.CH_DEGRADED] * (lost_at - first)
            want += [im.CH_LOST] * (len(states) - lost_at)
            expect(bench, states == want, f"{name}: states on noise {states}, expected {want}")
            shown = [status["valid"] for status in blocked[first:]]
            expect(bench, not any(shown), f"{name}: valid status after leaving TRACK {shown}")
        asked = [request["slot"] for _, request in bench.reacq_log]
        expect(bench, channel.slot in asked, f"{name}: no reacquisition request ({asked})")

        # The handoff restarts the slot, and the satellite is back
        channel.start()
        await bench.drain()
        for _ in range(8):
            job = await chosen_dump(channel, loop_result())
            if job.outcome.master.state == im.CH_TRACK:
                break
        expect(bench, job.outcome.master.state == im.CH_TRACK, f"{name}: not reacquired")
    bench.check_counters()
    bench.check("integ_degraded_noise")


# Words of a master that leaves TRACK on one faded dump while its power test still waits
FADE_WORDS = replace(NOISE_WORDS, loss_dumps=6)


@cocotb.test()
async def integ_degraded_fade(dut):
    """A master whose primary antenna fades for two dumps leaves TRACK on its PLI drop and, since
    its PLI average keeps running in DEGRADED, comes back to TRACK once the average has climbed
    over PLI_LOCK again, with no loss and no reacquisition. Its slave waits and seeds again."""
    bench = await setup(dut, thresholds=FADE_WORDS)
    pair = Channel(bench, 44, period=1024)
    pair.start()
    await bench.drain()
    for _ in range(8):
        job = await chosen_dump(pair, loop_result())
        if job.outcome.master.state == im.CH_TRACK:
            break
    expect(bench, job.outcome.master.state == im.CH_TRACK, "the master did not reach TRACK")
    start = len(bench.popped)

    # Faded dumps at PT[62] = -16340 take the average from 16379 to 19, a drop, and then to -8161.
    # Clean dumps take it to 4109, 10244, 13311 (phase lock) and 14845, so the master counts
    # four bad dumps in DEGRADED, two under LOSS_DUMPS, and then RECOVER_DUMPS good ones.
    fade = [loop_result(carr_disc=16000, mag=2000, slave_mag=30000),
            loop_result(carr_disc=-16000, mag=2000, slave_mag=30000)]
    states = []
    for out in fade + [loop_result()] * 6:
        await chosen_dump(pair, out)
        status = await pair.status()
        states.append((status["state"], status["valid"], status["phase_lock"]))
    want = [(im.CH_DEGRADED, 0, 0)] * 5 + [(im.CH_TRACK, 1, 1)] * 3
    want[4] = (im.CH_DEGRADED, 0, 1)
    expect(bench, states == want, f"(state, valid, phase_lock) {states}, expected {want}")
    found = [ev for ev in events_of(bench, start, kinds=(im.EV_STATE,)) if ev[1] == 44]
    expect(bench, found == [(im.EV_STATE, 44, 0x323), (im.EV_STATE, 44, 0x932)],
           f"master state events {found}")
    expect(bench, not bench.reacq_log, f"reacquisition requests {bench.reacq_log}")
    expect(bench, bench.lost_map() == 0, f"lost_map {bench.lost_map():#x}")

    # The slave seeds again behind its master
    for _ in range(12):
        job = await chosen_dump(pair, loop_result())
        if job.outcome.slave.state == im.SL_TRACK:
            break
    expect(bench, job.outcome.slave.state == im.SL_TRACK, "the slave did not re-lock")
    bench.check_counters()
    bench.check("integ_degraded_fade")


@cocotb.test()
async def integ_slip(dut):
    """Slips by innovation and by lock drop, with their counts, flags and recovery."""
    bench = await setup(dut)
    pair = Channel(bench, 16)
    pair.start()
    await bench.drain()
    await to_track(pair, phase=0.01)

    cases = [("innovation", {"rel": 0.3}, im.CAUSE_INNOVATION, 0x423),
             ("power drop", {"slave_mag": 3000}, im.CAUSE_LOCK_DROP, 0x523)]
    count = 1
    for name, values, cause, detail in cases:
        start = len(bench.popped)
        job = await pair.dump(phase=0.01, **values)
        count += 1
        found = events_of(bench, start)
        expect(bench, found == [(im.EV_SLIP, 17, cause), (im.EV_STATE, 17, detail)],
               f"{name}: events {found}")
        expect(bench, not job.outcome.accepted and job.update is None, f"{name}: job accepted")
        status = await pair.status(slave=True)
        expect(bench, status["slip_count"] == count, f"{name}: slip count {status['slip_count']}")
        job = await to_track(pair, phase=0.01)
        count += 1
        causes = [ev[2] for ev in events_of(bench, start) if ev[0] == im.EV_SLIP]
        expect(bench, causes == [cause, im.CAUSE_RESEED], f"{name}: slip causes {causes}")

    # The PLI sinks below its drop level without an innovation
    start = len(bench.popped)
    for _ in range(12):
        job = await pair.dump(phase=0.01, rel=0.2)
        if job.outcome.slave.state != im.SL_TRACK:
            break
    found = events_of(bench, start)
    expect(bench, found == [(im.EV_SLIP, 17, im.CAUSE_LOCK_DROP), (im.EV_STATE, 17, 0x323)],
           f"PLI drop events {found}")
    bench.check_counters()
    bench.check("integ_slip")


@cocotb.test()
async def integ_reseed(dut):
    """The re-seed: a refused step is tried again, a skipped dump, innovation and parity."""
    # DEV_SHIFT 1 lets the power test run from the slave's second dump, so the weak seed-step
    # dump below is a drop
    bench = await setup(dut, thresholds=replace(DIRECTED, dev_shift=1))
    pair = Channel(bench, 18)
    pair.start()
    await bench.drain()
    for _ in range(3):
        job = await pair.dump(phase=0.01, rel=0.1)
    expect(bench, job.outcome.slave.state == im.SL_SEED, "slave did not enter SEED")

    log = []
    for values in ({"rel": 0.1, "slave_mag": 3000}, {"rel": 0.1}, {"rel": 0.3}, {"rel": 0.3},
                   {"rel": 0.02}, {"rel": 0.01}, {"rel": 0.0}, {"rel": 0.01}, {"rel": 0.0},
                   {"rel": 0.0}):
        job = await pair.dump(phase=0.01, **values)
        log.append((job.dut_mode[1], job.outcome.accepted, job.outcome.slave.state,
                    job.loop_out["rel_phase_step"] if job.update else None))
    rel_modes = [entry[0] for entry in log]
    want = [lm.LOOP_SEED, lm.LOOP_SEED, lm.LOOP_TRACK, lm.LOOP_TRACK, lm.LOOP_SEED,
            lm.LOOP_TRACK, lm.LOOP_TRACK, lm.LOOP_TRACK, lm.LOOP_TRACK, lm.LOOP_TRACK]
    expect(bench, rel_modes == want, f"relative modes {rel_modes}")
    expect(bench, log[0][1] is False and log[1][1] is True, f"seed steps {log[:2]}")
    expect(bench, log[-1][2] == im.SL_TRACK, f"final slave state {log[-1][2]}")
    seeds = [ev for ev in events_of(bench) if ev[0] == im.EV_SLIP]
    expect(bench, seeds == [(im.EV_SLIP, 19, im.CAUSE_RESEED)] * 2, f"seed slips {seeds}")

    # A parity report on the slave re-seeds it
    bench.state_error(19)
    await bench.drain()
    start = len(bench.popped)
    job = await pair.dump(phase=0.01)
    expect(bench, events_of(bench, start) == [(im.EV_STATE, 19, 0x721)],
           f"parity events {events_of(bench, start)}")
    job = await pair.dump(phase=0.01)
    expect(bench, job.dut_mode[1] == lm.LOOP_SEED, "no seed step after the parity report")

    # A parity report while the slave is already in SEED, in its lock test
    await pair.dump(phase=0.01)
    await pair.dump(phase=0.01)
    bench.state_error(19)
    await bench.drain()
    start = len(bench.popped)
    job = await pair.dump(phase=0.01)
    expect(bench, events_of(bench, start) == [(im.EV_STATE, 19, 0x711)],
           f"parity in SEED events {events_of(bench, start)}")
    job = await pair.dump(phase=0.01)
    expect(bench, job.dut_mode[1] == lm.LOOP_SEED, "no seed step after a parity report in SEED")
    bench.check_counters()
    bench.check("integ_reseed")


@cocotb.test()
async def integ_parity_reload(dut):
    """Channel-state parity reports: masters go LOST, slaves re-seed, a restart wins."""
    bench = await setup(dut)
    pairs = [Channel(bench, slot) for slot in (60, 62)]
    lane_mate = Channel(bench, 2, index=3000)
    for pair in pairs + [lane_mate]:
        pair.start()
    await bench.drain()
    for pair in pairs + [lane_mate]:
        await to_track(pair, phase=0.01)

    # Master of pair 60 and, in the same cycle from another lane, the slave of pair 2
    bench.state_error(60)
    bench.state_error(3)
    await bench.drain()
    start = len(bench.popped)
    job = await pairs[0].dump(phase=0.01)
    found = events_of(bench, start)
    expect(bench, found == [(im.EV_STATE, 60, 0x724), (im.EV_STATE, 61, 0x620)],
           f"master parity events {found}")
    expect(bench, [r["slot"] for _, r in bench.reacq_log] == [60], "no reacquisition request")
    start = len(bench.popped)
    await lane_mate.dump(phase=0.01)
    expect(bench, events_of(bench, start) == [(im.EV_STATE, 3, 0x721)],
           f"slave parity events {events_of(bench, start)}")

    # LOST with a parity report: nothing changes
    bench.state_error(60)
    await bench.drain()
    start = len(bench.popped)
    await pairs[0].dump(phase=0.01)
    expect(bench, not events_of(bench, start, {im.EV_STATE}), "a LOST slot changed state")

    # A restart in the job that takes the flag wins
    bench.state_error(62)
    pairs[1].start()
    await bench.drain()
    start = len(bench.popped)
    await pairs[1].dump(phase=0.01)
    found = events_of(bench, start)
    expect(bench, found == [(im.EV_STATE, 62, 0x221), (im.EV_STATE, 63, 0x220)],
           f"restart with a parity flag {found}")
    job = await pairs[1].dump(phase=0.01)
    expect(bench, job.outcome.master.state == im.CH_PULL_IN, "the flag survived the restart")

    # A loop state word with bad parity is counted and reported
    bench.loop_state_errors.add(2)
    start = len(bench.popped)
    job = await lane_mate.dump(phase=0.01)
    expect(bench, job.loop_out["state_error"] == 1, "the loop model did not report the error")
    expect(bench, (im.EV_STATE_PARITY, 2, 0) in events_of(bench, start), "no STATE_PARITY event")
    expect(bench, bench.counters()["parity_count"] == 1, "parity_count")
    bench.check_counters()
    bench.check("integ_parity_reload")


@cocotb.test()
async def integ_reacq_retry(dut):
    """A LOST slot asks again after REACQ_DELAY samples, and the tail waits for the request."""
    bench = await setup(dut)
    bench.set_reacq_delay(3 * PERIOD)
    single = Channel(bench, 70, pair=False)
    other = Channel(bench, 74, pair=False, index=4000)
    single.start()
    other.start()
    await bench.drain()
    await to_track(single, phase=0.01)
    await to_track(other, phase=0.01)
    for _ in range(7):
        job = await single.dump(phase=0.01, degraded=1)
    expect(bench, job.outcome.master.state == im.CH_LOST, "not LOST")
    lost_at = bench.reacq_log[0][1]["index"] if bench.reacq_log else None
    lost_job = [j for j in bench.jobs_seen if j.slot == 70 and j.outcome is not None
                and j.outcome.reacq is not None]
    expect(bench, lost_job and lost_job[0].dump["index"] == lost_at,
           "the first request does not carry the index of the job that went LOST")
    for _ in range(7):
        await single.dump(phase=0.01, degraded=1)
    indices = [r["index"] for _, r in bench.reacq_log]
    want = [lost_at, lost_at + 3 * PERIOD, lost_at + 6 * PERIOD]
    expect(bench, indices == want, f"requests at {indices}, expected {want}")

    # The next request is due now; while it is not taken the tail holds the job behind it
    bench.reacq_ready_rate = 0.0
    job = bench.submit(single.make(phase=0.01, degraded=1))
    behind = bench.submit(other.make(phase=0.01))
    await bench.wait_cycles(600)
    expect(bench, "wb" not in behind.cycles, "a job passed a request that was not taken")
    bench.reacq_ready_rate = 1.0
    await bench.drain()
    expect(bench, behind.done.is_set(), "the job behind the request never finished")
    expect(bench, bench.lost_map() == 1 << 70, f"lost_map {bench.lost_map():#x}")
    bench.check_counters()
    bench.check("integ_reacq_retry")


@cocotb.test()
async def integ_reacq_handoff(dut):
    """No request while a restart written to a LOST slot is pending, and the retry after a failed
    job or a handoff cancelled by a config commit."""
    bench = await setup(dut)
    delay = 3 * PERIOD
    bench.set_reacq_delay(delay)
    single = Channel(bench, 70, pair=False)
    single.start()
    await bench.drain()
    await to_track(single, phase=0.01)

    def requests():
        return [r["index"] for _, r in bench.reacq_log]

    async def go_lost():
        for _ in range(DIRECTED.loss_dumps + 2):
            job = await single.dump(phase=0.01, degraded=1)
            if job.outcome.master.state == im.CH_LOST:
                return job.dump["index"]
        bench.fail("slot 70 did not go LOST")
        return None

    # Passing handoff: bk_corr holds a restart of the next generation while the old one dumps
    lost_at = await go_lost()
    expect(bench, requests() == [lost_at], f"requests {requests()} after going LOST at {lost_at}")
    bench.set_corr(70, generation=single.generation + 1, restart_pending=1)
    for _ in range(5):
        job = await single.dump(phase=0.01, degraded=1)
        expect(bench, job.outcome.master.state == im.CH_LOST, "left LOST before the restart")
    expect(bench, requests() == [lost_at],
           f"requests {requests()} while the handoff restart was pending, expected only {lost_at}")

    # The restart applies: PULL_IN and no request
    single.generation = (single.generation + 1) & 0xF
    bench.set_corr(70, restart_pending=0)
    start = len(bench.popped)
    job = await single.dump(phase=0.01)
    expect(bench, job.outcome.master.state == im.CH_PULL_IN, "the restart did not take effect")
    expect(bench, events_of(bench, start, {im.EV_STATE}) == [(im.EV_STATE, 70, 0x241)],
           f"restart events {events_of(bench, start)}")
    await to_track(single, phase=0.01)

    # Failed job: nothing is written to the slot, so it asks again after the delay
    bench.reacq_log.clear()
    lost_at = await go_lost()
    for _ in range(4):
        await single.dump(phase=0.01, degraded=1)
    want = [lost_at, lost_at + delay]
    expect(bench, requests() == want, f"requests after a failed job {requests()}, expected {want}")

    # Handoff cancelled by a config commit, which keeps the generation: asked again after the delay
    bench.reacq_log.clear()
    asked = bench.model.entry(70).reacq_index
    bench.commit(commit_fields(70, slot_config(im.ROLE_SINGLE, 0, 1, 0, 2), start=0))
    await bench.drain()
    for _ in range(3):
        await single.dump(phase=0.01, degraded=1)
    want = [asked + delay]
    expect(bench, requests() == want,
           f"requests after a cancelled handoff {requests()}, expected {want}")
    expect(bench, bench.lost_map() == 1 << 70, f"lost_map {bench.lost_map():#x}")
    bench.check_counters()
    bench.check("integ_reacq_handoff")


@cocotb.test()
async def integ_reset(dut):
    """Reset with jobs, events and requests in flight, and a dump in the first cycle after it."""
    bench = await setup(dut)
    channels = [Channel(bench, slot) for slot in (4, 32, 60, 88)]
    for channel in channels:
        channel.start()
    await bench.drain()
    for _ in range(4):
        for channel in channels:
            bench.submit(channel.make(phase=0.01))
        await bench.drain()
    bench.pop_events = False
    for channel in channels:
        bench.submit(channel.make(phase=0.01))
    for number in range(5):
        bench.port_event("corr", im.EV_LATE_UPDATE, slot=number, index=number)
    await bench.wait_cycles(40 + cocotb.RANDOM_SEED % 23)

    # Core reset: bk_corr forgets its slots too, and a restart of slot 4 follows at once
    for channel in channels:
        channel.generation = 0
    channels[0].generation = 1
    first = bench.submit(channels[0].make(phase=0.01))
    bench.dump_queue.remove(first)
    bench.request_reset(6, then=[first])
    await bench.wait_cycles(12)
    bench.set_corr(4, role=im.ROLE_MASTER, generation=1)
    bench.set_corr(5, role=im.ROLE_SLAVE)
    bench.pop_events = True
    await bench.drain()
    expect(bench, first.cycles.get("taken") == 0,
           f"the first dump was taken in cycle {first.cycles.get('taken')} after reset, not 0")
    found = events_of(bench)
    expect(bench, found == [(im.EV_STATE, 4, 0x201), (im.EV_STATE, 5, 0x200)],
           f"events after reset {found}")
    counts = bench.counters()
    expect(bench, counts["event_drop_count"] == 0 and counts["discard_count"] == 0,
           f"counters after reset {counts}")
    expect(bench, bench.lost_map() == 0, "lost_map after reset")
    await to_track(channels[0], phase=0.01)
    bench.check_counters()
    bench.check("integ_reset")


@cocotb.test()
async def integ_bitexact(dut):
    """Random closed-loop traffic: updates, write-backs, modes, statuses, events, requests,
    navigation packets and verdicts against the model, job by job."""
    from traffic import NH10, Lane

    thresholds = replace(campaign.THRESHOLDS, bit_periods=2, bit_edges=6, loss_dumps=20,
                         pull_in_dumps=80, cn0_dumps=20, recover_dumps=4)
    bench = await setup(dut, cycles=3_000_000, thresholds=thresholds)
    rng = random.Random(cocotb.RANDOM_SEED)
    bench.set_reacq_delay(5 * PERIOD)
    bench.set_sec_entry(1, len(NH10), sum(chip << j for j, chip in enumerate(NH10)))
    bench.set_band_ratio(slips.band_ratio_word(slips.L5_HZ, slips.L1_HZ))
    bench.update_ready_rate = 0.8
    bench.reacq_ready_rate = 0.7

    lanes = []
    # Partner pairs on L5 and L1 in every lane, weak pairs, bit-synced and secondary-synced singles
    for number, slot in enumerate((0, 28, 56, 84)):
        cn0 = rng.uniform(38, 48)
        low = Lane(slot, True, 0, cn0, 100 + number, sets=(2, 3))
        high = Lane(slot + 4, True, 1, cn0, 200 + number)
        bench.set_partner(low.slot >> 1, high.slot >> 1)
        lanes += [low, high]
    lanes += [Lane(slot, True, 1, 30.0, 300 + slot) for slot in (20, 48)]
    lanes += [Lane(slot, False, 1, rng.uniform(40, 48), 400 + slot, periods=2,
                   symbol_periods=2) for slot in (13, 77, 103)]
    lanes += [Lane(slot, False, 0, 45.0, 500 + slot, periods=2, sec_index=1,
                   sets=(2, 3)) for slot in (41, 94)]
    for lane in lanes:
        lane.start(bench)
    await bench.drain()

    rounds = 120
    epoch = 0
    for number in range(rounds):
        epoch += PERIOD
        bench.set_sample_index(epoch)
        jobs = []
        for lane in lanes:
            job = bench.submit(lane.make(rng))
            jobs.append((lane, job))
            if rng.random() < 0.005:
                bench.loop_state_errors.add(lane.slot)
        for source, kinds in (("corr", (3, 4, 7, 8)), ("acq", (9, 10, 11)), ("meas", (12,)),
                              ("dma", (13,))):
            if rng.random() < 0.3:
                bench.port_event(source, rng.choice(kinds), slot=rng.randrange(112),
                                 detail=rng.getrandbits(24), index=epoch + rng.randrange(99))
        if rng.random() < 0.1:
            overflow = rng.random() < 0.5
            bench.fe_event(overflow)
            bench.expect_fe_event(overflow, epoch)
        await bench.drain(extra=2)
        for lane, job in jobs:
            lane.apply(job.update if job.expect_update else None)

        # Measurement epoch: check, then statuses of a few slots
        bench.epoch(epoch + PERIOD // 2)
        bench.band([(lane.slot + 1, lane.channel.rel_phase) for lane in lanes if lane.pair])
        for slot in rng.sample([lane.slot + k for lane in lanes for k in range(1 + lane.pair)], 4):
            bench.meas_request(slot)
        bench.host_request(rng.choice(lanes).slot + rng.randrange(2))
        await bench.drain(extra=2)

        # Parity reports, config changes, restarts of lost and running slots
        if rng.random() < 0.08:
            lane = rng.choice(lanes)
            bench.state_error(lane.slot + (rng.randrange(2) if lane.pair else 0))
        if rng.random() < 0.05:
            lane = rng.choice(lanes)
            lane.start(bench, sets=(lane.sets[0], rng.choice((1, 3))), restart=False)
        for lane in lanes:
            status = bench.model.entry(lane.slot)
            lane.lost_rounds = lane.lost_rounds + 1 if status.state == im.CH_LOST else 0
            if lane.lost_rounds > 6 or rng.random() < 0.01:
                lane.start(bench)
                lane.lost_rounds = 0
        await bench.drain(extra=2)
        if bench.lost_map() != bench.model.lost_map():
            bench.fail(f"lost_map {bench.lost_map():#x}, expected {bench.model.lost_map():#x}")
        bench.check(f"round {number}")

    # Loop outputs at the edges of their ranges, on channels of their own
    def magnitude():
        return rng.choice((0, 1, (1 << 32) - 1, rng.getrandbits(rng.randrange(1, 33))))

    corner = [Channel(bench, 100, index=3000), Channel(bench, 110, pair=False, index=3100)]
    for channel in corner:
        channel.start(periods=rng.randrange(1, 21))
    await bench.drain()
    for _ in range(60):
        for channel in corner:
            dump = channel.make(phase=rng.random(), rel=rng.random(),
                                degraded=int(rng.random() < 0.1), periods=rng.randrange(1, 32),
                                samples=rng.randrange(512, 1 << 22), sec_count=rng.randrange(256))
            out = {"carr_disc": rng.randrange(-16384, 16384),
                   "freq_disc": rng.choice((-16384, 16383, rng.randrange(-16384, 16384))),
                   "code_disc": rng.randrange(-32768, 32768),
                   "rel_disc": rng.choice((-32768, 32767, 0, rng.randrange(-32768, 32768))),
                   "prompt_mag": magnitude(), "slave_mag": magnitude() if channel.pair else 0,
                   "carr_freq": rng.randrange(-(1 << 31), 1 << 31),
                   "code_rate": rng.getrandbits(32),
                   "rel_freq": rng.randrange(-(1 << 31), 1 << 31),
                   "rel_phase_step": rng.randrange(-(1 << 31), 1 << 31),
                   "prompt_angle": rng.randrange(-32768, 32768),
                   "state_error": int(rng.random() < 0.05)}
            if not channel.pair:
                out["rel_disc"] = 0
            bench.submit(dump, loop_override=out)
        await bench.drain(extra=2)
        if rng.random() < 0.1:
            channel = rng.choice(corner)
            channel.start(periods=rng.randrange(0, 21))
            await bench.drain(extra=2)
        bench.check("loop outputs at their edges")

    counts = bench.check_counters()
    bench.reconcile(final=True)
    kinds = {}
    for _, ev in bench.popped:
        kinds[ev["kind"]] = kinds.get(ev["kind"], 0) + 1
    states = {}
    for job in bench.jobs_seen:
        if job.outcome is not None:
            key = (job.outcome.master.state, job.outcome.slave.state if job.outcome.slave else None)
            states[key] = states.get(key, 0) + 1
    synced = {name: sum(1 for job in bench.jobs_seen if job.outcome is not None
                        and getattr(job.outcome.lock_master, name)) for name in ("bit_sync", "sec_sync")}
    adjusted = sum(1 for u in bench.update_log if u["epoch_adjust"] or u["sec_adjust"])
    dut._log.info(f"{len(bench.jobs_seen)} jobs, {len(bench.update_log)} updates "
                  f"({adjusted} with an adjust), {bench.nav_count} navigation packets, "
                  f"jobs with sync {synced}, "
                  f"{len(bench.reacq_log)} requests, {len(bench.popped)} events by type {kinds}, "
                  f"{len(bench.verdicts)} verdicts ({sum(1 for v in bench.verdicts if v)} flagged), "
                  f"{len(bench.meas_results)} epoch reads ({bench.meas_waited} behind other reads), "
                  f"{len(bench.host_results)} host reads, "
                  f"counters {counts}, states {states}")
    bench.check("integ_bitexact")


@cocotb.test()
async def integ_timing(dut):
    """The cycle figures of the chain, with nothing waiting, and one job per loop slot in a burst."""
    bench = await setup(dut)
    channels = [Channel(bench, 4 * n, pair=n % 2 == 0, index=1000 + 40 * n) for n in range(20)]
    for channel in channels:
        channel.start()
    await bench.drain()
    for channel in channels[:4]:
        await channel.dump(phase=0.01)
    problems = bench.timing_problems()
    for job in bench.jobs_seen[:4]:
        dut._log.info(f"cycles of slot {job.slot}: {job.cycles}")
        c = job.cycles
        measured = (c.get("head_idle") and c.get("lock_idle") and "job_valid" in c
                    and c.get("lock_valid") is not None and "wb" in c and job.update is not None)
        if not measured:
            problems.append(f"slot {job.slot}: not every step was measured ({c})")

    jobs = [bench.submit(channel.make(phase=0.01)) for channel in channels]
    await bench.drain()
    heads = [job.cycles["head"] for job in jobs]
    gaps = [b - a for a, b in zip(heads, heads[1:])]
    if any(gap != 16 for gap in gaps):
        problems.insert(0, f"bk_loop took the burst at gaps of {gaps}, not every 16 cycles")
    for problem in problems[:12]:
        bench.fail(problem)
    bench.check("integ_timing")


def loop_result(carr_disc=0, rel_disc=0, mag=30000, slave_mag=None, freq_disc=0):
    """A loop result chosen directly, for tests that set the lock detector's inputs."""
    return {"carr_disc": carr_disc, "freq_disc": freq_disc, "code_disc": 0, "rel_disc": rel_disc,
            "prompt_mag": mag, "slave_mag": mag if slave_mag is None else slave_mag,
            "carr_freq": 73400, "code_rate": 0x0CCCCCCD, "rel_freq": 0, "rel_phase_step": 0,
            "prompt_angle": 0, "state_error": 0}


async def chosen_dump(channel, out, **values):
    job = channel.bench.submit(channel.make(**values), loop_override=out)
    await channel.bench.drain(extra=8)
    return job


@cocotb.test()
async def integ_degraded_first(dut):
    """A degraded first dump after a restart leaves the PLI average unstarted, and the first
    clean dump starts it."""
    bench = await setup(dut)
    single = Channel(bench, 26, pair=False)
    single.start()
    await bench.drain()

    # Prompt at 0.2 cycle (PT[51] = -13395) on the degraded dump, then at 0 (PT[0] = 16379)
    seen = []
    for number in range(8):
        degraded = int(number == 0)
        out = loop_result(carr_disc=13107 if degraded else 0, rel_disc=0, slave_mag=0)
        await chosen_dump(single, out, degraded=degraded)
        status = await single.status()
        seen.append((status["state"], status["phase_lock"], status["freq_lock"]))

    # FREQ_DUMPS 3 counts from the first clean dump, since the degraded one is frozen
    want = [(im.CH_PULL_IN, 0, 0), (im.CH_PULL_IN, 1, 0), (im.CH_PULL_IN, 1, 0),
            (im.CH_TRACK, 1, 1)] + [(im.CH_TRACK, 1, 1)] * 4
    expect(bench, seen == want, f"(state, phase_lock, freq_lock) {seen}, expected {want}")
    bench.check_counters()
    bench.check("integ_degraded_first")


@cocotb.test()
async def integ_slave_hold(dut):
    """The slave's PLI average is held through WAIT_MASTER, the seed step and the skipped dump,
    so a slave that waited near half a cycle does not drop out of TRACK after its lock test."""
    bench = await setup(dut, thresholds=replace(DIRECTED, pli_shift=4))
    pair = Channel(bench, 44)
    pair.start()
    await bench.drain()
    start = len(bench.popped)

    # Relative error at 0.45 cycle (PT[57] = -15557) until the seed step, then in phase
    states = []
    locks = []
    seeded = False
    for _ in range(14):
        out = loop_result(rel_disc=0 if seeded else 29491)
        job = await chosen_dump(pair, out)
        seeded = seeded or job.dut_mode[1] == lm.LOOP_SEED
        status = await pair.status(slave=True)
        states.append(status["state"])
        locks.append(status["phase_lock"])
    want = [im.SL_WAIT_MASTER] * 2 + [im.SL_SEED] * 5 + [im.SL_TRACK] * 7
    expect(bench, states == want, f"slave states {states}, expected {want}")
    # Held (and reporting no lock) until the first lock-test dump starts the average at PT[0]
    want_locks = [0] * 5 + [1] * 9
    expect(bench, locks == want_locks, f"slave phase_lock {locks}, expected {want_locks}")
    slips_seen = [ev for ev in events_of(bench, start) if ev[0] == im.EV_SLIP]
    expect(bench, slips_seen == [(im.EV_SLIP, 45, im.CAUSE_RESEED)],
           f"slips {slips_seen}, expected the seed step's only")
    bench.check_counters()
    bench.check("integ_slave_hold")


@cocotb.test()
async def integ_slave_lost(dut):
    """A weak secondary antenna under a tracking master: the slave goes DEGRADED, LOST after
    LOSS_DUMPS bad dumps, back to SEED after RECOVER_DUMPS good ones, DEGRADED again from SEED,
    and from LOST to WAIT_MASTER when its master leaves TRACK."""
    bench = await setup(dut, 120_000)
    pair = Channel(bench, 38)
    pair.start()
    await bench.drain()

    # Slave magnitudes that vary a little, so that its mean deviation is not zero
    count = 0

    def good():
        nonlocal count
        count += 1
        return loop_result(slave_mag=30000 if count % 2 else 29000)

    weak = loop_result(slave_mag=8000)
    for _ in range(20):
        job = await chosen_dump(pair, good())
        if job.outcome.master.valid and job.outcome.slave.valid:
            break
    for _ in range(8):
        job = await chosen_dump(pair, good())
    expect(bench, job.outcome.slave.state == im.SL_TRACK, "the slave did not reach TRACK")

    def slave_moves(start):
        return [((ev[2] >> 4) & 0xF, ev[2] & 0xF) for ev in events_of(bench, start, {im.EV_STATE})
                if ev[1] == 39]

    # Weak dumps: DEGRADED at once, LOST at the LOSS_DUMPS-th bad dump, then LOST stays LOST
    start = len(bench.popped)
    states = []
    for _ in range(DIRECTED.loss_dumps + 1):
        job = await chosen_dump(pair, weak)
        states.append(job.outcome.slave.state)
        expect(bench, job.outcome.master.state == im.CH_TRACK, "the master left TRACK")
    want = [im.SL_DEGRADED] * (DIRECTED.loss_dumps - 1) + [im.SL_LOST] * 2
    expect(bench, states == want, f"slave states under weak dumps {states}, expected {want}")
    want = [(im.SL_TRACK, im.SL_DEGRADED), (im.SL_DEGRADED, im.SL_LOST)]
    expect(bench, slave_moves(start) == want, f"slave moves {slave_moves(start)}, expected {want}")
    status = await pair.status(slave=True)
    expect(bench, status["state"] == im.SL_LOST and not status["valid"], f"slave status {status}")

    # RECOVER_DUMPS good dumps take it to SEED, and a weak dump after the seed step to DEGRADED
    start = len(bench.popped)
    states = []
    for _ in range(DIRECTED.recover_dumps + 2):
        job = await chosen_dump(pair, good())
        states.append(job.outcome.slave.state)
    want = [im.SL_LOST] * (DIRECTED.recover_dumps - 1) + [im.SL_SEED] * 3
    expect(bench, states == want, f"slave states while recovering {states}, expected {want}")
    job = await chosen_dump(pair, weak)
    want = [(im.SL_LOST, im.SL_SEED), (im.SL_SEED, im.SL_DEGRADED)]
    expect(bench, slave_moves(start) == want, f"slave moves {slave_moves(start)}, expected {want}")

    # LOST again, then the master leaves TRACK: the slave waits for it with reason master lost
    for _ in range(DIRECTED.loss_dumps):
        job = await chosen_dump(pair, weak)
    expect(bench, job.outcome.slave.state == im.SL_LOST, "the slave is not LOST again")
    start = len(bench.popped)
    job = await chosen_dump(pair, weak, degraded=1)
    found = events_of(bench, start, {im.EV_STATE})
    want = [(im.EV_STATE, 38, 0x700 | im.CH_TRACK << 4 | im.CH_DEGRADED),
            (im.EV_STATE, 39, 0x600 | im.SL_LOST << 4 | im.SL_WAIT_MASTER)]
    expect(bench, found == want, f"events {[(ev[1], hex(ev[2])) for ev in found]}, expected "
           f"{[(ev[1], hex(ev[2])) for ev in want]}")
    bench.check_counters()
    bench.check("integ_slave_lost")


# Targets of the specification

RESULTS = Path(__file__).resolve().parents[3] / "build" / "integ" / "results"
SLIP_TARGET = 0.99
FALSE_FLAG_LIMIT = 1.0 / 10_000
MIN_CLEAN_DUMPS = 10_000
RELOCK_DUMPS = 30


def write_results(name, lines):
    RESULTS.mkdir(parents=True, exist_ok=True)
    text = "\n".join(lines) + "\n"
    (RESULTS / f"{name}.txt").write_text(text)
    return text


def threshold_lines(thresholds):
    return [f"  {name} = {value}" for name, value in vars(thresholds).items()]


@cocotb.test()
async def integ_slip_rate(dut):
    """Injected slips flagged within two epochs, and false flags on clean dumps at 40 dB-Hz."""
    bench = await setup(dut, cycles=2_000_000, thresholds=campaign.THRESHOLDS)
    backend = BenchBackend(bench)
    clean = await campaign.clean_run(backend, SATELLITES, CLEAN_ROUNDS, seed=cocotb.RANDOM_SEED,
                                     cn0=40.0)
    bench.check("clean run")

    bench.request_reset()
    await bench.wait_cycles(12)
    backend = BenchBackend(bench)
    slip = await campaign.slip_run(backend, SATELLITES, SLIP_ROUNDS,
                                   seed=cocotb.RANDOM_SEED + 1)
    bench.check("slip run")
    counted, detected, unresolved, no_slip = campaign.slip_figures(slip)

    dumps = clean["clean_dumps"]
    false_flags = len(clean["false_flags"])
    rate = len(detected) / len(counted) if counted else 0.0
    lines = [
        "Slip detection and false flags, measured by make test BENCH=integ TESTCASE=integ_slip_rate",
        "",
        f"clean run: {SATELLITES} satellites on L5 and L1, 40 dB-Hz, 2 m baseline turning at "
        f"30 deg/s, 1 ms dumps, {CLEAN_ROUNDS} epochs",
        f"  clean dumps counted: {dumps}",
        f"  false flags: {false_flags} ({false_flags / max(dumps, 1) * 10_000:.2f} per 10,000, "
        f"target below 1)",
        f"  true slips flagged in clean dumps: {len(clean['true_flags'])}",
        f"  slips without a flag in clean dumps: {len(clean['missed'])}",
        f"slip run: {SLIP_ROUNDS} epochs, faults on one band of a settled satellite",
        f"  faults injected: {len(slip['faults'])} (unresolved at the end: {len(unresolved)}, "
        f"no whole-cycle slip: {len(no_slip)})",
        f"  slips of one cycle or more: {len(counted)} "
        f"(jumps {sum(f.kind == 'jump' for f in counted)}, "
        f"ramps {sum(f.kind == 'ramp' for f in counted)})",
        f"  flagged within two epochs: {len(detected)} ({rate * 100:.2f}%, target at least 99%)",
        "  missed:",
    ]
    for fault in counted:
        if fault not in detected:
            lines.append(f"    slave {fault.pair.slave} {fault.kind} {fault.cycles:+d} cycles at epoch "
                         f"{fault.round}, slip at {fault.slip_round}, first flag "
                         f"{fault.flagged_round}")
    lines += ["threshold words:"] + threshold_lines(campaign.THRESHOLDS)
    dut._log.info(write_results("slip_rate", lines))

    assert dumps >= MIN_CLEAN_DUMPS, f"only {dumps} clean dumps, at least {MIN_CLEAN_DUMPS} needed"
    assert counted, "no slip of one cycle or more was injected"
    assert false_flags / dumps < FALSE_FLAG_LIMIT, f"{false_flags} false flags in {dumps} dumps"
    assert rate >= SLIP_TARGET, f"{len(detected)} of {len(counted)} slips flagged in two epochs"


async def blockage_figures(dut, cn0, name):
    bench = await setup(dut, cycles=1_500_000, thresholds=campaign.THRESHOLDS)
    backend = BenchBackend(bench)
    result = await campaign.blockage_run(backend, SATELLITES, BLOCKAGE_ROUNDS,
                                         seed=cocotb.RANDOM_SEED + 2, cn0=cn0)
    bench.check("blockage run")
    trials = result["trials"]
    late = [s for s, t in trials.items() if t["invalid_at"] != t["begin"]]
    slow = [s for s, t in trials.items()
            if t["relock_at"] is None or t["relock_at"] - t["end"] + 1 > RELOCK_DUMPS]
    not_valid = [s for s, t in trials.items() if not t["valid_before"]]
    relock = [t["relock_at"] - t["end"] + 1 for t in trials.values() if t["relock_at"] is not None]
    lines = [
        f"Secondary-antenna blockage, measured by make test BENCH=integ TESTCASE={name}",
        "",
        f"{len(trials)} slaves ({SATELLITES} satellites on L5 and L1), {cn0:g} dB-Hz, 2 m baseline "
        "turning at 30 deg/s, 1 ms dumps, a 50 ms blockage starting at a dump boundary",
        f"  valid before the blockage: {len(trials) - len(not_valid)} of {len(trials)}",
        f"  invalid at the first degraded dump: {len(trials) - len(late)} of {len(trials)}",
        f"  dumps from the end of the blockage to valid again: min {min(relock, default=0)}, "
        f"max {max(relock, default=0)} (target at most {RELOCK_DUMPS})",
        f"  late to go invalid: {late}",
        f"  not re-locked within {RELOCK_DUMPS} dumps: {slow}",
        "threshold words:",
    ] + threshold_lines(campaign.THRESHOLDS)
    dut._log.info(write_results(name, lines))
    assert len(trials) == 2 * SATELLITES, f"{len(trials)} blockages, {2 * SATELLITES} planned"
    return late, slow, not_valid


@cocotb.test()
async def integ_blockage(dut):
    """A 50 ms blockage of the secondary antenna: invalid at once, re-locked within 30 dumps."""
    late, slow, not_valid = await blockage_figures(dut, 45.0, "integ_blockage")
    assert not not_valid, f"slaves {not_valid} were not valid when the blockage began"
    assert not late, f"slaves {late} stayed valid at their first degraded dump"
    assert not slow, f"slaves {slow} did not re-lock within {RELOCK_DUMPS} dumps"


@cocotb.test()
async def integ_blockage_40(dut):
    """The blockage run at 40 dB-Hz under the same words, for information. The specification
    sets no target there, so only the chain against the model and the run itself are checked."""
    await blockage_figures(dut, 40.0, "integ_blockage_40")


@cocotb.test()
async def integ_false_flags_45(dut):
    """False flags on clean dumps at 45 dB-Hz under the same words, for information."""
    bench = await setup(dut, cycles=1_500_000, thresholds=campaign.THRESHOLDS)
    backend = BenchBackend(bench)
    clean = await campaign.clean_run(backend, SATELLITES, CLEAN_ROUNDS, seed=cocotb.RANDOM_SEED,
                                     cn0=45.0)
    bench.check("clean run")
    dumps = clean["clean_dumps"]
    false_flags = len(clean["false_flags"])
    lines = [
        "False flags at 45 dB-Hz, measured by make test BENCH=integ TESTCASE=integ_false_flags_45",
        "",
        f"clean run: {SATELLITES} satellites on L5 and L1, 45 dB-Hz, 2 m baseline turning at "
        f"30 deg/s, 1 ms dumps, {CLEAN_ROUNDS} epochs",
        f"  clean dumps counted: {dumps}",
        f"  false flags: {false_flags} ({false_flags / max(dumps, 1) * 10_000:.2f} per 10,000)",
        f"  true slips flagged in clean dumps: {len(clean['true_flags'])}",
        f"  slips without a flag in clean dumps: {len(clean['missed'])}",
        "threshold words:",
    ] + threshold_lines(campaign.THRESHOLDS)
    dut._log.info(write_results("false_flags_45", lines))
    assert dumps >= MIN_CLEAN_DUMPS, f"only {dumps} clean dumps, at least {MIN_CLEAN_DUMPS} needed"


@cocotb.test()
async def integ_symbol_saturation(dut):
    """Symbols of a bit-synced master whose sums leave the 8-bit range clamp at +127 and -127."""
    bench = await setup(dut, 60_000, replace(DIRECTED, bit_periods=4, bit_edges=2))
    pair = Channel(bench, 20)
    pair.start()
    await bench.drain()

    # Data bits of four dumps, alternating in sign, at three strengths
    strengths = (40000, 9000, 65000)
    bits = [(1 if number % 2 == 0 else -1) * strengths[number % 3] for number in range(24)]
    packets = []
    for prompt in [bit for bit in bits for _ in range(4)]:
        job = await chosen_dump(pair, loop_result(mag=30000), prompt_i=prompt)
        packets += job.outcome.nav

    # A restart closes the open packet
    pair.start()
    await bench.drain()
    job = await chosen_dump(pair, loop_result(mag=30000), prompt_i=bits[0])
    packets += job.outcome.nav

    # With A at 30000 and four dumps a symbol, n = 14 + 2 - 6 = 10
    expected = [max(-127, min(127, (4 * bit) >> 10)) for bit in bits]
    symbols = [symbol for packet in packets for symbol in packet["symbols"]]
    runs = [first for first in range(len(expected) - len(symbols) + 1)
            if expected[first:first + len(symbols)] == symbols]
    expect(bench, len(symbols) >= 12 and runs, f"model symbols {symbols}, data bits {expected}")
    expect(bench, 127 in symbols and -127 in symbols, f"no saturated symbol in {symbols}")
    expect(bench, bench.nav_count == len(packets),
           f"{bench.nav_count} packets seen, {len(packets)} expected")
    bench.check_counters()
    bench.check("integ_symbol_saturation")


@cocotb.test()
async def integ_parity_reason(dut):
    """A degraded dump takes a tracking slave to DEGRADED with reason 7 while its master enters
    TRACK from PULL_IN in the same job."""
    bench = await setup(dut, 60_000, replace(DIRECTED, freq_dumps=1))
    pair = Channel(bench, 30)
    pair.start()
    await bench.drain()
    for _ in range(20):
        job = await chosen_dump(pair, loop_result())
        if job.outcome.master.valid and job.outcome.slave.valid:
            break
    expect(bench, job.outcome.slave.state == im.SL_TRACK, "the slave did not reach TRACK")

    # Restart the master alone with single dumps and return to the pair's generation, which
    # leaves the slave's entry in TRACK and the master in PULL_IN with phase and frequency lock
    generation = pair.generation
    pair.pair = False
    await chosen_dump(pair, loop_result(), generation=(generation + 1) & 0xF)
    job = await chosen_dump(pair, loop_result(), generation=generation)
    pair.pair = True
    expect(bench, job.outcome.master.state == im.CH_PULL_IN, "the master is not in PULL_IN")

    # Degraded pair dump
    start = len(bench.popped)
    job = await chosen_dump(pair, loop_result(), degraded=1)
    found = events_of(bench, start, {im.EV_STATE})
    want = [(im.EV_STATE, 30, 0x900 | im.CH_PULL_IN << 4 | im.CH_TRACK),
            (im.EV_STATE, 31, 0x700 | im.SL_TRACK << 4 | im.SL_DEGRADED)]
    expect(bench, found == want, f"STATE events {[hex(ev[2]) for ev in found]}, expected "
           f"{[hex(ev[2]) for ev in want]}")
    status = await pair.status(slave=True)
    expect(bench, status["state"] == im.SL_DEGRADED and not status["valid"],
           f"slave status {status}")
    bench.check_counters()
    bench.check("integ_parity_reason")


CN0_POINTS = (30, 35, 40, 45, 50)
CN0_PERIODS = (1, 20)
CN0_SLOTS_PER_POINT = 4
CN0_ROUNDS = 420
CN0_FIRST_READ = 160
CN0_READ_EVERY = 10
CN0_BIAS_LIMIT = 1.0


@cocotb.test()
async def integ_cn0_accuracy(dut):
    """C/N0 readings of singles fed with noisy prompts at a known C/N0, 30 to 50 dB-Hz at 1 and
    20 periods. The mean error of every point must stay within 1 dB."""
    bench = await setup(dut, cycles=4_000_000, thresholds=im.DEFAULT_THRESHOLDS)
    rng = random.Random(cocotb.RANDOM_SEED)

    # Four singles per point, each with its own noise; sigma grows with the integration
    cases = []
    slot = 0
    for periods in CN0_PERIODS:
        for cn0 in CN0_POINTS:
            for _ in range(CN0_SLOTS_PER_POINT):
                channel = Channel(bench, slot, pair=False)
                channel.start(periods=periods)
                samples = PERIOD * periods
                sigma = 1000.0 * math.sqrt(periods)
                amplitude = sigma * math.sqrt(2 * 10 ** (cn0 / 10) * samples / 20.46e6)
                cases.append({"channel": channel, "periods": periods, "cn0": cn0,
                              "samples": samples, "sigma": sigma, "amplitude": amplitude,
                              "readings": []})
                slot += 2
    await bench.drain()

    for number in range(CN0_ROUNDS):
        for case in cases:
            channel = case["channel"]
            channel.index = (channel.index + case["samples"] - PERIOD) & ((1 << 48) - 1)
            i = int(round(case["amplitude"] + rng.gauss(0.0, case["sigma"])))
            q = int(round(rng.gauss(0.0, case["sigma"])))
            bench.submit(channel.make(prompt_i=i, prompt_q=q, early_i=i // 2, early_q=q // 2,
                                      late_i=i // 2, late_q=q // 2, periods=case["periods"],
                                      samples=case["samples"]))
        await bench.drain(extra=8)
        if number >= CN0_FIRST_READ and number % CN0_READ_EVERY == 0:
            for case in cases:
                status = await case["channel"].status()
                case["readings"].append(status["cn0"] / 256)

    lines = ["C/N0 estimator against truth, measured by make test BENCH=integ "
             "TESTCASE=integ_cn0_accuracy", "",
             f"{CN0_SLOTS_PER_POINT} singles a point, readings every {CN0_READ_EVERY} dumps from "
             f"dump {CN0_FIRST_READ} to {CN0_ROUNDS}, default threshold words",
             "periods  truth dB-Hz  mean error dB  RMS error dB  lowest  highest"]
    failures = []
    for periods in CN0_PERIODS:
        for cn0 in CN0_POINTS:
            readings = [r for case in cases if case["periods"] == periods and case["cn0"] == cn0
                        for r in case["readings"]]
            errors = [r - cn0 for r in readings]
            mean = sum(errors) / len(errors)
            rms = math.sqrt(sum(e * e for e in errors) / len(errors))
            lines.append(f"{periods:7d}  {cn0:11d}  {mean:+13.2f}  {rms:12.2f}  {min(readings):6.2f}"
                         f"  {max(readings):7.2f}")
            if abs(mean) > CN0_BIAS_LIMIT:
                failures.append(f"{periods} periods at {cn0} dB-Hz: mean error {mean:+.2f} dB")
    dut._log.info(write_results("cn0", lines))
    bench.check("integ_cn0_accuracy")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def integ_table_parity(dut):
    """A bit flipped in a status entry, an epoch copy or a lock row: the word reads as never
    written, the part restarts or its row resets, a STATE_PARITY event is queued and the
    failure is counted."""
    bench = await setup(dut)
    pair = Channel(bench, 40)
    pair.start()
    await bench.drain()
    await to_track(pair, phase=0.01)

    def parity_events(start):
        return [ev for ev in events_of(bench, start) if ev[0] == im.EV_STATE_PARITY]

    def counts():
        seen = bench.counters()
        return seen["parity_count"], seen["lock_parity_count"]

    # The master's entry restarts the pair; the old state in its STATE event reads 0
    start = len(bench.popped)
    bench.flip("status", 40)
    job = await pair.dump(phase=0.01)
    expect(bench, parity_events(start) == [(im.EV_STATE_PARITY, 40, 0)],
           f"master entry: parity events {parity_events(start)}")
    expect(bench, job.outcome.master.state == im.CH_PULL_IN, "master entry: no restart")
    states = [ev for ev in events_of(bench, start, (im.EV_STATE,)) if ev[1] == 40]
    expect(bench, states == [(im.EV_STATE, 40, 0x201)], f"master entry: state events {states}")
    expect(bench, counts() == (1, 0), f"master entry: counts {counts()}")
    await to_track(pair, phase=0.01)

    # The slave's entry restarts the slave alone
    start = len(bench.popped)
    bench.flip("status", 41, bit=20)
    job = await pair.dump(phase=0.01)
    expect(bench, parity_events(start) == [(im.EV_STATE_PARITY, 41, 0)],
           f"slave entry: parity events {parity_events(start)}")
    expect(bench, job.outcome.master.state == im.CH_TRACK
           and job.outcome.slave.state == im.SL_WAIT_MASTER, "slave entry: wrong restart")
    expect(bench, counts() == (2, 0), f"slave entry: counts {counts()}")
    await to_track(pair, phase=0.01)

    # Lock rows reset and the parts go on in their states
    for slot, bit in ((40, 7), (41, 9)):
        start = len(bench.popped)
        before = counts()
        bench.flip("row", slot, bit=bit)
        job = await pair.dump(phase=0.01)
        expect(bench, parity_events(start) == [(im.EV_STATE_PARITY, slot, 0)],
               f"row {slot}: parity events {parity_events(start)}")
        expect(bench, counts() == (before[0], before[1] + 1), f"row {slot}: counts {counts()}")
        expect(bench, job.outcome.master.state == im.CH_TRACK, f"row {slot}: master left TRACK")
    await to_track(pair, phase=0.01)

    # An epoch, then a job after it, so the slave's status as of the epoch is its copy
    bench.epoch(pair.index + 100)
    await bench.drain()
    await pair.dump(phase=0.01)
    before = counts()
    bench.flip("copy", 41, bit=11)
    bench.meas_request(41)
    await bench.drain()
    seen = bench.meas_results[-1][1]
    expect(bench, seen["state"] == 0 and seen["valid"] == 0 and seen["slip_count"] == 0,
           f"failed copy reads {seen}")
    expect(bench, counts() == (before[0] + 1, before[1]), f"copy read: counts {counts()}")

    # A failed live entry reads as zeros to the host and is not counted there
    before = counts()
    bench.flip("status", 40, bit=30)
    status = await pair.status()
    expect(bench, status["state"] == 0 and status["cn0"] == 0, f"host reads {status}")
    expect(bench, counts() == before, f"host read: counts {counts()}")
    job = await pair.dump(phase=0.01)
    expect(bench, job.outcome.master.state == im.CH_PULL_IN, "live entry: no restart")
    bench.check_counters()
    bench.check("integ_table_parity")


@cocotb.test()
async def integ_slave_degraded_master_track(dut):
    """A degraded dump while master and slave track: the master goes DEGRADED with reason 7 and
    the slave follows it to WAIT_MASTER with reason 6 in the same job, invalid and with no slip.
    When the master recovers, the slave seeds and tracks again."""
    bench = await setup(dut, 80_000, replace(DIRECTED, freq_dumps=1))
    pair = Channel(bench, 34)
    pair.start()
    await bench.drain()
    for _ in range(20):
        job = await chosen_dump(pair, loop_result())
        if job.outcome.master.valid and job.outcome.slave.valid:
            break
    expect(bench, job.outcome.slave.state == im.SL_TRACK, "the slave did not reach TRACK")

    start = len(bench.popped)
    job = await chosen_dump(pair, loop_result(), degraded=1)
    found = events_of(bench, start, {im.EV_STATE, im.EV_SLIP})
    want = [(im.EV_STATE, 34, 0x700 | im.CH_TRACK << 4 | im.CH_DEGRADED),
            (im.EV_STATE, 35, 0x600 | im.SL_TRACK << 4 | im.SL_WAIT_MASTER)]
    expect(bench, found == want, f"events {[(ev[1], hex(ev[2])) for ev in found]}, expected "
           f"{[(ev[1], hex(ev[2])) for ev in want]}")
    status = await pair.status(slave=True)
    expect(bench, status["state"] == im.SL_WAIT_MASTER and not status["valid"],
           f"slave status {status}")

    # RECOVER_DUMPS 3 brings the master back, then the slave seeds and passes its lock test
    start = len(bench.popped)
    for _ in range(12):
        job = await chosen_dump(pair, loop_result())
    states = [(ev[1], ev[2] & 0x7) for ev in events_of(bench, start, {im.EV_STATE})]
    want = [(34, im.CH_TRACK), (35, im.SL_SEED), (35, im.SL_TRACK)]
    expect(bench, states == want, f"recovery states {states}, expected {want}")
    slips_seen = [ev for ev in events_of(bench, start) if ev[0] == im.EV_SLIP]
    expect(bench, slips_seen == [(im.EV_SLIP, 35, im.CAUSE_RESEED)],
           f"slips {slips_seen}, expected the seed step's only")
    expect(bench, job.outcome.slave.valid, "the slave is not valid again")
    bench.check_counters()
    bench.check("integ_slave_degraded_master_track")


@cocotb.test()
async def integ_epoch_adjust_edge(dut):
    """A 4-period single with bits of 4 periods takes the epoch adjust of its bit sync once. The lane's
    shortened dump that follows, with the periods it holds, ends on a bit edge, every later adjust is
    0, and every stored symbol is one data bit."""
    bench = await setup(dut, 120_000, replace(DIRECTED, bit_periods=4, bit_edges=2))
    single = Channel(bench, 24, pair=False)
    single.start(periods=4)
    await bench.drain()
    configured = 4
    strength = 6000

    # Bit j covers code periods 4j to 4j + 3, and the first dump ends one period after an edge
    rng = random.Random(cocotb.RANDOM_SEED)
    bits = [1, -1, 1] + [rng.choice((1, -1)) for _ in range(40)]
    period = 4
    single.index += PERIOD * period

    # The lane's rule: one-period dumps until an update sets full_periods, then the configured
    # integration less the update's epoch adjust, counted from the dump the update answers
    length = 1
    long_dumps = []
    switch = None
    later_adjusts = []
    packets = []
    while period < 4 * (len(bits) - 2):
        prompt = strength * sum(bits[q // 4] for q in range(period, period + length))
        single.index += PERIOD * (length - 1)
        job = await chosen_dump(single, loop_result(mag=30000), prompt_i=prompt, periods=length,
                                samples=PERIOD * length)
        packets += job.outcome.nav
        if length > 1 or switch is not None:
            long_dumps.append((period, length, bits[period // 4]))
        period += length
        update = job.outcome.update
        expect(bench, update is not None, f"no update for the dump ending at period {period}")
        if update is None:
            break
        if update["full_periods"] and switch is None:
            switch = (period, update["epoch_adjust"])
        elif switch is not None:
            later_adjusts.append(update["epoch_adjust"])
        length = configured - update["epoch_adjust"] if update["full_periods"] else 1

    # A restart sends the open packet
    single.start(periods=4)
    await bench.drain()
    job = await chosen_dump(single, loop_result(mag=30000), prompt_i=strength)
    packets += job.outcome.nav

    dut._log.info(f"switch at period {switch}, {len(long_dumps)} long dumps, {len(packets)} packets, "
                  f"adjusts after the switch {later_adjusts}")
    expect(bench, switch is not None and switch[1] == switch[0] % 4,
           f"switch (period, adjust) {switch}, the adjust of the bit phase expected")
    expect(bench, len(later_adjusts) >= 8 and not any(later_adjusts),
           f"adjusts after the switch {later_adjusts}, all 0 expected")
    ends = [start + count for start, count, _ in long_dumps]
    expect(bench, ends and all(end % 4 == 0 for end in ends),
           f"integrations after the switch end at periods {ends}, bit edges expected")
    symbols = [symbol for packet in packets for symbol in packet["symbols"]]
    signs = [(symbol > 0) - (symbol < 0) for symbol in symbols]
    wanted = [bit for _, _, bit in long_dumps]
    expect(bench, signs == wanted, f"symbol signs {signs}, data bits {wanted}")
    expect(bench, bench.nav_count == len(packets),
           f"{bench.nav_count} packets seen, {len(packets)} expected")
    bench.check_counters()
    bench.check("integ_epoch_adjust_edge")


@cocotb.test()
async def integ_odd_slot_commits(dut):
    """A pair commit and a commit of its odd slot alone, in both orders. The odd slot runs as a
    single on the sets, integration and sync fields of its own commit, and as a slave on the band
    of the pair's second config."""
    bench = await setup(dut)

    # Own SINGLE commit to slot 13, then a pair commit 12/13 whose slave config differs in every
    # chain field
    own = slot_config(im.ROLE_SINGLE, 0, 1, 3, 4)
    bench.commit(commit_fields(13, own))
    slave = slot_config(im.ROLE_SLAVE, 1, 4, 2, 7, sec_enable=1, sec_index=2)
    bench.commit(commit_fields(12, slot_config(im.ROLE_MASTER, 1, 1, 5, 6), slave))
    bench.set_corr(13, role=im.ROLE_SINGLE)
    await bench.drain()

    single = Channel(bench, 13, pair=False, index=3000)
    single.generation = bench.corr_generation[13]
    job = await to_track(single, phase=0.005)
    jobs = [job]
    for _ in range(2):
        jobs.append(await single.dump(phase=0.005))
    sets = [job.dut_mode[2:] for job in jobs]
    expect(bench, all(found == (3, 4) for found in sets), f"single 13 ran on sets {sets}")
    expect(bench, jobs[-1].dut_mode[0] == lm.LOOP_TRACK and jobs[-1].outcome.master.valid,
           f"single 13 is not tracking on one period: mode {jobs[-1].dut_mode[0]}")

    # Pair commit 12/13 with the slave on band 1, then OFF on band 0 to slot 13 alone. Slot 13
    # ends as the slave, so the check must see band 1 against pair 1's band 0.
    bench.set_band_ratio(slips.band_ratio_word(slips.L5_HZ, slips.L1_HZ))
    bench.set_partner(1, 6)
    low = Channel(bench, 2, band=0)
    low.start()
    bench.commit(commit_fields(12, slot_config(im.ROLE_MASTER, 1, 1, 5, 6),
                               slot_config(im.ROLE_SLAVE, 1, 1, 2, 7)))
    bench.commit(commit_fields(13, slot_config(im.ROLE_OFF, 0, 2, 1, 1), start=0))
    bench.set_corr(13, role=im.ROLE_SLAVE)
    await bench.drain()

    pair = Channel(bench, 12, band=1, index=1100)
    pair.generation = bench.corr_generation[12]
    await to_track(low, phase=0.01)
    job = await to_track(pair, phase=0.01)
    expect(bench, job.dut_mode[2:] == (5, 6), f"pair 12 ran on sets {job.dut_mode[2:]}")

    cycle = 1 << 32
    phases = [0, 0]
    verdicts = []
    for jump in (0, 0, 0, cycle):
        await low.dump(phase=0.01)
        await pair.dump(phase=0.01)
        phases = [phases[0] + cycle * 2, phases[1] + int(cycle * 2 * 1575.42 / 1176.45) + jump]
        bench.epoch(max(low.index, pair.index) + 100)
        bench.band([(3, phases[0]), (13, phases[1])])
        await bench.drain()
        verdicts.append(bench.verdicts[-1])
    want = [0, 0, 0, (1 << 3) | (1 << 13)]
    expect(bench, verdicts == want, f"verdicts {[hex(v) for v in verdicts]}, expected "
           f"{[hex(v) for v in want]}")
    bench.check_counters()
    bench.check("integ_odd_slot_commits")

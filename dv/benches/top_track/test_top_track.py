"""Slips, blockage, the between-band check and navigation symbols at the top, against the chain model and truth."""

from dataclasses import replace

import cocotb
import numpy as np

from bk_model import chain, integ, lane, records
from bk_model import scenario as scenario_module
from bk_model import loop as lm
from bk_model.signal import SPEED_OF_LIGHT
from chain_env import (LoopPlan, coefficient_words, compare_records, hz_word, memory_code_words, pair_setup,
                       record_invariants, reg, report, word_streams, wrap_signed)
from track_env import (CN0_BLOCKAGE_RUN, EPOCH_PERIOD, FRAME_CYCLES, MEAS_BASE, NAV_BASE, PERIOD,
                       SAMPLE_RATE, SLOTS_PER_LANE, Pair, TrackRun, compare_events, default_thresholds, decode, health,
                       make_scenario, model_check, nav_symbols, nav_words, ring_records, seed_of,
                       short_code_thresholds, start_bench, start_pairs, state_changes)

STRONG_CN0 = 65.0

# A locked slave stays well inside this of truth, modulo whole cycles, and a slip leaves it. The 0.02
# cycle RMS target needs 1,000 dumps after lock, far more than these runs have after the seed step.
RELATIVE_LOCK_LIMIT = 0.1


def dump_snr(cn0):
    return 10 ** (cn0 / 10) * PERIOD / SAMPLE_RATE


async def finish_run(tb, run, until):
    """Waits, then reads the rings and events and runs the model; returns what every test checks."""
    await tb.wait_until(until)
    errors = await health(tb)
    events = await tb.firmware.pop_events(limit=256)
    found = await ring_records(tb, records.RING_MEAS, MEAS_BASE)
    model, log, last, model_errors = await model_check(tb, run)
    errors += model_errors + compare_records(found, model.records, last)
    errors += compare_events(events, model.events, last - 64)
    decoded = decode(found)
    errors += record_invariants(decoded, 2 * len(run.pairs), run.epoch_period)[0]
    return errors, events, decoded, model, log, last


def first_track(changes):
    """Sample index of the first change into TRACK, or None."""
    return next((index for index, _, new, _ in changes if new == integ.SL_TRACK), None)


def relative_error(run, decoded, slave, band, after):
    """RMS and largest error of the slave's relative phase against truth, modulo whole cycles."""
    valid = [record for record in decoded if record.slot == slave and record.valid and record.index > after]
    if not valid:
        return None, None, 0
    indices = np.array([record.index for record in valid])
    relative = np.array([record.rel_phase for record in valid], dtype=float) / 2 ** 32
    error = relative - run.scenario.relative_phase(indices - run.lag, band)
    error -= np.round(error)
    return float(np.sqrt(np.mean(error ** 2))), float(np.max(np.abs(error))), len(valid)


def slip_moment(start, length, cycles):
    """Sample at which a ramp has moved the phase by half a cycle."""
    return start + int(round(length * min(1.0, 0.5 / abs(cycles))))


# Slips

SLIP_SIZES = (0.5, -1.0, 2.0, -3.0)
SLIP_LIMIT_SIZES = (1.0, 1.25, -1.25, 0.25)
SLIP_MASTER_SIZES = (1.0, -2.0)
SLIP_PER_DUMP = 0.3
SLIP_LIMIT_RANGE_RATE = -627.7


async def load_short_sets(tb, run):
    """The pull-in and tracking sets of the loop specification for the short code, before the start."""
    for pair in run.pairs:
        band = run.scenario.meta["bands"][pair.band]
        length = run.scenario.code(pair.band)["length"]
        design = lm.LoopDesign(integration=length / band["code_rate"], chip_rate=band["code_rate"],
                               carrier=band["carrier_hz"], **lm.PULL_IN_DESIGNS["short"])
        pull = lm.coefficient_set(design)
        track = lm.tracking_twin(pull)
        await tb.firmware.load_coefficients(2 * pair.band, pull)
        await tb.firmware.load_coefficients(2 * pair.band + 1, track)
    now = int(tb.dut.frame_index.value)
    assert now + 256 < run.start, f"the sets were loaded at sample {now}, too close to the start at {run.start}"


async def slip_run(dut, name, sizes, required=lambda cycles: True, antenna=1, spacing=10_000, first=25_000,
                   range_rate=None, short_sets=False):
    """Slips of the given sizes on one antenna of a tracking pair, apart by clean dumps.

    Every slip for which `required` holds must be caught within two epochs: flagged for a slip on
    the secondary antenna, and flagged or invalid for one on the master's antenna, where the master
    may leave TRACK first and take the slave out of TRACK without a slip. The other slips are
    still compared with the model like every record, and their outcome is written to the results.
    With short_sets the pair runs on the short-code sets of the loop specification's pull-in.
    """
    tail = 8_000
    slips = []
    for number, cycles in enumerate(sizes):
        length = 0 if abs(cycles) < 1 else int(abs(cycles) / SLIP_PER_DUMP * PERIOD)
        slips.append((first + number * spacing, length, cycles, 1, antenna))
    samples = first + len(slips) * spacing + tail
    tb = await start_bench(dut, samples + 30_000, name)
    scenario = make_scenario(name, STRONG_CN0, samples + 4000, slips=slips, range_rate=range_rate)
    thresholds = default_thresholds()
    run = await start_pairs(tb, scenario, [1], STRONG_CN0, thresholds)
    if short_sets:
        await load_short_sets(tb, run)
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)
    slave = run.pairs[0].slave

    # Each slip flagged from its start to the second epoch after its half-cycle moment
    lines = []
    slave_records = [record for record in decoded if record.slot == slave]
    slave_slips = [item["index"] for item in events if item["kind"] == integ.EV_SLIP and item["slot"] == slave]
    outcomes = []
    for start, length, cycles, _, _ in slips:
        onset = start + run.lag
        moment = slip_moment(start, length, cycles) + run.lag
        before = [record for record in slave_records if record.index < onset]
        after = [record for record in slave_records if record.index >= moment][:2]
        tracking = bool(before) and before[-1].valid

        # The innovation test can fire before the half-cycle moment (at 0.25 cycle of error). Such
        # an early record counts only with a SLIP event of the slave from a dump after the start,
        # so a flag from the clean dumps before it cannot pass for this slip.
        early = [record for record in slave_records if onset <= record.index < moment]
        early_hit = any(record.slip and any(onset <= index <= record.index for index in slave_slips)
                        for record in early)
        hit = early_hit or any(record.slip or (antenna == 0 and not record.valid) for record in after)
        lines.append(f"slip of {cycles:+} cycles at sample {moment}: pair tracking {tracking}, epochs before "
                     f"the moment {[(record.index, record.slip, record.valid) for record in early]}, epochs "
                     f"{[(record.index, record.slip, record.valid) for record in after]}, flagged {hit}")
        if not tracking:
            errors.append(f"the slave was not valid before the slip of {cycles} cycles at {moment}")
            continue
        outcomes.append((cycles, hit))
        if not hit and required(cycles):
            errors.append(f"the slip of {cycles} cycles at sample {moment} was not flagged within two epochs")

    # Clean intervals: valid at both ends and no ramp inside
    def ramp_inside(low, high):
        return any(low - PERIOD < start + run.lag + length and start + run.lag <= high
                   for start, length, _, _, _ in slips)

    clean = [record for previous, record in zip(slave_records, slave_records[1:])
             if previous.valid and record.valid and not ramp_inside(previous.index, record.index)]
    false_flags = [record.index for record in clean if record.slip]
    dump_indices = [dump["index"] for dump in log.dumps if dump["slot"] == run.pairs[0].master]
    clean_dumps = sum(1 for record in clean for index in dump_indices
                      if record.index - EPOCH_PERIOD < index <= record.index)
    if false_flags:
        errors.append(f"slip flags in clean epochs {false_flags}")
    if len(clean) < 10:
        errors.append(f"only {len(clean)} clean valid epochs")
    whole = [hit for cycles, hit in outcomes if abs(cycles) >= 1]
    lines.append(f"slips of one cycle or more flagged within two epochs: {sum(whole)} of {len(whole)}")
    lines.append(f"all slips on a tracking pair flagged: {sum(hit for _, hit in outcomes)} of {len(outcomes)}")
    lines.append(f"clean: {len(clean)} epochs, {clean_dumps} slave dumps in TRACK, {len(false_flags)} flagged")
    tb.write_result(f"{name}.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


@cocotb.test()
async def slip_sizes(dut):
    """Slips of half a cycle to three cycles on the secondary antenna of a tracking pair, and clean dumps."""
    await slip_run(dut, "slip_sizes", SLIP_SIZES)


@cocotb.test()
async def slip_limit(dut):
    """Slips at the one-cycle limit of the slip target and just above it, and a quarter-cycle step below it."""
    # The satellite keeps the range rate that this seed gives a 73,000-sample run, -627.7 m/s (2.46 kHz
    # on band 1), where the start epochs cover little of the Costas half cycle. The first slip waits
    # for the pull-in.
    await slip_run(dut, "slip_limit", SLIP_LIMIT_SIZES, required=lambda cycles: abs(cycles) >= 1,
                   first=45_000, range_rate=SLIP_LIMIT_RANGE_RATE, short_sets=True)


@cocotb.test()
async def slip_master_antenna(dut):
    """Slips of one and two cycles on the master's antenna: the slave's relative phase is flagged or invalid."""
    await slip_run(dut, "slip_master_antenna", SLIP_MASTER_SIZES, antenna=0, spacing=20_000)


@cocotb.test()
async def half_cycle_wrap(dut):
    """A relative phase held at half a cycle for the whole run: the slave locks, stays valid and never slips."""
    samples = 70_000
    tb = await start_bench(dut, samples + 30_000, "half_cycle_wrap")
    scenario = make_scenario("half_cycle_wrap", STRONG_CN0, samples + 4000, baseline=0.0, yaw_rate=0.0,
                             relative_offset=0.5)
    run = await start_pairs(tb, scenario, [1], STRONG_CN0, short_code_thresholds(dump_snr(STRONG_CN0)))
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)
    slave = run.pairs[0].slave

    changes = state_changes(events, slave)
    settled = first_track(changes)
    lines = [f"slave state changes (sample, old, new, reason): {changes}"]
    if settled is None:
        errors.append("the slave never reached TRACK")
    else:
        later = [change for change in changes if change[0] > settled]
        slips = [item for item in events if item["kind"] == integ.EV_SLIP and item["index"] > settled]
        flagged = [record.index for record in decoded if record.slot == slave and record.index > settled
                   and record.slip]
        invalid = [record.index for record in decoded if record.slot == slave
                   and record.index > settled + EPOCH_PERIOD and not record.valid]
        if later or slips or flagged or invalid:
            errors.append(f"after TRACK at {settled}: state changes {later}, SLIP events {slips}, "
                          f"flagged epochs {flagged}, invalid epochs {invalid}")
        rms, largest, count = relative_error(run, decoded, slave, 1, settled)
        phases = [record.rel_phase / 2 ** 32 for record in decoded if record.slot == slave and record.valid]
        lines.append(f"valid slave epochs {count}, relative phase error {rms} cycle RMS, largest {largest}, "
                     f"relative phase from {min(phases, default=0):.4f} to {max(phases, default=0):.4f} cycle")
        if count < 20 or largest is None or largest > RELATIVE_LOCK_LIMIT:
            errors.append(f"relative phase error up to {largest} cycle over {count} epochs")
    tb.write_result("half_cycle_wrap.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


@cocotb.test()
async def blockage_short(dut):
    """A 1 ms blockage of antenna 1: the slave is invalid from its first blocked dump and back within 30 dumps."""
    block_start, block_samples = 30_000, 20_460
    samples = block_start + block_samples + 36 * PERIOD + 3000
    tb = await start_bench(dut, samples + 30_000, "blockage_short")
    scenario = make_scenario("blockage_short", CN0_BLOCKAGE_RUN, samples + 4000,
                             blockage=f"{block_samples / SAMPLE_RATE:.9f}",
                             blockage_start=f"{block_start / SAMPLE_RATE:.9f}")
    thresholds = default_thresholds()
    run = await start_pairs(tb, scenario, [1], CN0_BLOCKAGE_RUN, thresholds)
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)
    master, slave = run.pairs[0].master, run.pairs[0].slave

    blocked_from, blocked_to = scenario.blockage()
    blocked_from += run.lag
    blocked_to += run.lag
    dumps = sorted(dump["index"] for dump in log.dumps if dump["slot"] == master)
    first_blocked = next(index for index in dumps if index - PERIOD + 1 >= blocked_from)
    first_clear = next(index for index in dumps if index - PERIOD + 1 >= blocked_to)
    changes = state_changes(events, slave)
    before = [change for change in changes if change[0] < blocked_from]
    invalid = [change for change in changes if blocked_from <= change[0] and change[2] != integ.SL_TRACK]
    relocked = [change for change in changes if change[0] >= first_clear and change[2] == integ.SL_TRACK]
    lines = [f"blockage from sample {blocked_from} to {blocked_to}, first blocked dump {first_blocked}, "
             f"first clear dump {first_clear}", f"slave state changes: {changes}"]
    if not before or before[-1][2] != integ.SL_TRACK:
        errors.append("the slave was not in TRACK when the blockage began")
    if not invalid or invalid[0][0] > first_blocked:
        errors.append(f"the slave did not leave TRACK by its first blocked dump {first_blocked}")
    if not relocked:
        errors.append("the slave did not return to TRACK after the blockage")
    else:
        taken = (relocked[0][0] - first_clear) // PERIOD + 1
        lines.append(f"invalid from sample {invalid[0][0] if invalid else None}, back in TRACK at "
                     f"{relocked[0][0]}, clear dump {taken}")
        if taken > 30:
            errors.append(f"the slave took {taken} dumps to re-lock, limit 30")
    slave_records = [record for record in decoded if record.slot == slave]
    after_block = [record for record in slave_records if record.index >= first_blocked]
    if not after_block or after_block[0].valid:
        errors.append("the first record after the first blocked dump shows the slave valid")
    tb.write_result("blockage_short.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


# Pull-in at a point of the loop bench's sweep

PULL_IN_DOPPLER = -5000.0
TRACK_WITHIN_DUMPS = 100
SPEED_OF_LIGHT = 299_792_458.0


@cocotb.test()
async def pull_in_doppler(dut):
    """An L1 master at -5 kHz on the short-code sets reaches TRACK within 100 dumps, and its slave is valid."""
    samples = 80_000
    tb = await start_bench(dut, samples + 30_000, "pull_in_doppler")
    wavelength = SPEED_OF_LIGHT / 1575.42e6
    scenario = make_scenario("pull_in_doppler", CN0_BLOCKAGE_RUN, samples + 4000,
                             range_rate=-PULL_IN_DOPPLER * wavelength)
    run = await start_pairs(tb, scenario, [0], CN0_BLOCKAGE_RUN, default_thresholds())
    await load_short_sets(tb, run)
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)
    master, slave = run.pairs[0].master, run.pairs[0].slave

    band = scenario.meta["bands"][0]
    doppler = scenario.truth_at("carrier_freq", run.start - run.lag, 0, 0, 0) - band["if_hz"]
    master_changes = state_changes(events, master)
    slave_changes = state_changes(events, slave)
    entry = next((index for index, _, new, _ in master_changes if new == integ.CH_TRACK), None)
    dumps = sorted(dump["index"] for dump in log.dumps if dump["slot"] == master)
    lines = [f"Doppler {doppler:.1f} Hz at the start, master state changes {master_changes}",
             f"slave state changes {slave_changes}"]
    if abs(doppler - PULL_IN_DOPPLER) > 5.0:
        errors.append(f"the scenario's Doppler is {doppler:.1f} Hz, not {PULL_IN_DOPPLER} Hz")
    if entry is None:
        errors.append(f"the master never reached TRACK in {len(dumps)} dumps")
    else:
        taken = sum(1 for index in dumps if index <= entry)
        valid = [record.index for record in decoded if record.slot == slave and record.valid and record.index > entry]
        lines.append(f"master in TRACK after dump {taken}, limit {TRACK_WITHIN_DUMPS}; {len(valid)} valid slave "
                     f"records after it")
        if taken > TRACK_WITHIN_DUMPS:
            errors.append(f"the master took {taken} dumps to reach TRACK, limit {TRACK_WITHIN_DUMPS}")
        if not valid or first_track(slave_changes) is None:
            errors.append("the slave was never valid after the master reached TRACK")
    tb.write_result("pull_in_doppler.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


# Between-band check

BAND_TOL_TIGHT = 1638


async def band_pairs(tb, scenario):
    """An L1 pair (band 0, slots 0 and 1) and an L5 pair (band 1, slots 2 and 3), partners of each other."""
    carriers = [band["carrier_hz"] for band in scenario.meta["bands"]]
    ratio = int(round(carriers[1] / carriers[0] * 2 ** 30))
    await tb.set_partner(0, 1)
    await tb.set_band_ratio(ratio)
    return ratio


@cocotb.test()
async def band_check_slip(dut):
    """A one-cycle slip on the L5 slave is flagged on L5, and its re-seed never flags the healthy L1 slave."""
    ramp_start = 55_000
    ramp_samples = int(1 / SLIP_PER_DUMP * PERIOD)
    samples = ramp_start + ramp_samples + 12_000
    tb = await start_bench(dut, samples + 30_000, "band_check_slip")
    scenario = make_scenario("band_check_slip", STRONG_CN0, samples + 4000,
                             slips=[(ramp_start, ramp_samples, 1.0, 1)])
    await band_pairs(tb, scenario)
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    thresholds.band_tol = BAND_TOL_TIGHT
    run = await start_pairs(tb, scenario, [0, 1], STRONG_CN0, thresholds)
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)

    moment = slip_moment(ramp_start, ramp_samples, 1.0) + run.lag
    healthy = state_changes(events, 1)
    slipped = state_changes(events, 3)
    settled = first_track(healthy)
    lines = [f"slip on L5 at sample {moment}", f"L1 slave state changes: {healthy}",
             f"L5 slave state changes: {slipped}"]
    if settled is None or settled > moment or first_track(slipped) is None or first_track(slipped) > moment:
        errors.append("both slaves must be in TRACK before the slip")
    else:
        after = [record for record in decoded if record.slot == 3 and record.index >= moment][:2]
        flagged_l5 = any(record.slip for record in after)
        healthy_flags = [record.index for record in decoded if record.slot == 1 and record.index > settled
                         and (record.slip or not record.valid)]
        band_slips = [item for item in events if item["kind"] == integ.EV_SLIP and (item["detail"] & 0xF) == 2]
        left = [change for change in healthy if change[0] > settled]
        lines.append(f"L5 epochs after the slip {[(record.index, record.slip) for record in after]}; L1 flagged "
                     f"or invalid epochs {healthy_flags}; between-band SLIP events {band_slips}")
        reseeded = [change for change in slipped if change[0] >= moment and change[2] == integ.SL_SEED]
        back = [change for change in slipped if reseeded and change[0] > reseeded[0][0]
                and change[2] == integ.SL_TRACK]
        lines.append(f"L5 slave re-seeded at {reseeded[0][0] if reseeded else None}, "
                     f"back in TRACK at {back[0][0] if back else None}")
        if not flagged_l5:
            errors.append("the L5 slip was not flagged within two epochs")
        if not back:
            errors.append("the L5 slave did not re-seed and return to TRACK, so the run shows no re-seed")
        if healthy_flags or band_slips or left:
            errors.append("the healthy L1 slave was flagged, left TRACK or saw a between-band slip")
    tb.write_result("band_check_slip.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


@cocotb.test()
async def band_check_coast(dut):
    """The L5 slave coasts through a blockage of its band and re-seeds; the L1 slave is never flagged."""
    block_start, block_samples = 52_000, 10_000
    samples = block_start + block_samples + 20_000
    tb = await start_bench(dut, samples + 30_000, "band_check_coast")
    scenario = make_scenario("band_check_coast", STRONG_CN0, samples + 4000,
                             blockage=f"{block_samples / SAMPLE_RATE:.9f}",
                             blockage_start=f"{block_start / SAMPLE_RATE:.9f}", blockage_bands="1")
    await band_pairs(tb, scenario)
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    thresholds.band_tol = BAND_TOL_TIGHT
    run = await start_pairs(tb, scenario, [0, 1], STRONG_CN0, thresholds)
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)

    block_from = block_start + run.lag
    healthy = state_changes(events, 1)
    coasting = state_changes(events, 3)
    settled = first_track(healthy)
    lines = [f"blockage of band 1 from sample {block_from}", f"L1 slave state changes: {healthy}",
             f"L5 slave state changes: {coasting}"]
    if settled is None or settled > block_from or first_track(coasting) is None \
            or first_track(coasting) > block_from:
        errors.append("both slaves must be in TRACK before the blockage")
    else:
        flagged = [record.index for record in decoded if record.slot == 1 and record.index > settled
                   and (record.slip or not record.valid)]
        band_slips = [item for item in events if item["kind"] == integ.EV_SLIP and (item["detail"] & 0xF) == 2]
        left = [change for change in healthy if change[0] > settled]
        degraded = [change for change in coasting if change[0] >= block_from and change[2] != integ.SL_TRACK]
        reseeded = [change for change in coasting if change[0] >= block_from and change[2] == integ.SL_SEED]
        back = [change for change in coasting if reseeded and change[0] > reseeded[0][0]
                and change[2] == integ.SL_TRACK]
        lines.append(f"L1 slave flagged or invalid epochs after TRACK: {flagged}; between-band SLIP events "
                     f"{band_slips}")
        if flagged or band_slips or left:
            errors.append("the healthy L1 slave was flagged, left TRACK or saw a between-band slip")
        if not degraded or not back:
            errors.append("the L5 slave did not leave TRACK in the blockage, re-seed and come back")
    tb.write_result("band_check_coast.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


BAND_STEP = 0.4
BAND_EPOCH_PERIOD = 16_384
INNOV_OFF = 0x7FFF
PLI_DROP_OFF = 0x8000


@cocotb.test()
async def band_check_step(dut):
    """A 0.4-cycle step on the L5 slave that only the between-band check can see: it flags both slaves."""
    step_at = 72_000
    samples = step_at + 2 * BAND_EPOCH_PERIOD + 6000
    tb = await start_bench(dut, samples + 30_000, "band_check_step")
    scenario = make_scenario("band_check_step", STRONG_CN0, samples + 4000, slips=[(step_at, 0, BAND_STEP, 1)])
    await band_pairs(tb, scenario)

    # The innovation and lock-drop tests are turned off, so the relative loop follows the step
    # without a slip of its own and the epoch-to-epoch phase change is left for the check.
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    thresholds.band_tol = BAND_TOL_TIGHT
    thresholds.innov = INNOV_OFF
    thresholds.pli_drop = PLI_DROP_OFF
    run = await start_pairs(tb, scenario, [0, 1], STRONG_CN0, thresholds, epoch_period=BAND_EPOCH_PERIOD)
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)

    moment = step_at + run.lag
    changes = {slave: state_changes(events, slave) for slave in (1, 3)}
    settled = max((first_track(changes[slave]) or moment) for slave in (1, 3))
    lines = [f"0.4-cycle step on the L5 slave at sample {moment}",
             f"L1 slave state changes: {changes[1]}", f"L5 slave state changes: {changes[3]}"]
    if any(first_track(changes[slave]) is None for slave in (1, 3)) or settled >= moment:
        errors.append("both slaves must be in TRACK before the step")
    else:
        slave_records = {slave: [record for record in decoded if record.slot == slave and record.index > settled]
                         for slave in (1, 3)}
        # The first record after TRACK can still carry the seed step's slip
        compared = [record.index for record in slave_records[3] if record.index < moment]
        early = [(record.slot, record.index) for slave in (1, 3) for record in slave_records[slave][1:]
                 if record.index < moment and (record.slip or not record.valid)]
        after = {slave: [record for record in slave_records[slave] if record.index >= moment][:2]
                 for slave in (1, 3)}
        flagged = {slave: [record.index for record in after[slave] if record.slip] for slave in (1, 3)}
        slips = [(item["slot"], item["detail"] & 0xF, item["index"]) for item in events
                 if item["kind"] == integ.EV_SLIP and item["index"] > settled]
        band_slips = {slave: [index for slot, cause, index in slips if slot == slave and cause == 2]
                      for slave in (1, 3)}
        own_slips = [item for item in slips if item[1] != 2]
        left = [(slave, change) for slave in (1, 3) for change in changes[slave] if change[0] > settled]
        lines.append(f"epochs of TRACK before the step: {len(compared)}; flagged or invalid before it: {early}")
        shown = {slave: [(record.index, record.slip, record.valid) for record in after[slave]] for slave in (1, 3)}
        lines.append(f"first two epochs after the step (index, slip, valid): L1 {shown[1]}, L5 {shown[3]}")
        lines.append(f"SLIP events after TRACK (slot, cause, index): {slips}")
        if len(compared) < 2:
            errors.append(f"only {len(compared)} epochs of TRACK before the step, so the check was not armed")
        if early:
            errors.append(f"records flagged or invalid before the step: {early}")
        for slave, band in ((1, "L1"), (3, "L5")):
            if not flagged[slave]:
                errors.append(f"the {band} slave's record carries no slip within two epochs of the step")
            if not band_slips[slave]:
                errors.append(f"no between-band SLIP event for the {band} slave")
        if flagged[1] and flagged[3] and flagged[1][0] != flagged[3][0]:
            errors.append(f"the two slaves were flagged in different epochs: {flagged[1][0]} and {flagged[3][0]}")
        if own_slips:
            errors.append(f"slips of the slaves' own tests, which are turned off: {own_slips}")
        if left:
            errors.append(f"a slave left TRACK: {left}")
    tb.write_result("band_check_step.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


# The first epoch waits for both slaves, whose masters start up to seven code periods apart. The
# wider relative loop follows more of the step within one epoch, so the moves stand well clear of
# BAND_TOL when the bands are read swapped.
JOIN_EPOCH_LEAD = 12 * PERIOD
JOIN_REL_BANDWIDTH = 200.0
POWER_DROP_OFF = 0x7FFF


async def join_pair_after_own(tb, run, pair):
    """Makes a running single a master: a pair commit, then an OFF commit of the odd slot on the other band.

    Both are written just after a dump of the single, so the odd slot takes its own commit at once
    while still OFF and the pair's SLAVE config at the next dump, and ends as a slave on the pair's band.
    """
    now = int(tb.dut.frame_index.value)
    dump = pair.setup.apply_index + (max(0, now - pair.setup.apply_index) // PERIOD + 1) * PERIOD
    await tb.wait_until(dump + 60)
    master = replace(pair.setup.master, role=lane.ROLE_MASTER)
    await tb.firmware.commit(pair.master, master, slave_config(pair), False, 0)
    await tb.firmware.commit(pair.slave, lane.SlotConfig(role=lane.ROLE_OFF, band=1 - pair.band), None, False, 0)
    written = int(tb.dut.frame_index.value)
    assert written < dump + PERIOD - 100, f"the commits of pair {pair.master} ended at {written}, too near its dump"
    return dump + PERIOD


@cocotb.test()
async def band_check_own_after_pair(dut):
    """Odd slots with an OFF commit on the other band after their pair commit are checked on the pair's band."""
    step_at = 72_000
    samples = step_at + 2 * BAND_EPOCH_PERIOD + 6000
    tb = await start_bench(dut, samples + 30_000, "band_check_own_after_pair")

    # One relative phase step of BAND_STEP L1 cycles, the same path length on L5
    ratio = scenario_module.BAND_CARRIERS[1] / scenario_module.BAND_CARRIERS[0]
    steps = {0: BAND_STEP, 1: BAND_STEP * ratio}
    scenario = make_scenario("band_check_own_after_pair", STRONG_CN0, samples + 4000,
                             slips=[(step_at, 0, steps[band], band) for band in (0, 1)])
    await band_pairs(tb, scenario)

    # The slaves' own tests are off. The step lands inside a dump, whose magnitude then drops far
    # below the mean, and it must not take a slave out of the check.
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    thresholds.band_tol = BAND_TOL_TIGHT
    thresholds.innov = INNOV_OFF
    thresholds.pli_drop = PLI_DROP_OFF
    thresholds.power_drop = POWER_DROP_OFF
    run = await start_pairs(tb, scenario, [0, 1], STRONG_CN0, thresholds, epoch_period=BAND_EPOCH_PERIOD,
                            rel_bandwidth=JOIN_REL_BANDWIDTH, epoch_lead=JOIN_EPOCH_LEAD,
                            master_changes={"role": lane.ROLE_SINGLE})

    # Both pairs formed at a dump, each odd slot's own commit written last
    joined = {}
    for pair in sorted(run.pairs, key=lambda item: item.setup.apply_index):
        joined[pair.slave] = await join_pair_after_own(tb, run, pair)
    assert max(joined.values()) < run.first_epoch, f"the slaves joined at {joined}, after the first epoch"
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)

    moment = step_at + run.lag
    changes = {slave: state_changes(events, slave) for slave in (1, 3)}
    settled = max((first_track(changes[slave]) or moment) for slave in (1, 3))
    lines = [f"pair dumps that take the SLAVE configs: {joined}",
             f"relative phase step at sample {moment}: {steps[0]} cycles on L1, {steps[1]:.4f} on L5",
             f"L1 slave state changes: {changes[1]}", f"L5 slave state changes: {changes[3]}"]
    if any(first_track(changes[slave]) is None for slave in (1, 3)) or settled >= moment:
        errors.append("both slaves must be in TRACK before the step")
    else:
        slave_records = {slave: [record for record in decoded if record.slot == slave and record.index > settled]
                         for slave in (1, 3)}
        compared = [record.index for record in slave_records[3] if record.index < moment]
        roles = sorted({(record.slot, record.role) for slave in (1, 3) for record in slave_records[slave]})
        flagged = [(record.slot, record.index) for slave in (1, 3) for record in slave_records[slave][1:]
                   if record.slip or not record.valid]
        band_slips = [(item["slot"], item["index"]) for item in events if item["kind"] == integ.EV_SLIP
                      and (item["detail"] & 0xF) == integ.CAUSE_BETWEEN_BAND]
        left = [(slave, change) for slave in (1, 3) for change in changes[slave] if change[0] > settled]
        lines.append(f"epochs of TRACK before the step: {len(compared)}; roles in the records {roles}")
        lines.append(f"flagged or invalid slave epochs after TRACK: {flagged}; between-band SLIP events {band_slips}")
        if len(compared) < 2:
            errors.append(f"only {len(compared)} epochs of TRACK before the step, so the check was not armed")
        if roles != [(1, lane.ROLE_SLAVE), (3, lane.ROLE_SLAVE)]:
            errors.append(f"the odd slots did not end as slaves: {roles}")
        if flagged or band_slips:
            errors.append("a slave was flagged or invalid, or saw a between-band slip, for a step that keeps "
                          "the band ratio")
        if left:
            errors.append(f"a slave left TRACK: {left}")

        # The moves keep the band ratio, and read with the bands swapped they would not
        phases = {slave: {record.index: record.rel_phase for record in slave_records[slave] if record.valid}
                  for slave in (1, 3)}
        indices = sorted(set(phases[1]) & set(phases[3]))
        kept, swapped = [], []
        for previous, current in zip(indices, indices[1:]):
            move = {slave: wrap_signed(phases[slave][current] - phases[slave][previous], 48) / 2 ** 32
                    for slave in (1, 3)}
            kept.append(abs(move[3] - ratio * move[1]) * 2 ** 16)
            swapped.append(abs(move[1] - ratio * move[3]) * 2 ** 16)
        lines.append(f"largest misfit over {len(kept)} epoch pairs, 2^-16 cycle: {max(kept, default=0):.0f} on the "
                     f"bands of the pair commits, {max(swapped, default=0):.0f} with the bands swapped "
                     f"(BAND_TOL {BAND_TOL_TIGHT})")
        if max(swapped, default=0) <= BAND_TOL_TIGHT:
            errors.append("the step is too small for swapped bands to flag it, so the test shows nothing")
    tb.write_result("band_check_own_after_pair.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


# Navigation symbols

def symbol_truth(run, values, count):
    """The generator's data bit in the middle of each symbol of a packet."""
    dumps = values["dumps_per_symbol"]
    ends = values["index"] + np.arange(count) * dumps * PERIOD
    middles = ends - dumps * PERIOD // 2 - run.lag
    rows = run.scenario.truth["sample"]
    bits = run.scenario.truth["data_bit"][:, 0]
    return bits[np.clip(np.searchsorted(rows, middles), 0, len(rows) - 1)]


async def wait_for_sync(tb, slot, flag, not_after, step=1000):
    """Polls the slot's status for a sync bit; returns the sample index at which it read set, or None."""
    await tb.firmware.write("SLOT_STATUS_INDEX", slot)
    while int(tb.dut.frame_index.value) < not_after:
        state = await tb.firmware.read("SLOT_STATUS_STATE")
        if state & reg(flag):
            return int(tb.dut.frame_index.value)
        await tb.wait_samples(step)
    return None


async def nav_test(dut, name, samples, scenario_options, thresholds, restart_after, master_changes=None,
                   secondary=None, symbols_after_sync=None):
    """A tracking pair whose master collects symbols; a restart closes the open packet.

    With symbols_after_sync the restart is placed, once the status shows secondary-code sync, so
    that exactly that many symbols end before it, and restart_after is the latest sync allowed.
    """
    tb = await start_bench(dut, samples + 30_000, name)
    scenario = make_scenario(name, STRONG_CN0, samples + 4000, **scenario_options)
    if secondary is not None:
        await tb.load_secondary(1, scenario.meta["satellites"][0]["secondary"][1])
    run = await start_pairs(tb, scenario, [1], STRONG_CN0, thresholds, nav_size=64,
                            master_changes=master_changes)
    pair = run.pairs[0]
    until = run.lag + samples

    # A restart with the same words closes the open packet short
    restart_at = run.start + restart_after
    if symbols_after_sync:
        synced = await wait_for_sync(tb, pair.master, "SLOT_SEC_SYNC", run.start + restart_after)
        assert synced is not None, f"no secondary-code sync by sample {run.start + restart_after}"
        restart_at = synced + symbols_after_sync * secondary * PERIOD + 2000
        until = restart_at + 3000
        assert until <= run.lag + samples, f"sync at {synced} leaves too few samples in the stream"
    await tb.wait_until(restart_at - 2000)
    await tb.firmware.commit(pair.master, pair.setup.master, pair.setup.slave, True, restart_at)
    errors, events, decoded, model, log, last = await finish_run(tb, run, until)

    found = await ring_records(tb, records.RING_NAV, NAV_BASE)
    expected = [packet for packet in run.nav_packets if packet["index"] + 2 * 256 < last]
    lines = [f"navigation packets: {len(found)} in the ring, {len(expected)} from the model"]
    if len(found) != len(expected):
        errors.append(f"{len(found)} navigation packets in the ring, the model sent {len(expected)}")
    if not expected:
        errors.append("the model sent no navigation packet, so the run shows nothing")
    mismatches = 0
    symbols_checked = 0
    polarity = None
    for number, (words, packet) in enumerate(zip(found, expected)):
        want = nav_words(packet)
        if words != want:
            errors.append(f"packet {number}: (seen, model) {[hex(w) for w in words]} {[hex(w) for w in want]}")
        values, symbols = nav_symbols(words)
        lines.append(f"packet {number}: index {values['index']}, slot {values['slot']}, {values['count']} symbols "
                     f"of {values['dumps_per_symbol']} dumps, bit sync {values['bit_sync']}, sec sync "
                     f"{values['sec_sync']}, symbols {symbols}")
        bits = symbol_truth(run, values, len(symbols))
        signs = np.sign(symbols)
        if polarity is None and len(symbols):
            polarity = int(signs[0] * bits[0])
        mismatches += int(np.sum(signs * bits * (polarity or 1) != 1))
        symbols_checked += len(symbols)
    lines.append(f"{symbols_checked} symbols against the generator's bits, {mismatches} differ "
                 f"(common sign {polarity})")
    if mismatches:
        errors.append(f"{mismatches} of {symbols_checked} symbols differ from the generator's data bits")
    if symbols_after_sync and symbols_checked < symbols_after_sync:
        errors.append(f"{symbols_checked} symbols in the ring, {symbols_after_sync} ended before the restart")
    status = await tb.firmware.read("IRQ_STATUS")
    if found and not status & reg("IRQ_NAV_RECORD"):
        errors.append(f"IRQ_STATUS 0x{status:x} lacks NAV_RECORD")
    tb.write_result(f"{name}.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


@cocotb.test()
async def nav_bit_sync(dut):
    """A data-modulated master with bits of 4 code periods: bit sync, then symbol packets in the ring."""
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    thresholds.bit_periods = 4
    thresholds.bit_edges = 6
    await nav_test(dut, "nav_bit_sync", 100_000, {"no_secondary": True, "bit_periods": 4}, thresholds,
                   restart_after=85_000)


@cocotb.test()
async def nav_secondary_10(dut):
    """A master with a software-loaded secondary code of 10 chips: code sync, then symbols of 10 periods."""
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    await nav_test(dut, "nav_secondary_10", 100_000, {"bit_periods": 10, "secondary_length": 10}, thresholds,
                   restart_after=85_000, master_changes={"sec_enable": 1, "sec_index": 1}, secondary=10)


@cocotb.test()
async def nav_secondary_128(dut):
    """A master with a secondary code of 128 chips: code sync, then symbols of 128 periods."""
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    await nav_test(dut, "nav_secondary_128", 300_000, {"bit_periods": 128, "secondary_length": 128},
                   thresholds, restart_after=280_000, master_changes={"sec_enable": 1, "sec_index": 1},
                   secondary=128)


@cocotb.test()
async def nav_secondary_128_short(dut):
    """A secondary code of 128 chips: code sync, then one whole symbol of 128 periods and a short packet."""
    # Sync needs a full window that ends with the code, so the code is started 100 chips in (with
    # the data edges moved along) to let the pair start near chip 110 and sync after about 145
    # dumps instead of up to 256.
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    options = {"bit_periods": 128, "secondary_length": 128, "secondary_offset": 100, "data_offset": -100}
    await nav_test(dut, "nav_secondary_128_short", 205_000, options, thresholds, restart_after=110_000,
                   master_changes={"sec_enable": 1, "sec_index": 1}, secondary=128, symbols_after_sync=1)


@cocotb.test()
async def data_edge_in_integration(dut):
    """Data bits of 2 periods with their edges a quarter into a period: the pair stays in TRACK and never slips."""
    samples = 70_000
    tb = await start_bench(dut, samples + 30_000, "data_edge_in_integration")
    scenario = make_scenario("data_edge_in_integration", STRONG_CN0, samples + 4000, no_secondary=True,
                             bit_periods=2, data_offset=0.25)
    run = await start_pairs(tb, scenario, [1], STRONG_CN0, short_code_thresholds(dump_snr(STRONG_CN0)))
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)
    master, slave = run.pairs[0].master, run.pairs[0].slave

    master_changes = state_changes(events, master)
    slave_changes = state_changes(events, slave)
    settled_master = next((index for index, _, new, _ in master_changes if new == integ.CH_TRACK), None)
    settled_slave = first_track(slave_changes)
    lines = [f"master state changes: {master_changes}", f"slave state changes: {slave_changes}"]

    # Dumps of the master that hold a bit edge, from truth
    rows = scenario.truth["sample"]
    bits = scenario.truth["data_bit"][:, 0]
    edge_dumps = 0
    for dump in log.dumps:
        if dump["slot"] != master:
            continue
        low = np.searchsorted(rows, dump["index"] - run.lag - PERIOD + 1)
        high = np.searchsorted(rows, dump["index"] - run.lag)
        if high < len(bits) and low <= high and len(set(bits[max(low - 1, 0):high + 1].tolist())) > 1:
            edge_dumps += 1
    lines.append(f"master dumps with a bit edge inside: {edge_dumps}")
    if settled_master is None or settled_slave is None:
        errors.append("the pair never reached TRACK")
    else:
        left = [change for change in master_changes if change[0] > settled_master]
        slave_left = [change for change in slave_changes if change[0] > settled_slave]
        flagged = [record.index for record in decoded if record.slot == slave and record.index > settled_slave
                   and record.slip]
        if left or slave_left or flagged:
            errors.append(f"after TRACK: master changes {left}, slave changes {slave_left}, flagged {flagged}")
        rms, largest, count = relative_error(run, decoded, slave, 1, settled_slave)
        lines.append(f"relative phase error {rms} cycle RMS, largest {largest}, over {count} epochs")
        if count < 20 or largest is None or largest > RELATIVE_LOCK_LIMIT:
            errors.append(f"relative phase error up to {largest} cycle over {count} epochs")
    if edge_dumps < 10:
        errors.append(f"only {edge_dumps} master dumps held a bit edge")
    tb.write_result("data_edge_in_integration.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)



# Long integration lined up with the data bits

BIT_SYNC_PERIODS = 4
BIT_SYNC_START_LINE = 3000
BIT_SYNC_BAND = 1


def bit_numbers(scenario, lines):
    """Data bit number of the signal at the given stream lines, from the generator's geometry of antenna 0."""
    satellite = scenario.meta["satellites"][0]
    seconds = np.asarray(lines, dtype=float) / SAMPLE_RATE
    travelled = satellite["range_rate"] * seconds + 0.5 * satellite["range_accel"] * seconds ** 2
    transmit = satellite["transmit_offset"] + seconds - travelled / SPEED_OF_LIGHT
    return np.floor((transmit - satellite["data_offset"]) * satellite["data_rate"]).astype(np.int64)


def bit_values(scenario, numbers):
    bits = np.asarray(scenario.meta["satellites"][0]["data_bits"])
    return bits[np.mod(numbers, len(bits))]


def long_single(scenario, lag):
    """The single set for 4 periods, started at the code epoch that pair_setup picks after the fixed start line,
    with its pull-in set for one period, its tracking set for four and the threshold words."""
    band = BIT_SYNC_BAND
    setup = pair_setup(scenario, BIT_SYNC_START_LINE + lag, lag, STRONG_CN0, band=band)
    config = replace(setup.master, role=lane.ROLE_SINGLE, periods=BIT_SYNC_PERIODS, pull_in_set=2, track_set=3)
    spec = scenario.meta["bands"][band]
    length = scenario.code(band)["length"]
    plans = [LoopPlan(integration=periods * length / spec["code_rate"], pll=100.0, fll=50.0, dll=10.0, rel=50.0,
                      spacing=1.0, chip_rate=spec["code_rate"], carrier=spec["carrier_hz"])
             for periods in (1, BIT_SYNC_PERIODS)]
    sets = {2: coefficient_words(plans[0], True), 3: coefficient_words(plans[1], False)}
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    thresholds.bit_periods = BIT_SYNC_PERIODS
    thresholds.bit_edges = 2
    return setup, config, sets, thresholds


def predicted_switch_adjust(scenario):
    """Epoch adjust of the update that switches the single to 4 periods, from the chain model run alone on the
    scenario, or None if it never switches."""
    setup, config, sets, thresholds = long_single(scenario, 0)
    model = chain.ChainModel(SLOTS_PER_LANE, FRAME_CYCLES)
    for address, word in memory_code_words(3, scenario.chips(BIT_SYNC_BAND)).items():
        model.write_code(0, address, word)
    for number, words in sets.items():
        model.set_coef(number, words)
    model.set_thresholds(thresholds.words())
    model.commit(0, 0, 0, 1, setup.apply_index, config)
    for index in range(len(scenario.words)):
        model.frame(index, (index + 1) * FRAME_CYCLES, word_streams(int(scenario.words[index])))
        switch = next((update for _, update in model.updates if update["full_periods"]), None)
        if switch is not None:
            return switch["epoch_adjust"]
    return None


@cocotb.test()
async def nav_long_integration(dut):
    """A single set for 4 periods on data bits of 4 periods: after bit sync every dump covers 4 periods and
    ends on a bit edge, every later update's epoch adjust is 0 and each symbol is one data bit."""
    name = "nav_long_integration"
    samples = 60_000
    single = 0
    band = BIT_SYNC_BAND
    tb = await start_bench(dut, samples + 20_000, name)

    # The switch must come one period after a bit edge (adjust 1). The chain model, run alone on the signal,
    # gives the adjust. Moving the bit edges d periods earlier raises it by d while the switch stays on the
    # same dump, which the second model run shows.
    options = dict(no_secondary=True, bit_periods=BIT_SYNC_PERIODS)
    scenario = make_scenario(name, STRONG_CN0, samples + 4000, **options)
    predicted = predicted_switch_adjust(scenario)
    assert predicted is not None, "the chain model never switches the single to its configured integration"
    offset = -((1 - predicted) % BIT_SYNC_PERIODS)
    if offset:
        scenario = make_scenario(f"{name}_early{-offset}", STRONG_CN0, samples + 4000, data_offset=offset,
                                 **options)
        predicted = predicted_switch_adjust(scenario)

    firmware = tb.firmware
    tb.link_stream(scenario.folder / "fe.hex")
    await firmware.load_memory_code(0, 3, scenario.chips(band))
    await firmware.write("INGRESS_CTRL", 0)
    await firmware.write("CONTROL", reg("CONTROL_ENABLE"))
    await firmware.setup_ring(records.RING_MEAS, MEAS_BASE, 1024)
    await firmware.setup_ring(records.RING_NAV, NAV_BASE, 64)
    await tb.play()
    lag, live = await tb.find_lag(scenario.words)
    setup, config, sets, thresholds = long_single(scenario, lag)
    for number, words in sets.items():
        await firmware.load_coefficients(number, words)
    await firmware.load_thresholds(thresholds.words())
    start = setup.apply_index
    assert start > int(dut.frame_index.value) + 256, f"the start at {start} is too close"
    await firmware.commit(single, config, None, True, start)
    await firmware.start_epochs(start + 1500, EPOCH_PERIOD)
    run = TrackRun(scenario, [Pair(single, band, replace(setup, master=config))], lag, live, start + 1500, start)

    # A restart with the same words closes the open packet short
    restart_at = lag + samples - 3000
    await tb.wait_until(restart_at - 2000)
    await firmware.commit(single, config, None, True, restart_at)
    await tb.wait_until(lag + samples)
    errors = await health(tb)
    events = await firmware.pop_events(limit=256)
    found = await ring_records(tb, records.RING_MEAS, MEAS_BASE)
    packets = await ring_records(tb, records.RING_NAV, NAV_BASE)
    model, log, last, model_errors = await model_check(tb, run)
    errors += model_errors + compare_records(found, model.records, last)
    errors += compare_events(events, model.events, last - 64)
    errors += record_invariants(decode(found), 1, EPOCH_PERIOD)[0]

    # The update that switches to the configured integration, and every later one of that generation
    updates = sorted((update for update in log.updates if update["slot"] == single
                      and update["apply_index"] < restart_at), key=lambda update: update["apply_index"])
    switch = next((update for update in updates if update["full_periods"]), None)
    lines = [f"lag {lag}, start {start}, restart at {restart_at}, bit edges moved {-offset} periods "
             f"earlier, predicted switching adjust {predicted}",
             f"state changes {state_changes(events, single)}"]
    if switch is None:
        assert False, report(errors + ["no update switched the single to its configured integration"] + lines)
    adjust = switch["epoch_adjust"]
    lines.append(f"switching update due at {switch['apply_index']} with epoch adjust {adjust}")
    if adjust == 0:
        errors.append("the switching update has epoch adjust 0, so the run cannot show the alignment")
    later = [(update["apply_index"], update["epoch_adjust"]) for update in updates
             if update["apply_index"] > switch["apply_index"] and update["generation"] == switch["generation"]]
    if not later or any(value for _, value in later):
        errors.append(f"epoch adjusts of the updates after the switch (apply index, adjust): {later}")

    # Dumps after the switch against the bit edges of the signal
    dumps = [dump for dump in log.dumps if dump["slot"] == single
             and switch["apply_index"] < dump["index"] < restart_at]
    half = PERIOD // 2
    shape = []
    for number, dump in enumerate(dumps):
        end = dump["index"] - lag
        first = end - dump["samples"] + 1
        inside = bit_numbers(scenario, [first + half, end - half])
        across = bit_numbers(scenario, [end - half, end + half])
        periods = BIT_SYNC_PERIODS - adjust if number == 0 else BIT_SYNC_PERIODS
        shape.append((dump["index"], dump["periods"], dump["samples"]))
        if dump["periods"] != periods or abs(dump["samples"] - periods * PERIOD) > 2 \
                or inside[0] != inside[1] or across[0] == across[1]:
            errors.append(f"dump at {dump['index']}: periods {dump['periods']}, samples {dump['samples']}, bits "
                          f"{inside.tolist()} inside and {across.tolist()} across its end; expected {periods} "
                          f"periods of one bit ending on a bit edge")
    lines.append(f"dumps after the switch (index, periods, samples): {shape}")
    if len(dumps) < 10:
        errors.append(f"only {len(dumps)} dumps after the switch")

    # Packets against the model, and each symbol against the bit of its dump
    expected = [packet for packet in run.nav_packets if packet["index"] + 2 * 256 < last]
    if len(packets) != len(expected) or not expected:
        errors.append(f"{len(packets)} navigation packets in the ring, the model sent {len(expected)}")
    by_index = {dump["index"]: number for number, dump in enumerate(dumps)}
    signs, numbers = [], []
    for number, (words, packet) in enumerate(zip(packets, expected)):
        if words != nav_words(packet):
            errors.append(f"packet {number}: (seen, model) {[hex(w) for w in words]} "
                          f"{[hex(w) for w in nav_words(packet)]}")
        values, symbols = nav_symbols(words)
        lines.append(f"packet {number}: index {values['index']}, {values['count']} symbols of "
                     f"{values['dumps_per_symbol']} dumps, symbols {symbols}")
        position = by_index.get(values["index"])
        if position is None or values["dumps_per_symbol"] != 1:
            errors.append(f"packet {number} starts at {values['index']} with {values['dumps_per_symbol']} dumps "
                          f"a symbol, not on a dump after the switch with one dump a symbol")
            continue
        for offset, symbol in enumerate(symbols):
            if position + offset >= len(dumps):
                errors.append(f"packet {number} symbol {offset} has no dump after the switch")
                break
            dump = dumps[position + offset]
            signs.append(int(np.sign(symbol)))
            numbers.append(int(bit_numbers(scenario, [dump["index"] - lag - dump["samples"] // 2])[0]))

    # One symbol a bit: the symbols must be the generator's bits in a row from the first symbol's bit on
    if signs:
        bits = bit_values(scenario, numbers[0] + np.arange(len(signs)))
        polarity = signs[0] * int(bits[0])
        differ = sum(1 for sign, bit in zip(signs, bits) if sign * polarity != bit)
        lines.append(f"{len(signs)} symbols against the generator's bits {numbers[0]} to "
                     f"{numbers[0] + len(signs) - 1}, {differ} differ, symbols on bits {numbers}")
        if differ or len(signs) < 8:
            errors.append(f"{differ} of {len(signs)} symbols differ from the generator's bits in a row")
    tb.write_result(f"{name}.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


# Relative phase accuracy

RELATIVE_RMS_LIMIT = 0.02
ACCURACY_DUMPS = 1000


@cocotb.test()
async def relative_phase_long(dut):
    """The slave's relative phase within 0.02 cycle RMS of truth over 1,000 dumps after it first reaches TRACK."""
    lock_allowance = 60_000
    samples = lock_allowance + (ACCURACY_DUMPS + 4) * PERIOD + 3000
    tb = await start_bench(dut, samples + 30_000, "relative_phase_long")
    scenario = make_scenario("relative_phase_long", CN0_BLOCKAGE_RUN, samples + 4000)
    # The relative loop keeps the 50 Hz of the other tests
    run = await start_pairs(tb, scenario, [1], CN0_BLOCKAGE_RUN, default_thresholds())
    errors, events, decoded, model, log, last = await finish_run(tb, run, run.lag + samples)
    master, slave = run.pairs[0].master, run.pairs[0].slave

    changes = state_changes(events, slave)
    settled = first_track(changes)
    lines = [f"slave state changes (sample, old, new, reason): {changes}"]
    if settled is None:
        errors.append("the slave never reached TRACK")
        tb.write_result("relative_phase_long.txt", "\n".join(lines) + "\n")
        assert not errors, report(errors + lines)

    # Every slave record after lock, with one whole-cycle offset for the run, so a slip counts
    after = [record for record in decoded if record.slot == slave and record.index > settled]
    dumps_after = sum(1 for dump in log.dumps if dump["slot"] == master and dump["index"] > settled)
    left = [change for change in changes if change[0] > settled]
    lost = [record.index for record in after if not record.valid or record.slip]
    if left or lost:
        errors.append(f"after TRACK at {settled}: state changes {left}, invalid or flagged epochs {lost}")
    if dumps_after < ACCURACY_DUMPS:
        errors.append(f"only {dumps_after} pair dumps after lock, {ACCURACY_DUMPS} wanted")
    if after:
        indices = np.array([record.index for record in after])
        relative = np.array([record.rel_phase for record in after], dtype=float) / 2 ** 32
        error = relative - run.scenario.relative_phase(indices - run.lag, 1)
        error -= np.round(np.mean(error))
        rms = float(np.sqrt(np.mean(error ** 2)))
        lines.append(f"relative phase error {rms:.4f} cycle RMS, largest {np.max(np.abs(error)):.4f} cycle, "
                     f"over {len(after)} epochs and {dumps_after} pair dumps after TRACK at sample {settled}, "
                     f"limit {RELATIVE_RMS_LIMIT} cycle RMS")
        if rms > RELATIVE_RMS_LIMIT:
            errors.append(f"relative phase error {rms:.4f} cycle RMS, limit {RELATIVE_RMS_LIMIT}")
    else:
        errors.append("no slave record after lock")
    tb.write_result("relative_phase_long.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


# Restart mark

MARK_SETTLE = 50_000
# The band test takes the satellite and scenario length of band_check_slip, whose pairs both track
# before sample 55,000, without its slip. The generator draws the geometry by length.
MARK_BAND_SAMPLES = 55_000 + int(1 / SLIP_PER_DUMP * PERIOD) + 12_000
MARK_PAIR_SAMPLES = MARK_SETTLE + 2 * (3 * PERIOD + 4 * EPOCH_PERIOD + 12_000)


def slave_config(pair):
    return lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=pair.band)


def code_epochs(run, band, not_before, count=16):
    """Code epochs of the band's signal from not_before on, as bench sample indices, with the code rate."""
    scenario = run.scenario
    length = scenario.code(band)["length"]
    line, rate = scenario.code_epoch_after(not_before - run.lag, 0, band)
    return [int(round(line + n * length / rate)) + run.lag for n in range(count)], rate


def epochs_between(run, low, high):
    """Epoch samples e with low <= e < high."""
    period = run.epoch_period
    first = run.first_epoch + max(0, -(-(low - run.first_epoch) // period)) * period
    return list(range(first, high, period))


def pair_dumps(log, master):
    return sorted(dump["index"] for dump in log.dumps if dump["slot"] == master)


def mark_finish(tb, run, events):
    """Like finish_run, for a run whose slots change role: records are taken an epoch at a time in ring order."""
    async def finish(until):
        await tb.wait_until(until)
        errors = await health(tb)
        events.extend(await tb.firmware.pop_events(limit=256))
        found = await ring_records(tb, records.RING_MEAS, MEAS_BASE)
        model, log, last, model_errors = await model_check(tb, run)
        errors += model_errors + compare_records(found, model.records, last)
        errors += compare_events(events, model.events, last - 64)
        decoded = decode(found)
        groups = []
        for record in decoded:
            if groups and groups[-1][0].index == record.index:
                groups[-1].append(record)
            else:
                groups.append([record])
        indices = [group[0].index for group in groups]
        if len(set(indices)) != len(indices):
            errors.append(f"the records of one epoch are not together in the ring: epochs {indices}")
        # An idle slave reports zeros for its code phase, so only a running slave is held to its master's
        for group in groups:
            roles = {record.slot: record.role for record in group}
            running = [record for record in group if record.role != lane.ROLE_SLAVE
                       or roles.get(record.slot - 1) == lane.ROLE_MASTER]
            errors += record_invariants(running, len(running), run.epoch_period)[0]
        return errors, decoded, model, log, last
    return finish


def restart_job_errors(events, master, index, slave_too=True):
    """The STATE events of a restart job of the pair dump at `index`."""
    errors = []
    wanted = [(master, integ.CH_PULL_IN)] + ([(master + 1, integ.SL_WAIT_MASTER)] if slave_too else [])
    for slot, state in wanted:
        changes = [change for change in state_changes(events, slot) if change[0] == index]
        if not changes or changes[-1][2] != state or changes[-1][3] != integ.REASON_RESTART:
            errors.append(f"slot {slot}: STATE events at the dump {index} are {changes}, expected a change to "
                          f"{state} with reason {integ.REASON_RESTART}")
    return errors


def marked_record_errors(decoded, slot, low, high, role):
    """Records of the slot with low <= epoch < high must have VALID 0, and a slave's SLIP 1."""
    errors = []
    for record in decoded:
        if record.slot != slot or not low <= record.index < high:
            continue
        if record.valid or (role == lane.ROLE_SLAVE and not record.slip):
            errors.append(f"slot {slot} epoch {record.index} between {low} and the dump at {high}: VALID "
                          f"{record.valid} SLIP {record.slip}")
    return errors


@cocotb.test()
async def restart_mark_start(dut):
    """A START commit to a tracking L5 master: records up to its next dump are not valid, the slave's slip."""
    settle = 57_000
    tb = await start_bench(dut, settle + 12_000 + 30_000, "restart_mark_start")
    scenario = make_scenario("restart_mark_start", STRONG_CN0, MARK_BAND_SAMPLES + 4000,
                             seed=seed_of("band_check_slip", "restart_mark_start"))
    await band_pairs(tb, scenario)
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    thresholds.band_tol = BAND_TOL_TIGHT
    run = await start_pairs(tb, scenario, [0, 1], STRONG_CN0, thresholds)
    pair = run.pairs[1]
    events = []
    finish = mark_finish(tb, run, events)

    # Restart at a code epoch with an epoch before the first dump after it
    await tb.wait_until(run.lag + settle)
    events.extend(await tb.firmware.pop_events(limit=256))
    now = int(tb.dut.frame_index.value)
    candidates, rate = code_epochs(run, pair.band, now + 1000)
    apply_index = next(candidate for candidate in candidates
                       if epochs_between(run, candidate + 50, candidate + PERIOD - 100))
    doppler = scenario.truth_at("carrier_freq", apply_index - run.lag, 0, 0, pair.band)
    master = replace(pair.setup.master, carr_freq=hz_word(doppler + 1.0), code_rate=int(round(rate * 2 ** 32)))
    await tb.firmware.commit(pair.master, master, slave_config(pair), True, apply_index)

    errors, decoded, model, log, last = await finish(apply_index + 8 * PERIOD)
    dumps = pair_dumps(log, pair.master)
    after = [index for index in dumps if index >= apply_index]
    lines = [f"restart of slot {pair.master} applied at {apply_index}, next pair dumps {after[:2]}",
             f"slave STATE changes {state_changes(events, pair.slave)}",
             f"partner slave STATE changes {state_changes(events, 1)}"]
    before = [record for record in decoded if record.slot == pair.slave and record.index < apply_index]
    if not before or not before[-1].valid:
        errors.append("the L5 slave was not valid before the restart")
    if not after:
        errors.append("no pair dump after the restart")
    else:
        first = after[0]
        marked = [record for record in decoded if apply_index <= record.index < first]
        lines.append(f"records in the marked span {[(r.index, r.slot, r.valid, r.slip) for r in marked]}")
        if not any(record.slot == pair.slave for record in marked):
            errors.append(f"no slave record between the restart at {apply_index} and the dump at {first}")
        errors += marked_record_errors(decoded, pair.master, apply_index, first, lane.ROLE_MASTER)
        errors += marked_record_errors(decoded, pair.slave, apply_index, first, lane.ROLE_SLAVE)
        partner_before = [record for record in decoded if record.slot == 1 and record.index < apply_index]
        partner_valid = bool(partner_before) and partner_before[-1].valid
        if not partner_valid:
            errors.append("the partner L1 slave was not valid before the restart")
        partner = [record.index for record in decoded if record.slot == 1 and apply_index <= record.index < first
                   + 3 * run.epoch_period and (record.slip or (partner_valid and not record.valid))]
        if partner:
            errors.append(f"the partner L1 slave is flagged, or invalid after being valid, at epochs {partner}")
        lines.append(f"partner L1 slave valid before the restart {partner_valid}")
        band_slips = [item for item in events if item["kind"] == integ.EV_SLIP
                      and (item["detail"] & 0xF) == integ.CAUSE_BETWEEN_BAND]
        if band_slips:
            errors.append(f"between-band SLIP events {band_slips}")
        errors += restart_job_errors(events, pair.master, first)
    tb.write_result("restart_mark_start.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


async def repair_after(tb, run, pair, log, not_before, configs):
    """Writes a commit without START so it applies at the master's dump just before an epoch.

    The pair dumps once a code period, so the dump that takes the commit is predicted from the
    last one in the log; returns the predicted dump.
    """
    dumps = pair_dumps(log, pair.master)
    last = dumps[-1]
    number = max(1, -(-(not_before - last) // PERIOD))
    while not epochs_between(run, last + number * PERIOD + 50, last + (number + 1) * PERIOD - 100):
        number += 1
    target = last + number * PERIOD
    await tb.wait_until(target - PERIOD + 60)
    await tb.firmware.commit(pair.master, *configs, False, 0)
    return target


@cocotb.test()
async def restart_mark_slave_init(dut):
    """A slave turned OFF and re-paired, then a master made SINGLE and re-paired, both without START."""
    reseed_wait = 12_000
    samples = MARK_PAIR_SAMPLES
    tb = await start_bench(dut, samples + 30_000, "restart_mark_slave_init")
    scenario = make_scenario("restart_mark_slave_init", STRONG_CN0, samples + 4000)
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    run = await start_pairs(tb, scenario, [1], STRONG_CN0, thresholds, masters=[2])
    pair = run.pairs[0]
    master = pair.setup.master
    events = []
    finish = mark_finish(tb, run, events)
    firmware = tb.firmware

    # Slave OFF at its next pair dump, re-paired later
    await tb.wait_until(run.start + MARK_SETTLE)
    events.extend(await firmware.pop_events(limit=256))
    await firmware.commit(pair.slave, lane.SlotConfig(), None, False, 0)
    off_written = int(tb.dut.frame_index.value)
    await tb.wait_until(off_written + 4 * EPOCH_PERIOD)
    log = await tb.read_log()
    repair_a = await repair_after(tb, run, pair, log, off_written + 4 * EPOCH_PERIOD, (master, slave_config(pair)))

    # Master SINGLE with its slave idle, re-paired later
    await tb.wait_until(repair_a + reseed_wait)
    events.extend(await firmware.pop_events(limit=256))
    await firmware.commit(pair.master, replace(master, role=lane.ROLE_SINGLE), None, False, 0)
    single_written = int(tb.dut.frame_index.value)
    await tb.wait_until(single_written + 4 * EPOCH_PERIOD)
    events.extend(await firmware.pop_events(limit=256))
    log = await tb.read_log()
    repair_b = await repair_after(tb, run, pair, log, single_written + 4 * EPOCH_PERIOD,
                                  (master, slave_config(pair)))

    errors, decoded, model, log, last = await finish(repair_b + reseed_wait)
    dumps = pair_dumps(log, pair.master)
    slave_changes = state_changes(events, pair.slave)
    master_changes = state_changes(events, pair.master)
    reseeds = [item["index"] for item in events if item["kind"] == integ.EV_SLIP and item["slot"] == pair.slave
               and (item["detail"] & 0xF) == integ.CAUSE_RESEED]
    lines = [f"OFF written at {off_written}, re-pair predicted at the dump {repair_a}",
             f"SINGLE written at {single_written}, re-pair predicted at the dump {repair_b}",
             f"slave STATE changes {slave_changes}", f"master STATE changes {master_changes}",
             f"re-seed SLIP events {reseeds}"]
    before = [record for record in decoded if record.slot == pair.slave and record.index < off_written]
    if not before or not before[-1].valid:
        errors.append("the slave was not valid before it was turned OFF")

    single_dumps = [dump["index"] for dump in log.dumps if dump["slot"] == pair.master
                    and dump["role"] == lane.ROLE_SINGLE and dump["index"] > single_written]
    for label, repair, idle_from in (("re-pair after OFF", repair_a, repair_a),
                                     ("re-pair after SINGLE", repair_b, single_dumps[0] if single_dumps else None)):
        taken = next((index for index in dumps if abs(index - repair) <= PERIOD // 4), None)
        if taken is None:
            errors.append(f"{label}: no master dump near the predicted {repair}")
            continue
        if idle_from == repair:
            idle_from = taken
        first_pair = next((index for index in dumps if index > taken), None)
        if first_pair is None or idle_from is None:
            errors.append(f"{label}: no pair dump after {repair} or no SINGLE dump")
            continue
        marked = [record for record in decoded if record.slot == pair.slave and idle_from < record.index < first_pair]
        lines.append(f"{label}: slave records before the pair dump {first_pair} "
                     f"{[(r.index, r.valid, r.slip) for r in marked]}")
        if not marked:
            errors.append(f"{label}: no slave record between {idle_from} and the pair dump {first_pair}")
        errors += marked_record_errors(decoded, pair.slave, idle_from + 1, first_pair, lane.ROLE_SLAVE)
        waiting = [change for change in slave_changes if change[0] == first_pair]
        if not waiting or waiting[-1][2] != integ.SL_WAIT_MASTER or waiting[-1][3] != integ.REASON_RESTART:
            errors.append(f"{label}: slave STATE events at the pair dump {first_pair} are {waiting}")
        if any(change[0] == first_pair for change in master_changes):
            errors.append(f"{label}: the master changed state at the pair dump {first_pair}")
        seeded = [index for index in reseeds if index > first_pair]
        if not seeded:
            errors.append(f"{label}: no re-seed slip of the slave after {first_pair}")
        still_invalid = [record.index for record in decoded if record.slot == pair.slave and record.valid
                         and first_pair <= record.index < (seeded[0] if seeded else first_pair)]
        if still_invalid:
            errors.append(f"{label}: slave valid before its re-seed at epochs {still_invalid}")
    tb.write_result("restart_mark_slave_init.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


@cocotb.test()
async def restart_mark_sixteen(dut):
    """Sixteen START commits to a tracking master between two of its dumps give a restart job."""
    spacing = 100
    samples = MARK_SETTLE + 16 * spacing + 10_000
    tb = await start_bench(dut, samples + 30_000, "restart_mark_sixteen")
    scenario = make_scenario("restart_mark_sixteen", STRONG_CN0, MARK_PAIR_SAMPLES + 4000)
    thresholds = short_code_thresholds(dump_snr(STRONG_CN0))
    run = await start_pairs(tb, scenario, [1], STRONG_CN0, thresholds, masters=[2])
    pair = run.pairs[0]
    events = []
    finish = mark_finish(tb, run, events)
    firmware = tb.firmware

    # Starts from just after a dump, each applying before the next is written
    await tb.wait_until(run.start + MARK_SETTLE)
    events.extend(await firmware.pop_events(limit=256))
    log = await tb.read_log()
    last_dump = pair_dumps(log, pair.master)[-1]
    await tb.wait_until(last_dump + 40)
    applied = []
    for number in range(16):
        now = int(tb.dut.frame_index.value)
        if number == 15:
            candidates, rate = code_epochs(run, pair.band, now + 60)
            apply_index = candidates[0]
            doppler = scenario.truth_at("carrier_freq", apply_index - run.lag, 0, 0, pair.band)
            master = replace(pair.setup.master, carr_freq=hz_word(doppler + 1.0),
                             code_rate=int(round(rate * 2 ** 32)))
        else:
            apply_index = now + 60
            master = pair.setup.master
        await firmware.commit(pair.master, master, slave_config(pair), True, apply_index)
        applied.append(apply_index)
        await tb.wait_until(max(apply_index + 20, now + spacing))

    errors, decoded, model, log, last = await finish(applied[-1] + 10 * PERIOD)
    dumps = [dump for dump in log.dumps if dump["slot"] == pair.master]
    old = [dump for dump in dumps if dump["index"] <= last_dump][-1]
    between = [dump["index"] for dump in dumps if last_dump < dump["index"] < applied[-1]]
    after = [dump for dump in dumps if dump["index"] >= applied[-1]]
    lines = [f"starts applied at {applied}", f"last dump before them {last_dump}, generation {old['generation']}",
             f"dumps between the starts {between}",
             f"first dump after them {after[0]['index'] if after else None}, "
             f"generation {after[0]['generation'] if after else None}",
             f"master STATE changes {state_changes(events, pair.master)}"]
    tracking = [change for change in state_changes(events, pair.master) if change[0] < applied[0]]
    if not tracking or tracking[-1][2] != integ.CH_TRACK:
        errors.append("the master was not in TRACK before the starts")
    if between:
        errors.append(f"the master dumped between the starts at {between}")
    if not after:
        errors.append("no dump after the last start")
    else:
        first = after[0]
        if first["generation"] != old["generation"]:
            errors.append(f"the first dump after the starts carries generation {first['generation']}, not the "
                          f"old {old['generation']}, so the run does not show the wrap")
        errors += restart_job_errors(events, pair.master, first["index"])
        job = next((job for job in model.jobs_of(pair.master) if job.dump["index"] == first["index"]), None)
        if job is None or job.mode != integ.LOOP_PULL_IN:
            errors.append(f"the model's job of the dump {first['index']} is not a restart job")
    tb.write_result("restart_mark_sixteen.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)

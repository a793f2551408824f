"""Top-level tests of events, interrupts, commits at a dump, parity errors and resets."""

import random
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from bk_model import ingress, integ, lane, records
from bk_model.signal import GOLD_PAIRS
from chain_env import (CORE_PS, REPO, Firmware, LoopPlan, Scenario, coefficient_words, compare_records,
                       config_words, cycle_watchdog, hz_word, model_frames, record_invariants, reg, report,
                       short_code_thresholds, table_ram)
from events_env import (CN0, CODE_PERIOD, EPOCH_PERIOD, FRAME_CYCLES, GOLD_ENTRY, GOLD_LENGTH, INDEX_MASK, MEAS_BASE,
                        MEMORY_CODE, PAIR_MASTER, PAIR_SLAVE, SLOTS, SLOTS_PER_LANE, build_parity_model,
                        carrier_phase_invariants, check_event_prefixes, check_frames, code_ram,
                        cross_source_inversions, event_key, event_source, EventsBench, every_stream, gap_frames,
                        gold_config, ingress_lane_frames, irq_check, load_secondary, model_errors, model_events,
                        record_checks, ring_contents, run_frames, scenario_for, start_bench, start_records,
                        start_scenario_pair, start_traffic, startup_gap, wait_valid)

NAV_BASE = 0x20_0000
ACQ_BASE = 0x30_0000

# Commit offsets from the read cycle of the dump visit: from two cycles before it to past S6
COMMIT_OFFSETS = list(range(-3, 10))


async def commit_latency(tb, slot):
    """Cycles from COMMIT offered to bk_corr taking it, measured on a commit that leaves slot idle."""
    now = tb.cycle()
    offered = await tb.commit_at(slot, gold_config(), None, False, 0, now + 200)
    log = await tb.read_log()
    return log.commits[-1]["cycle"] - offered


async def commit_sweep(tb, slot, pair, lag, live, errors):
    """Commits to `slot` at every other dump, each taken at a different offset from the dump visit's read
    cycle, so each one has applied before the next is written.

    Each commit flips the config between two versions that give different dumps: the early-late
    spacing of the first slot and, for a pair, the slave's antenna.
    """
    dut = tb.dut
    offset = slot % SLOTS_PER_LANE
    latency = await commit_latency(tb, 7)
    await start_records(tb)
    now = int(dut.frame_index.value)
    start = now + 600
    versions = [(gold_config(role=lane.ROLE_MASTER if pair else lane.ROLE_SINGLE, spacing=16),
                 lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0) if pair else None),
                (gold_config(role=lane.ROLE_MASTER if pair else lane.ROLE_SINGLE, spacing=4),
                 lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=0, band=0) if pair else None)]
    await tb.firmware.commit(slot, versions[0][0], versions[0][1], True, start)
    await tb.wait_until(start + 2 * CODE_PERIOD + 64)
    log = await tb.read_log()
    dumps = sorted(dump["index"] for dump in log.dumps if dump["slot"] == slot)
    assert len(dumps) >= 2 and dumps[-1] - dumps[-2] == CODE_PERIOD, \
        f"dumps of slot {slot} at {dumps}, not {CODE_PERIOD} samples apart"

    planned = []
    target = dumps[-1]
    for number, k in enumerate(COMMIT_OFFSETS):
        now = int(dut.frame_index.value)
        while target < now + 100:
            target += CODE_PERIOD
        read_cycle = log.frame_cycle(target, tb.frame_cycles) + offset
        first, second = versions[(number + 1) % 2]
        offered = await tb.commit_at(slot, first, second, False, 0, read_cycle + k - latency)
        planned.append((k, target, read_cycle, offered + latency, first.spacing))
        target += 2 * CODE_PERIOD
    await tb.wait_until(target + 2 * CODE_PERIOD)

    # Placement of every commit, then the model run with a note of where each config change applied
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)
    log = await tb.read_log()
    taken = [commit for commit in log.commits if commit["slot"] == slot][1:]
    if len(taken) != len(planned):
        errors.append(f"{len(taken)} commits to slot {slot} taken by u_corr after the start, {len(planned)} written")
    for (k, target, read_cycle, wanted, _), commit in zip(planned, taken):
        if commit["cycle"] != wanted:
            errors.append(f"commit for the dump at {target} taken in cycle {commit['cycle']}, planned "
                          f"{wanted} (offset {k})")
    frames, first, last = tb.frames(log, lag, live)
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_parity_model(tb, log, tb.firmware)
    applied = []

    def watch(model_now, index):
        spacing = model_now.corr.slots[slot].config.spacing
        if not applied or applied[-1][1] != spacing:
            applied.append((index, spacing))

    run_frames(tb, model, log, frames, watch)
    errors += model_errors(log, model, last)
    record_errors, phases_checked = record_checks(log, tb.firmware, model, found, last)
    errors += record_errors

    # The specification's rule: written in cycle T + 1, seen by a visit read after it, and a write from
    # the read cycle to S6 of the dump visit leaves the commit for the next dump
    lines = []
    for k, target, read_cycle, _, spacing in planned:
        expected = target if k + 1 < 0 else target + CODE_PERIOD
        model_at = next((index for index, value in applied if value == spacing and index >= target - 16), None)
        lines.append(f"offset {k:+d}: dump at {target}, applies at {expected}, model applies at {model_at}")
        if model_at != expected:
            errors.append(f"commit at offset {k} from the read cycle of the dump at {target}: the model applies "
                          f"it at {model_at}, the specification at {expected}")
    tb.write_result(f"commit_at_dump_{'pair' if pair else 'single'}.txt",
                    f"commit latency {latency} cycles, records {len(found)}, carrier phases checked "
                    f"{phases_checked}\n" + "\n".join(lines) + "\n")


@cocotb.test()
async def commit_at_dump_single(dut):
    """Commits to a running single taken from 3 cycles before its dump visit to 9 after it."""
    samples = 32_000
    tb = await start_bench(dut, samples + 6000, "commit_at_dump_single")
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    errors = []
    await commit_sweep(tb, 0, False, lag, live, errors)
    assert not errors, report(errors)


@cocotb.test()
async def commit_at_dump_pair(dut):
    """Pair commits to master 2 and slave 3 taken from 3 cycles before the master's dump visit to 9 after."""
    samples = 32_000
    tb = await start_bench(dut, samples + 6000, "commit_at_dump_pair")
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    errors = []
    await commit_sweep(tb, 2, True, lag, live, errors)
    assert not errors, report(errors)


@cocotb.test()
async def restart_at_visit(dut):
    """Restarts of a running single due at a chosen sample, taken from 3 cycles before that sample's visit
    to 9 after it: written before the read cycle they apply at that sample, otherwise at the next one."""
    samples = 24_000
    slot = 0
    tb = await start_bench(dut, samples + 4000, "restart_at_visit")
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    errors = []
    latency = await commit_latency(tb, 7)
    await start_records(tb)
    start = int(dut.frame_index.value) + 600
    versions = [gold_config(carrier_hz=1.25e6), gold_config(carrier_hz=1.26e6)]
    await tb.firmware.commit(slot, versions[0], None, True, start)
    log = await tb.read_log()
    planned = []
    due = start
    for number, k in enumerate(COMMIT_OFFSETS):
        due = max(due + 1500, int(dut.frame_index.value) + 200)
        read_cycle = log.frame_cycle(due, tb.frame_cycles) + slot % SLOTS_PER_LANE
        offered = await tb.commit_at(slot, versions[(number + 1) % 2], None, True, due, read_cycle + k - latency)
        # A commit with start leaves u_corr's port buffer a cycle after it is taken at the earliest, and
        # one that meets its slot's visit, from the cycle before the read cycle to the fifth after it,
        # waits until the visit has passed
        wanted = offered + latency + 1
        if -1 <= wanted - read_cycle <= 5:
            wanted = read_cycle + 6
        planned.append((k, due, wanted))
    await tb.wait_until(due + 2 * CODE_PERIOD)

    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)
    log = await tb.read_log()
    taken = [commit for commit in log.commits if commit["slot"] == slot][1:]
    for (k, due, wanted), commit in zip(planned, taken):
        if commit["cycle"] != wanted:
            errors.append(f"restart due at {due} taken in cycle {commit['cycle']}, planned {wanted} (offset {k})")
    frames, first, last = tb.frames(log, lag, live)
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_parity_model(tb, log, tb.firmware)
    applied = []

    def watch(model_now, index):
        generation = model_now.corr.slots[slot].state.generation
        if not applied or applied[-1][1] != generation:
            applied.append((index, generation))

    run_frames(tb, model, log, frames, watch)
    errors += model_errors(log, model, last)
    record_errors, phases_checked = record_checks(log, tb.firmware, model, found, last)
    errors += record_errors
    # A restart taken at offset k leaves the port buffer at k + 1 at the earliest and is written at k + 2,
    # so it applies at its due sample only if that write comes before the read cycle
    lines = []
    for k, due, _ in planned:
        expected = due if k + 2 < 0 else due + 1
        model_at = next((index for index, _ in applied if index >= due - 1), None)
        lines.append(f"offset {k:+d}: due at {due}, applies at {expected}, model applies at {model_at}")
        if model_at != expected:
            errors.append(f"restart at offset {k} from the read cycle of sample {due}: the model applies it at "
                          f"{model_at}, the specification at {expected}")
        after = [dump for dump in log.dumps if dump["slot"] == slot and dump["index"] > due][:1]
        if not after or after[0]["index"] - expected != CODE_PERIOD - 1:
            errors.append(f"restart applying at {expected}: first dump after it {after}, expected at "
                          f"{expected + CODE_PERIOD - 1}")
    tb.write_result("restart_at_visit.txt", f"commit latency {latency} cycles, records {len(found)}, carrier phases "
                    f"checked {phases_checked}\n" + "\n".join(lines) + "\n")
    assert not errors, report(errors)


@cocotb.test()
async def slave_slot_start_at_dump(dut):
    """A channel start committed to the slave's slot of a running pair, due one sample before, at and one
    sample after the pair's dump: the slave leaves at once, and at the dump sample itself the master's part
    goes out as a lone master dump (role SINGLE, slave sums and relative frequency zero)."""
    samples = 22_000
    tb = await start_bench(dut, samples + 4000, "slave_slot_start_at_dump")
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    firmware = tb.firmware
    errors = []
    master = gold_config(role=lane.ROLE_MASTER)
    slave = lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0, rel_freq=hz_word(2.0))
    cases = []
    for delta in (-1, 0, 1):
        start = int(dut.frame_index.value) + 600
        await firmware.commit(PAIR_MASTER, master, slave, True, start)
        due = start + 3 * CODE_PERIOD - 1
        await tb.wait_until(due - 300)
        await firmware.commit(PAIR_SLAVE, gold_config(antenna=1, carrier_hz=-1.25e6), None, True, due + delta)
        cases.append((delta, due))
        await tb.wait_until(due + CODE_PERIOD + 100)

    log = await tb.read_log()
    frames, first, last = tb.frames(log, lag, live)
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_parity_model(tb, log, firmware)
    run_frames(tb, model, log, frames)
    errors += model_errors(log, model, last)
    if model.corr.unspecified:
        errors.append(f"the run reached cases the specification leaves open: {model.corr.unspecified[:4]}")
    for delta, due in cases:
        at_due = [dump for dump in log.dumps if dump["slot"] == PAIR_MASTER and dump["index"] == due]
        if not at_due:
            errors.append(f"start due at {due + delta}: no dump of the master at {due}")
            continue
        dump = at_due[0]
        role = lane.ROLE_MASTER if delta > 0 else lane.ROLE_SINGLE
        if dump["role"] != role or (role == lane.ROLE_SINGLE and
                                    (dump["slave_i"], dump["slave_q"], dump["rel_freq"]) != (0, 0, 0)):
            errors.append(f"start due at {due + delta}: the master's dump at {due} has role {dump['role']}, "
                          f"slave sums {dump['slave_i']}, {dump['slave_q']} and relative frequency "
                          f"{dump['rel_freq']}; expected role {role}")
        own = [item["index"] for item in log.dumps if item["slot"] == PAIR_SLAVE and item["index"] > due - 2]
        if not own or own[0] != due + delta + CODE_PERIOD - 1:
            errors.append(f"start of slot {PAIR_SLAVE} due at {due + delta}: its first dump at "
                          f"{own[:1]}, expected {due + delta + CODE_PERIOD - 1}")
    assert not errors, report(errors)


# A pair commit and an own commit of the odd slot, each from its own storage

async def read_slot_status(tb, slot):
    """SLOT_STATUS_STATE of a slot as (role, generation, config pending, restart pending) and the cycle read."""
    await tb.firmware.write("SLOT_STATUS_INDEX", slot)
    word = await tb.firmware.read("SLOT_STATUS_STATE")
    fields = dict(role=(word & reg("SLOT_ROLE_MASK")) >> reg("SLOT_ROLE_SHIFT"),
                  generation=(word & reg("SLOT_GENERATION_MASK")) >> reg("SLOT_GENERATION_SHIFT"),
                  config_pending=int(bool(word & reg("SLOT_CONFIG_PENDING"))),
                  restart_pending=int(bool(word & reg("SLOT_RESTART_PENDING"))))
    return fields, tb.cycle()


def frame_of(log, cycle, frame_cycles):
    """Sample index of the frame under way in `cycle`."""
    base_cycle, base_index = max((item for item in log.discontinuities if item[0] <= cycle), default=(None, None))
    if base_cycle is None:
        raise AssertionError(f"no frame start logged at or before cycle {cycle}")
    return base_index + (cycle - base_cycle) // frame_cycles


def model_checks(tb, log, lag, live, reads, found, errors):
    """Runs the model over the logged frames and holds the status reads, the logged traffic and the records
    to it; returns the model, the report lines, the model's statuses in read order and the last sample."""
    frames, _, last = tb.frames(log, lag, live)
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_parity_model(tb, log, tb.firmware)
    lines, wanted = status_checks(tb, log, frames, model, reads, errors)
    errors += model_errors(log, model, last)
    errors += compare_records(found, model.records, last)
    if model.corr.unspecified:
        errors.append(f"the run reached cases the specification leaves open: {model.corr.unspecified[:4]}")
    return model, lines, wanted, last


def status_checks(tb, log, frames, model, reads, errors):
    """Runs the model over the frames and compares each status read with the model's status in its frame;
    returns the report lines and the model's statuses in read order."""
    wanted = {}
    for number, (label, slot, _, cycle) in enumerate(reads):
        wanted.setdefault(frame_of(log, cycle, tb.frame_cycles), []).append(number)
    expected = {}

    def watch(model_now, index):
        for number in wanted.get(index, ()):
            _, slot, _, cycle = reads[number]
            status = model_now.corr.status(slot, cycle)
            expected[number] = {name: int(status[name]) for name in
                                ("role", "generation", "config_pending", "restart_pending")}

    run_frames(tb, model, log, frames, watch)
    lines = []
    for number, (label, slot, seen, cycle) in enumerate(reads):
        want = expected.get(number)
        lines.append(f"{label}: slot {slot} in cycle {cycle} reads {seen}, model {want}")
        if want is None:
            errors.append(f"{label}: the status read in cycle {cycle} falls in no frame that the model ran")
        elif seen != want:
            errors.append(f"{label}: slot {slot} status (seen, model) {seen}, {want}")
    return lines, [expected.get(number) for number in range(len(reads))]


@cocotb.test()
async def pair_commit_meets_own_off_slot(dut):
    """Slot 3 OFF beside master 2, a pair commit 2/3 due at the master's dump and an own SINGLE commit to
    slot 3 written between slot 3's visit and the master's: slot 3 takes SINGLE at once and the pair's SLAVE
    config at the end of the visit, so it runs as the master's slave."""
    samples = 16_000
    tb = await start_bench(dut, samples + 4000, "pair_commit_meets_own_off_slot")
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    firmware = tb.firmware
    errors = []
    reads = []
    latency = await commit_latency(tb, 7)
    await start_records(tb)
    master = gold_config(role=lane.ROLE_MASTER)
    slave = lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0, rel_freq=hz_word(2.0))
    start = int(dut.frame_index.value) + 600
    await firmware.commit(PAIR_MASTER, master, slave, True, start)

    # Slot 3 goes OFF at the second pair dump, and master 2 dumps alone from then on
    await tb.wait_until(start + CODE_PERIOD + 64)
    await firmware.commit(PAIR_SLAVE, lane.SlotConfig(), None, False, 0)
    off_dump = start + 2 * CODE_PERIOD - 1
    await tb.wait_until(off_dump + 64)
    reads.append(("slot 3 after its OFF commit", PAIR_SLAVE, *await read_slot_status(tb, PAIR_SLAVE)))

    # The pair commit is due at the master's dump at k, and slot 3's own SINGLE commit is taken in frame
    # k - 1 after slot 3's visit, so only the master's visit at k can see both
    dump_k = off_dump + CODE_PERIOD
    await firmware.commit(PAIR_MASTER, master, slave, False, 0)
    reads.append(("master 2 with the pair commit pending", PAIR_MASTER, *await read_slot_status(tb, PAIR_MASTER)))
    log = await tb.read_log()
    frame_before = log.frame_cycle(dump_k - 1, tb.frame_cycles)
    own_taken = frame_before + 8
    own = gold_config(antenna=1, carrier_hz=-1.25e6)
    await tb.commit_at(PAIR_SLAVE, own, None, False, 0, own_taken - latency)
    await tb.wait_until(dump_k + 300)
    reads.append(("slot 3 after frame k", PAIR_SLAVE, *await read_slot_status(tb, PAIR_SLAVE)))
    reads.append(("master 2 after frame k", PAIR_MASTER, *await read_slot_status(tb, PAIR_MASTER)))
    await tb.wait_until(dump_k + 3 * CODE_PERIOD + 100)
    reads.append(("slot 3 three pair dumps later", PAIR_SLAVE, *await read_slot_status(tb, PAIR_SLAVE)))
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)

    log = await tb.read_log()
    taken = [commit["cycle"] for commit in log.commits if commit["slot"] == PAIR_SLAVE]
    slave_read = frame_before + PAIR_SLAVE % SLOTS_PER_LANE
    master_read = log.frame_cycle(dump_k, tb.frame_cycles) + PAIR_MASTER % SLOTS_PER_LANE
    if not taken or not slave_read - 1 <= taken[-1] <= master_read - 2:
        errors.append(f"slot 3's own commit taken in cycle {taken[-1:]}, outside cycles {slave_read - 1} to "
                      f"{master_read - 2} between slot 3's visit at {dump_k - 1} and the master's at {dump_k}")
    model, lines, wanted, last = model_checks(tb, log, lag, live, reads, found, errors)
    if wanted[0] is None or wanted[0]["role"] != lane.ROLE_OFF or wanted[1] is None \
            or wanted[1]["config_pending"] != 1:
        errors.append(f"slot 3 is not OFF with the pair commit pending before frame k: the model gives {wanted[:2]}")

    # The model's own account: SLAVE from the end of the visit at k, so pair dumps follow
    if model.corr.slots[PAIR_SLAVE].config.role != lane.ROLE_SLAVE:
        errors.append(f"the model ends slot 3 in role {model.corr.slots[PAIR_SLAVE].config.role}, not SLAVE")
    pair_dumps = [dump["index"] for dump in log.dumps if dump["slot"] == PAIR_MASTER and dump["index"] > dump_k
                  and dump["role"] == lane.ROLE_MASTER]
    lines.append(f"commit latency {latency}, own commit taken in cycle {taken[-1:]}, pair dumps after k {pair_dumps}")
    if len(pair_dumps) < 2:
        errors.append(f"pair dumps of master 2 after {dump_k}: {pair_dumps}, at least two expected")
    tb.write_result("pair_commit_meets_own_off_slot.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


@cocotb.test()
async def pair_commit_meets_own_start(dut):
    """Single 3 with its own start pending is made master 2's slave by a pair start that applies at once;
    at its own apply sample its config applies at once with the restart and it runs as a single again."""
    samples = 14_000
    tb = await start_bench(dut, samples + 4000, "pair_commit_meets_own_start")
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    firmware = tb.firmware
    errors = []
    reads = []
    await start_records(tb)
    single = gold_config(antenna=1, carrier_hz=-1.25e6)
    start = int(dut.frame_index.value) + 600
    await firmware.commit(PAIR_SLAVE, single, None, True, start)
    await tb.wait_until(start + 2 * CODE_PERIOD + 100)

    # Own start 200 samples ahead, then the pair start with an apply index already passed
    own_due = int(dut.frame_index.value) + 200
    own = gold_config(antenna=1, carrier_hz=-1.26e6)
    await firmware.commit(PAIR_SLAVE, own, None, True, own_due)
    master = gold_config(role=lane.ROLE_MASTER)
    slave = lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0, rel_freq=hz_word(2.0))
    await firmware.commit(PAIR_MASTER, master, slave, True, int(dut.frame_index.value) - 20)
    await tb.wait_samples(8)
    reads.append(("slot 3 as a slave, own start pending", PAIR_SLAVE, *await read_slot_status(tb, PAIR_SLAVE)))
    before_due = int(dut.frame_index.value)
    await tb.wait_until(own_due + 100)
    reads.append(("slot 3 after its apply sample", PAIR_SLAVE, *await read_slot_status(tb, PAIR_SLAVE)))
    await tb.wait_until(own_due + 2 * CODE_PERIOD + 100)
    reads.append(("slot 3 two periods later", PAIR_SLAVE, *await read_slot_status(tb, PAIR_SLAVE)))
    reads.append(("master 2 two periods later", PAIR_MASTER, *await read_slot_status(tb, PAIR_MASTER)))
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)

    log = await tb.read_log()
    if before_due >= own_due:
        errors.append(f"the first status read ended at sample {before_due}, after the own apply sample {own_due}")
    model, lines, wanted, last = model_checks(tb, log, lag, live, reads, found, errors)
    if wanted[0] is None or (wanted[0]["role"], wanted[0]["config_pending"], wanted[0]["restart_pending"]) \
            != (lane.ROLE_SLAVE, 1, 1):
        errors.append(f"the first read does not fall while slot 3 is a slave with its own start pending: the model "
                      f"gives {wanted[0]}")

    # The own start runs slot 3 as a single: its first dump a period after the apply sample, on its own words
    own_dumps = [dump for dump in log.dumps if dump["slot"] == PAIR_SLAVE and dump["index"] >= own_due]
    lines.append(f"own start due at {own_due}, slot 3 dumps after it "
                 f"{[(dump['index'], dump['role'], dump['carr_freq']) for dump in own_dumps[:3]]}")
    if not own_dumps or own_dumps[0]["index"] != own_due + CODE_PERIOD - 1 \
            or own_dumps[0]["carr_freq"] != own.carr_freq or own_dumps[0]["role"] != lane.ROLE_SINGLE:
        errors.append(f"slot 3's own start due at {own_due}: first dump {own_dumps[:1]}, expected a single's dump "
                      f"at {own_due + CODE_PERIOD - 1} on carrier word {own.carr_freq}")
    tb.write_result("pair_commit_meets_own_start.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


QUARTER_CHIP = 1 << 30


@cocotb.test()
async def pair_commit_meets_own_loop_sets(dut):
    """Single 3 on coefficient set 5 writes a start of its own, and a pair start whose slave config names set 0
    makes it master 2's slave until that start applies; from its restart on it runs as a single on set 5."""
    samples = 8000
    tb = await start_bench(dut, samples + 4000, "pair_commit_meets_own_loop_sets")
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    firmware = tb.firmware
    errors = []
    reads = []

    # Set 0 wide and set 5 narrow, both with the code loop closed
    period = GOLD_LENGTH * 4
    wide = LoopPlan(integration=period / 20.46e6, pll=200.0, fll=50.0, dll=10.0, rel=50.0, spacing=1.0,
                    chip_rate=20.46e6 / 4, carrier=1575.42e6)
    narrow = replace(wide, pll=30.0, fll=10.0, dll=2.0)
    await firmware.load_coefficients(0, coefficient_words(wide))
    await firmware.load_coefficients(5, coefficient_words(narrow))
    await start_records(tb)

    single = gold_config(antenna=1, code_rate=QUARTER_CHIP, pull_in_set=5, track_set=5)
    start = int(dut.frame_index.value) + 600
    await firmware.commit(PAIR_SLAVE, single, None, True, start)
    await tb.wait_until(start + 2 * period + 20)

    # Own start 150 samples ahead, then the pair start with an apply index already passed
    written = int(dut.frame_index.value)
    own_due = written + 150
    own = replace(single, carr_freq=5000)
    await firmware.commit(PAIR_SLAVE, own, None, True, own_due)
    master = gold_config(role=lane.ROLE_MASTER, code_rate=QUARTER_CHIP, carr_freq=1000)
    slave = lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, rel_freq=500, pull_in_set=0, track_set=0)
    await firmware.commit(PAIR_MASTER, master, slave, True, int(dut.frame_index.value) - 20)
    await tb.wait_samples(8)
    reads.append(("slot 3 as a slave, own start pending", PAIR_SLAVE, *await read_slot_status(tb, PAIR_SLAVE)))
    before_due = int(dut.frame_index.value)
    await tb.wait_until(own_due + 100)
    reads.append(("slot 3 after its apply sample", PAIR_SLAVE, *await read_slot_status(tb, PAIR_SLAVE)))
    await tb.wait_until(own_due + 8 * period + 400)
    reads.append(("slot 3 eight periods later", PAIR_SLAVE, *await read_slot_status(tb, PAIR_SLAVE)))
    reads.append(("master 2 eight periods later", PAIR_MASTER, *await read_slot_status(tb, PAIR_MASTER)))
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)

    log = await tb.read_log()
    next_dump = start + 3 * period - 1
    if next_dump - written < 300 or before_due >= own_due:
        errors.append(f"own start written at sample {written} before the dump at {next_dump}, and the first "
                      f"status read ended at {before_due} with the start due at {own_due}")
    model, lines, wanted, last = model_checks(tb, log, lag, live, reads, found, errors)
    roles = [read[2]["role"] for read in reads[:2]]
    if roles != [lane.ROLE_SLAVE, lane.ROLE_SINGLE] or wanted[0] is None \
            or (wanted[0]["config_pending"], wanted[0]["restart_pending"]) != (1, 1):
        errors.append(f"slot 3 reads roles {roles} before and after its apply sample, SLAVE then SINGLE expected, "
                      f"and the model gives {wanted[0]} for the first read")

    # Carrier and code words of the single's records from its restart on, on set 5 as the model runs it
    decoded = {(record.index, record.slot): record for record in
               (records.MeasRecord.from_words(words) for words in found)}
    due = [record for record in model.records
           if record.slot == PAIR_SLAVE and own_due <= record.index and record.index + 256 + 64 <= last]
    for record in due:
        seen = decoded.get((record.index, record.slot))
        words = None if seen is None else (seen.role, seen.carr_freq, seen.code_rate)
        if words != (record.role, record.carr_freq, record.code_rate):
            errors.append(f"slot 3 at epoch {record.index}: (role, carrier, code rate) seen {words}, model "
                          f"{(record.role, record.carr_freq, record.code_rate)}")
    lines += [f"slot 3 epoch {record.index}: role {record.role}, carrier 0x{record.carr_freq & 0xFFFF_FFFF:08x}, "
              f"code rate 0x{record.code_rate:08x}" for record in due]
    if len(due) < 4 or due[-1].role != lane.ROLE_SINGLE or due[-1].carr_freq == own.carr_freq \
            or due[-1].code_rate == own.code_rate:
        errors.append(f"{len(due)} model records of slot 3 after {own_due}, and the last does not show a "
                      f"single whose loops have moved its words: {due[-1:]}")
    tb.write_result("pair_commit_meets_own_loop_sets.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)


# Interrupts

def stage_job(firmware):
    """A short Gold-code search: 16 hypotheses, 2 bins, one 254-sample coherent interval, no target."""
    return [("JOB_SOURCE", reg("JOB_CODE_SRC_GOLD") | GOLD_ENTRY << reg("JOB_CODE_INDEX_SHIFT")),
            ("JOB_CODE_LENGTH", 127), ("JOB_LFSR", 0x7F | 0x2D << 16), ("JOB_PERIOD", 254),
            ("JOB_CODE_RATE", 0x8000_0000), ("JOB_CENTER_FREQ", 0), ("JOB_BIN_STEP", 0x0010_0000),
            ("JOB_BINS", 2), ("JOB_HYP", 16 << 16), ("JOB_INTEGRATION", 1 | 1 << 8),
            ("JOB_THRESHOLD", 0), ("JOB_RATIO", 0), ("JOB_TARGET", 0)]


@cocotb.test()
async def irq_host_and_acquisition(dut):
    """COMMIT_ERROR, PUSH_ERROR, ACQ_DONE, ACQ_RECORD, EVENT and ACQ_RING_ERR raised, masked and cleared,
    with the ACQ_DONE events read through the event words."""
    samples = 24_000
    tb = await start_bench(dut, samples + 4000, "irq_host_and_acquisition")
    firmware = tb.firmware
    errors = []
    await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    await firmware.setup_ring(records.RING_ACQ, ACQ_BASE, 16)

    # Start: the entries written before the player started were gap entries, which leave one FE_GAP event
    # and the FE_GAP and EVENT bits; once those are taken, the queue reads 0 and a pop of it is harmless
    status = await firmware.read("IRQ_STATUS")
    startup = await firmware.pop_events(limit=4)
    if status != reg("IRQ_FE_GAP") | reg("IRQ_EVENT") or \
            [(item["kind"], item["slot"], item["detail"]) for item in startup] != [(ingress.EV_FE_GAP, 0, 0)]:
        errors.append(f"after the start-up gap: IRQ_STATUS 0x{status:x}, events {startup}; expected FE_GAP and "
                      "EVENT with one FE_GAP event")
    await tb.write_at(reg("IRQ_STATUS"), reg("IRQ_STICKY_MASK"))
    words = [await firmware.read(name) for name in ("IRQ_STATUS", "IRQ_ENABLE", "IRQ_PENDING", "EVENT_WORD0",
                                                    "EVENT_WORD1", "EVENT_WORD2", "EVENT_WORD3")]
    status = await firmware.read("STATUS")
    response, _ = await tb.write_at(reg("EVENT_POP"), 0)
    if any(words) or status & reg("STATUS_EVENT_PENDING") or response != 0 or dut.irq.value != 0:
        errors.append(f"empty queue: IRQ and event words {[hex(word) for word in words]}, STATUS 0x{status:x}, "
                      f"pop response {response}, irq {dut.irq.value}")

    # Refused commit: slot 16 is past the test build's 16 slots
    for word, value in enumerate(config_words(gold_config())):
        await firmware.write("CFG_FIRST", value, word)
    response, _ = await tb.write_at(reg("COMMIT"), SLOTS)
    commit_status = await firmware.read("COMMIT_STATUS")
    rejects = await firmware.read("COMMIT_REJECT_COUNT")
    reason = (commit_status & reg("COMMIT_REASON_MASK")) >> reg("COMMIT_REASON_SHIFT")
    if response != 2 or not commit_status & reg("COMMIT_STATUS_ERROR") or reason != 1 or rejects != 1:
        errors.append(f"commit to slot {SLOTS}: response {response}, COMMIT_STATUS 0x{commit_status:x}, "
                      f"rejects {rejects}; expected SLVERR, ERROR with reason 1 and 1")
    await irq_check(tb, reg("IRQ_COMMIT_ERROR"), "COMMIT_ERROR", errors)
    await firmware.write("COMMIT_STATUS", reg("COMMIT_STATUS_ERROR"))
    if await firmware.read("COMMIT_STATUS") & reg("COMMIT_STATUS_ERROR"):
        errors.append("COMMIT_STATUS.ERROR did not clear on a write of 1")

    # Jobs until the queue refuses one
    for name, value in stage_job(firmware):
        await firmware.write(name, value)
    accepted = 0
    refused = None
    for push in range(12):
        response = await firmware.axil.write(reg("JOB_PUSH"), (0).to_bytes(4, "little"))
        if int(response.resp) != 0:
            refused = push
            acq_status = await firmware.read("ACQ_STATUS")
            break
        accepted += 1
    if refused is None:
        errors.append("12 pushes accepted by a queue of 8")
    else:
        level = acq_status & reg("ACQ_STATUS_LEVEL_MASK")
        if accepted not in (8, 9) or level != 8 or not acq_status & reg("ACQ_STATUS_FULL") \
                or not acq_status & reg("ACQ_STATUS_PUSH_ERROR"):
            errors.append(f"push {refused} refused after {accepted} accepted, ACQ_STATUS 0x{acq_status:x}; "
                          f"expected a full queue of 8 with PUSH_ERROR")
        rejects = await firmware.read("PUSH_REJECT_COUNT")
        pushes = await firmware.read("PUSH_COUNT")
        if (rejects, pushes) != (1, accepted):
            errors.append(f"PUSH_REJECT_COUNT {rejects}, PUSH_COUNT {pushes}; expected 1 and {accepted}")
        await irq_check(tb, reg("IRQ_PUSH_ERROR"), "PUSH_ERROR", errors)
        await firmware.write("ACQ_STATUS", reg("ACQ_STATUS_PUSH_ERROR"))
        if await firmware.read("ACQ_STATUS") & reg("ACQ_STATUS_PUSH_ERROR"):
            errors.append("ACQ_STATUS.PUSH_ERROR did not clear on a write of 1")

    # First job done: ACQ_DONE, ACQ_RECORD and EVENT, each masked, enabled and cleared in turn
    async def jobs_done(count, limit):
        for _ in range(limit):
            if await firmware.read("ACQ_JOB_COUNT") >= count:
                return True
            await tb.wait_samples(64)
        return False

    if not await jobs_done(1, 200):
        errors.append("no acquisition job finished")
        assert not errors, report(errors)
    await tb.wait_samples(8)
    for bit, name in ((reg("IRQ_ACQ_DONE"), "ACQ_DONE"), (reg("IRQ_ACQ_RECORD"), "ACQ_RECORD"),
                      (reg("IRQ_EVENT"), "EVENT")):
        await irq_check(tb, bit, name, errors)

    # The next record gets SLVERR: the acquisition ring stops and holds its level bit
    written = await firmware.read("RING_WRITE_INDEX", records.RING_ACQ)
    tb.ram.fail_record(ACQ_BASE + 64 * written)
    done = await firmware.read("ACQ_JOB_COUNT")
    await jobs_done(done + 1, 200)
    await tb.wait_samples(8)
    ring_status = await firmware.read("RING_STATUS", records.RING_ACQ)
    if not ring_status & reg("RING_STATUS_ERROR"):
        errors.append(f"acquisition ring status 0x{ring_status:x} after an error response")
    await irq_check(tb, reg("IRQ_ACQ_RING_ERR"), "ACQ_RING_ERR", errors,
                    ("RING_STATUS", reg("RING_STATUS_ERROR"), records.RING_ACQ))

    # Every job finishes and reports, in push order, through the event words
    if not await jobs_done(accepted, 400):
        errors.append(f"only {await firmware.read('ACQ_JOB_COUNT')} of {accepted} jobs finished")
    now = await firmware.sample_index()
    status = await firmware.read("STATUS")
    if not status & reg("STATUS_EVENT_PENDING"):
        errors.append(f"STATUS 0x{status:x} lacks EVENT_PENDING with events queued")
    events = await firmware.pop_events()
    done_events = [item for item in events if item["kind"] == integ.EV_ACQ_DONE]
    numbers = [item["detail"] & 0xFFFF for item in done_events]
    if numbers != list(range(accepted)):
        errors.append(f"ACQ_DONE job numbers {numbers}, expected 0 to {accepted - 1}")
    for item in done_events:
        if item["slot"] != 0 or not item["detail"] >> 16 & 1 or item["detail"] >> 17:
            errors.append(f"ACQ_DONE event {item}: expected slot 0 and detail bit 16 (passed) alone above the number")
    indices = [item["index"] for item in done_events]
    if indices != sorted(indices) or (indices and indices[-1] > now):
        errors.append(f"ACQ_DONE sample indices {indices} out of order or past the sample index {now}")
    other = [item for item in events if item["kind"] not in (integ.EV_ACQ_DONE, integ.EV_RING_DROP)]
    if other:
        errors.append(f"unexpected events {other}")
    word0 = await firmware.read("EVENT_WORD0")
    status = await firmware.read("STATUS")
    if word0 or status & reg("STATUS_EVENT_PENDING"):
        errors.append(f"after popping every event: EVENT_WORD0 0x{word0:x}, STATUS 0x{status:x}")
    assert not errors, report(errors)


@cocotb.test()
async def irq_epochs_and_rings(dut):
    """EPOCH, MEAS_RECORD, RING_DROP, EPOCH_SKIP and MEAS_RING_ERR raised, masked and cleared, with the
    counters and events that go with them."""
    samples = 20_000
    tb = await start_bench(dut, samples + 4000, "irq_epochs_and_rings")
    firmware = tb.firmware
    errors = []
    await tb.start_noise_run(samples, cocotb.RANDOM_SEED)

    # Two running singles and fourteen idle ones, so every epoch has sixteen records
    now = int(dut.frame_index.value)
    for slot in range(SLOTS):
        await firmware.commit(slot, gold_config(), None, slot in (0, 4), now + 600)
    await firmware.setup_ring(records.RING_MEAS, MEAS_BASE, 64)
    first = int(dut.frame_index.value) + 1100
    await firmware.start_epochs(first, EPOCH_PERIOD)

    def epoch(k):
        return first + k * EPOCH_PERIOD

    # Epoch 0: taken and written
    await tb.wait_until(epoch(0) + 700)
    written = await firmware.read("RING_WRITE_INDEX", records.RING_MEAS)
    if written != SLOTS:
        errors.append(f"epoch 0 left {written} records in the ring, expected {SLOTS}")
    await irq_check(tb, reg("IRQ_EPOCH"), "EPOCH", errors)
    await irq_check(tb, reg("IRQ_MEAS_RECORD"), "MEAS_RECORD", errors)

    # Epoch 1 with the ring disabled: every record dropped
    await firmware.write("RING_CTRL", 0, records.RING_MEAS)
    await tb.wait_until(epoch(1) + 700)
    drops = await firmware.read("RING_DROP_COUNT", records.RING_MEAS)
    if drops != SLOTS:
        errors.append(f"RING_DROP_COUNT {drops} after an epoch into a disabled ring, expected {SLOTS}")
    await irq_check(tb, reg("IRQ_RING_DROP"), "RING_DROP", errors)
    await firmware.write("RING_CTRL", reg("RING_CTRL_ENABLE"), records.RING_MEAS)

    # Epochs 2 and 3 with AWREADY held low from before epoch 2 until past epoch 3: epoch 3 is skipped
    await tb.wait_until(epoch(2) - 100)
    tb.ram.aw_channel.pause = True
    await tb.wait_until(epoch(3) + 200)
    skips = await firmware.read("EPOCH_SKIP_COUNT")
    if skips != 1:
        errors.append(f"EPOCH_SKIP_COUNT {skips} with the records of epoch 2 held past epoch 3, expected 1")
    await irq_check(tb, reg("IRQ_EPOCH_SKIP"), "EPOCH_SKIP", errors)
    tb.ram.aw_channel.pause = False

    # Epoch 4: its first record gets SLVERR, the ring stops and its level bit holds irq
    await tb.wait_until(epoch(4) - 100)
    written = await firmware.read("RING_WRITE_INDEX", records.RING_MEAS)
    if written != SLOTS:
        errors.append(f"after epoch 2 the ring holds {written} records, expected {SLOTS}")
    tb.ram.fail_record(MEAS_BASE + 64 * written)
    await tb.wait_until(epoch(4) + 700)
    await irq_check(tb, reg("IRQ_MEAS_RING_ERR"), "MEAS_RING_ERR", errors,
                    ("RING_STATUS", reg("RING_STATUS_ERROR"), records.RING_MEAS))

    # Counters and events of the whole run
    counts = {name: await firmware.read(name) for name in ("EPOCH_COUNT", "EPOCH_SKIP_COUNT", "RECORD_COUNT")}
    drops = await firmware.read("RING_DROP_COUNT", records.RING_MEAS)
    expected = {"EPOCH_COUNT": 4, "EPOCH_SKIP_COUNT": 1, "RECORD_COUNT": 4 * SLOTS}
    if counts != expected:
        errors.append(f"counters {counts}, expected {expected}")
    if drops != 2 * SLOTS:
        errors.append(f"RING_DROP_COUNT {drops}: expected {SLOTS} from the disabled ring and {SLOTS} from the "
                      "stopped one")
    events = await firmware.pop_events()
    skips = [item for item in events if item["kind"] == integ.EV_EPOCH_SKIP]
    ring_drops = [item for item in events if item["kind"] == integ.EV_RING_DROP]
    if [(item["slot"], item["detail"], item["index"]) for item in skips] != [(0, 0, epoch(3))]:
        errors.append(f"EPOCH_SKIP events {skips}, expected one at sample {epoch(3)}")
    if not ring_drops or any(item["slot"] or item["detail"] != records.RING_MEAS for item in ring_drops):
        errors.append(f"RING_DROP events {ring_drops}")
    elif not epoch(1) <= ring_drops[0]["index"] <= epoch(1) + 700:
        errors.append(f"first RING_DROP event at sample {ring_drops[0]['index']}, the drops began after {epoch(1)}")
    assert not errors, report(errors)


# Parity errors at the top level

async def flip_cycle(tb, frames_ahead=8):
    """(frame, cycle) of an idle cycle a little ahead: after the last write-back of the frame's visits (S9 of
    offset 3 is cycle 12) and before the next frame's first read."""
    log = await tb.read_log()
    frame = int(tb.dut.frame_index.value) + frames_ahead
    return frame, log.frame_cycle(frame, tb.frame_cycles) + 14


def scenario_frames(tb, run, log):
    first, last = min(log.frames), max(log.frames)
    return list(model_frames(run.scenario.words, run.lag, run.live, first, last)), first, last


@cocotb.test()
async def parity_code_ram(dut):
    """A chip bit of the tracked master's memory code flipped in the RAM model for three code periods, then
    restored: CODE_PARITY events until the queue is full, degraded dumps, records and counts against the
    model, SLVERR on a host read of the word, EVENT_DROP raised, masked and cleared."""
    samples = 46_000
    tb = await start_bench(dut, samples, "parity_code_ram")
    firmware = tb.firmware
    scenario = scenario_for("parity_code_ram", "0.0025")
    run = await start_scenario_pair(tb, scenario, MEAS_BASE, 256, EPOCH_PERIOD)
    errors = []
    valid_at = await wait_valid(tb, PAIR_SLAVE, 30_000)
    assert valid_at is not None, "the slave never read VALID, so the pair cannot show the error"
    before = await firmware.pop_events(limit=70)

    # Flip chip 71 of the code (word 2 of code 3, bit 7), read the word, restore it three periods later
    word = MEMORY_CODE * 128 + 2
    bit = 7
    stored = firmware.code_words[(0, word)]
    flipped_frame, cycle = await flip_cycle(tb)
    await tb.wait_cycle(cycle)
    code_ram(dut, 0).flip(word, bit)
    response = await firmware.axil.read(reg("CODE_WORD", 0, word), 4)
    data = int.from_bytes(response.data, "little")
    if int(response.resp) != 2 or data != stored ^ (1 << bit):
        errors.append(f"host read of the flipped word: response {int(response.resp)}, data 0x{data:08x}; "
                      f"expected SLVERR with 0x{stored ^ (1 << bit):08x}")
    await tb.wait_samples(3 * 635)
    restored_frame, cycle = await flip_cycle(tb)
    await tb.wait_cycle(cycle)
    code_ram(dut, 0).flip(word, bit)
    response = await firmware.axil.read(reg("CODE_WORD", 0, word), 4)
    if int(response.resp) != 0 or int.from_bytes(response.data, "little") != stored:
        errors.append(f"host read of the restored word: response {int(response.resp)}")

    # Recovery, then the full queue and the counters
    back_at = await wait_valid(tb, PAIR_SLAVE, 20_000)
    if back_at is None:
        errors.append("the slave did not read VALID within 20,000 samples of the restore")
    await tb.wait_samples(2 * EPOCH_PERIOD)
    await irq_check(tb, reg("IRQ_EVENT_DROP"), "EVENT_DROP", errors)
    after = await firmware.pop_events(limit=70)
    drops = await firmware.read("EVENT_DROP_COUNT")
    code_errors = await firmware.read("CODE_PARITY_COUNT")
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)

    log = await tb.read_log()
    frames, first, last = scenario_frames(tb, run, log)
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_parity_model(tb, log, firmware)

    def watch(model_now, index):
        if index in (flipped_frame, restored_frame):
            model_now.corr.code_ram[0].flip_bit(word, bit)

    run_frames(tb, model, log, frames, watch)
    errors += model_errors(log, model, last)
    record_errors, phases_checked = record_checks(log, firmware, model, found, last)
    errors += record_errors
    if model.corr.unspecified:
        errors.append(f"the run reached cases the specification leaves open: {model.corr.unspecified[:4]}")

    expected = model_events(model)
    seen = [event_key(item) for item in before + after if not startup_gap(item, run.live)]
    errors += check_event_prefixes(seen, expected, sorted({key[0] for key in expected + seen}))
    if len(after) != 64:
        errors.append(f"{len(after)} events queued after the flip, expected a full queue of 64")
    if len(seen) + drops != len(expected):
        errors.append(f"{len(seen)} events read and {drops} dropped, the model made {len(expected)}")
    if code_errors != model.corr.counts["code_parity"]:
        errors.append(f"CODE_PARITY_COUNT {code_errors}, the model counts {model.corr.counts['code_parity']}")
    parity = [key for key in expected if key[0] == lane.EV_CODE_PARITY]
    if not parity or {(key[1], key[2]) for key in parity} != {(PAIR_MASTER, word)}:
        errors.append(f"model CODE_PARITY events {parity[:4]}: expected slot {PAIR_MASTER}, lane 0, word {word}")
    degraded = [dump["index"] for dump in log.dumps if dump["slot"] == PAIR_MASTER and dump["degraded"]]
    tb.write_result("parity_code_ram.txt",
                    f"flip from frame {flipped_frame} to {restored_frame}, degraded dumps {degraded}\n"
                    f"code parity errors {code_errors}, events read {len(seen)}, dropped {drops}, carrier "
                    f"phases checked {phases_checked}\n"
                    f"slave valid at {valid_at}, again at {back_at}\n")
    if not degraded or not all(flipped_frame < index <= restored_frame + 635 for index in degraded):
        errors.append(f"degraded dumps of the master at {degraded}, the word was bad from {flipped_frame} "
                      f"to {restored_frame}")
    assert not errors, report(errors)


@cocotb.test()
async def parity_state_reload(dut):
    """The tracked slave's active config word flipped: STATE_PARITY event, reload from the shadow, re-seed
    and VALID again. A running single with both its shadow and active config flipped is turned OFF with
    detail bit 0 set. Dumps, records and events against the model."""
    samples = 46_000
    tb = await start_bench(dut, samples, "parity_state_reload")
    firmware = tb.firmware
    scenario = scenario_for("parity_state_reload", "0.0025")
    taps1, taps2 = GOLD_PAIRS[7]
    await firmware.load_tap(GOLD_ENTRY, 7, taps1, taps2, 0)
    run = await start_scenario_pair(tb, scenario, MEAS_BASE, 256, EPOCH_PERIOD)
    errors = []
    single = SLOTS_PER_LANE
    await firmware.commit(single, gold_config(), None, True, int(dut.frame_index.value) + 600)
    valid_at = await wait_valid(tb, PAIR_SLAVE, 30_000)
    assert valid_at is not None, "the slave never read VALID, so the pair cannot show the error"
    before = await firmware.pop_events(limit=70)

    flipped_frame, cycle = await flip_cycle(tb)
    await tb.wait_cycle(cycle)
    flips = []
    for slot, table in ((PAIR_SLAVE, lane.TABLE_CONFIG), (single, lane.TABLE_SHADOW), (single, lane.TABLE_CONFIG)):
        array, index = table_ram(dut, table, slot, SLOTS_PER_LANE)
        array.flip(index, 0)
        flips.append((cycle, slot, table))

    lost_at = await wait_valid(tb, PAIR_SLAVE, 4000, step=128, valid=False)
    back_at = await wait_valid(tb, PAIR_SLAVE, 20_000)
    if lost_at is None or back_at is None:
        errors.append(f"after the flip the slave read VALID 0 at {lost_at} and 1 again at {back_at}")
    await tb.wait_samples(2 * EPOCH_PERIOD)
    after = await firmware.pop_events(limit=70)
    state_errors = await firmware.read("STATE_PARITY_COUNT")
    await firmware.write("SLOT_STATUS_INDEX", single)
    single_state = await firmware.read("SLOT_STATUS_STATE")
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)

    log = await tb.read_log()
    frames, first, last = scenario_frames(tb, run, log)
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_parity_model(tb, log, firmware, flips)
    run_frames(tb, model, log, frames)
    errors += model_errors(log, model, last)
    errors += compare_records(found, model.records, last)
    decoded = [records.MeasRecord.from_words(words) for words in found]
    errors += record_invariants([record for record in decoded if record.slot != single], 2, EPOCH_PERIOD)[0]
    phase_errors, phases_checked = carrier_phase_invariants(log, firmware, decoded)
    errors += phase_errors
    if model.corr.unspecified:
        errors.append(f"the run reached cases the specification leaves open: {model.corr.unspecified[:4]}")

    expected = model_events(model)
    seen = [event_key(item) for item in before + after if not startup_gap(item, run.live)]
    errors += check_event_prefixes(seen, expected, sorted({key[0] for key in expected + seen}))
    if len(seen) != len(expected):
        errors.append(f"{len(seen)} events read, the model made {len(expected)}")
    parity = [(key[1], key[2]) for key in seen if key[0] == lane.EV_STATE_PARITY]
    if sorted(parity) != [(PAIR_SLAVE, 0), (single, 1)] or state_errors != 2:
        errors.append(f"STATE_PARITY events (slot, detail) {parity} and count {state_errors}; expected "
                      f"({PAIR_SLAVE}, 0), ({single}, 1) and 2")
    if single_state & reg("SLOT_ROLE_MASK"):
        errors.append(f"slot {single} reads SLOT_STATUS_STATE 0x{single_state:x}, not OFF")

    # The slave's records: invalid from the first epoch after the flip, a slip flagged by the re-seed, then
    # valid again
    slave_records = [record for record in decoded if record.slot == PAIR_SLAVE and record.index > flipped_frame]
    recovered = [record for record in slave_records if record.valid]
    marked = [record for record in slave_records if record.slip
              and (not recovered or record.index <= recovered[0].index)]
    if not slave_records or slave_records[0].valid or not marked or not recovered:
        errors.append("slave records after the flip (epoch, valid, slip): "
                      f"{[(record.index, record.valid, record.slip) for record in slave_records[:8]]}")
    late_single = [record.index for record in decoded if record.slot == single and record.index > flipped_frame + 64]
    if late_single:
        errors.append(f"records of slot {single} after it was turned OFF, at epochs {late_single[:4]}")
    tb.write_result("parity_state_reload.txt",
                    f"flip at frame {flipped_frame}; slave valid at {valid_at}, invalid at {lost_at}, valid again "
                    f"at {back_at}; carrier phases checked {phases_checked}\n"
                    f"slave records after the flip (epoch, valid, slip): "
                    f"{[(record.index, record.valid, record.slip) for record in slave_records]}\n")
    assert not errors, report(errors)


# Resets of one domain in mid-traffic

async def quiet_outputs(tb, cycles, errors, what):
    names = ("m_axi_awvalid", "m_axi_wvalid", "s_axil_awready", "s_axil_wready", "s_axil_arready",
             "s_axil_bvalid", "s_axil_rvalid", "irq")
    for _ in range(cycles):
        await RisingEdge(tb.dut.clk)
        await ReadOnly()
        held = {name: int(getattr(tb.dut, name).value) for name in names}
        if any(held.values()):
            errors.append(f"{what}: {held}")
            return


@cocotb.test()
async def reset_core_alone(dut):
    """Core reset with records, a register write and a write response in flight and the fe side running;
    a register write and a late write response in the first cycle after it; then traffic again from reset
    values, checked against the model."""
    samples = 30_000
    tb = await start_bench(dut, samples + 4000, "reset_core_alone")
    firmware = tb.firmware
    errors = []
    await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    first_epoch = await start_traffic(tb)
    await firmware.write("IRQ_ENABLE", reg("IRQ_ALL_MASK"))
    await tb.wait_until(first_epoch + EPOCH_PERIOD + 200)

    # Write responses withheld, a write address without its data, then reset at the next burst
    tb.ram.b_channel.pause = True
    bursts = len(tb.ram.bursts)
    while len(tb.ram.bursts) == bursts and dut.m_axi_awvalid.value != 1:
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_axil_awaddr.value = reg("SCRATCH")
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    reset_line = (await tb.read_log()).line_count
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    tb.ram.b_channel.pause = False
    await quiet_outputs(tb, 12, errors, "during core reset")

    # Release, with a register write and an error write response both offered in the first cycle after it
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_axil_awaddr.value = reg("SCRATCH")
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0x5A5A_0001
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.m_axi_bid.value = records.RING_MEAS
    dut.m_axi_bresp.value = 2
    dut.m_axi_bvalid.value = 1
    taken = {}
    response = None
    for edge in range(1, 16):
        await RisingEdge(dut.clk)
        for name in ("s_axil_awready", "s_axil_wready"):
            if name not in taken and getattr(dut, name).value == 1:
                taken[name] = edge
        if dut.s_axil_bvalid.value == 1:
            response = (edge, int(dut.s_axil_bresp.value))
        await FallingEdge(dut.clk)
        if edge == 1:
            dut.m_axi_bvalid.value = 0
        if "s_axil_awready" in taken:
            dut.s_axil_awvalid.value = 0
        if "s_axil_wready" in taken:
            dut.s_axil_wvalid.value = 0
        if response is not None:
            break
    dut.s_axil_bready.value = 0
    dut.m_axi_bresp.value = 0
    tb.axil.write_if.b_channel.clear()
    if taken != {"s_axil_awready": 5, "s_axil_wready": 5} or response is None or response[1] != 0:
        errors.append(f"first-cycle write: taken at edges {taken} (expected 5), response {response}")

    # Reset values, the written scratch word, and the late error response ignored
    values = {name: await firmware.read(name) for name in
              ("SCRATCH", "CONTROL", "IRQ_STATUS", "IRQ_ENABLE", "EPOCH_PERIOD", "EPOCH_CTRL", "COMMIT_COUNT",
               "EPOCH_COUNT", "RECORD_COUNT", "UNDERFLOW_COUNT", "EVENT_WORD0")}
    ring = {name: await firmware.read(name, records.RING_MEAS) for name in
            ("RING_WRITE_INDEX", "RING_CTRL", "RING_STATUS", "RING_DROP_COUNT", "RING_SIZE")}
    expected = dict.fromkeys(values, 0)
    expected.update(SCRATCH=0x5A5A_0001, EPOCH_PERIOD=20460)
    if values != expected:
        errors.append(f"registers after core reset {values}, expected {expected}")
    if ring != {"RING_WRITE_INDEX": 0, "RING_CTRL": 0, "RING_STATUS": reg("RING_STATUS_FULL"),
                "RING_DROP_COUNT": 0, "RING_SIZE": 0}:
        errors.append(f"ring 0 after core reset and a late error response {ring}")
    index = await firmware.sample_index()
    if index > 64:
        errors.append(f"sample index {index} shortly after core reset")

    # Traffic again from scratch, checked against the model from the reset on
    tb.firmware = firmware = Firmware(tb.axil)
    tb.ram.bursts.clear()
    await tb.load_tables()
    lag, live = await tb.find_lag(tb.words, skip_lines=reset_line)
    first_epoch = await start_traffic(tb, MEAS_BASE + 0x8000)
    await tb.wait_until(first_epoch + 3 * EPOCH_PERIOD + 600)
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE + 0x8000)
    underflows = await firmware.read("UNDERFLOW_COUNT")
    log = await tb.read_log(reset_line)
    frames, first, last = tb.frames(log, lag, live)
    if first != 0:
        errors.append(f"the first frame after core reset has sample index {first}")
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_parity_model(tb, log, firmware)
    run_frames(tb, model, log, frames)
    errors += model_errors(log, model, last)
    errors += compare_records(found, model.records, last)
    errors += record_invariants([records.MeasRecord.from_words(words) for words in found], 5, EPOCH_PERIOD)[0]
    if len(found) != 4 * 5:
        errors.append(f"{len(found)} records after the reset, expected 4 epochs of 5")
    if underflows:
        errors.append(f"UNDERFLOW_COUNT {underflows}: frames before the first priming count nothing")
    for number, burst in enumerate(tb.ram.bursts):
        if burst["awaddr"] != MEAS_BASE + 0x8000 + 64 * number:
            errors.append(f"burst {number} after reset at 0x{burst['awaddr']:x}")
    assert not errors, report(errors)


@cocotb.test()
async def reset_fe_alone(dut):
    """fe reset for 24 sample periods while slots run: one underflow and its event and interrupt, blank
    frames on which every NCO keeps moving, the first sample after release taken at fe edge 5, and every
    dump and record against the model; the core answers registers throughout."""
    samples = 16_000
    tb = await start_bench(dut, samples + 4000, "reset_fe_alone")
    firmware = tb.firmware
    errors = []
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    first_epoch = await start_traffic(tb)
    await tb.wait_until(first_epoch + 300)
    await firmware.pop_events(limit=70)
    # Entries written before the player started were gap entries, so counts are taken from here
    before = {name: await firmware.read(name) for name in ("UNDERFLOW_COUNT", "OVERFLOW_COUNT", "GAP_COUNT")}

    await FallingEdge(dut.fe_clk)
    dut.fe_rst_n.value = 0
    reset_frame = int(dut.frame_index.value)
    during = [await firmware.sample_index() for _ in range(2)]
    if not during[0] < during[1]:
        errors.append(f"sample index {during} during the fe reset")
    for _ in range(24):
        await FallingEdge(dut.fe_clk)
    dut.fe_rst_n.value = 1
    seen = []
    for edge in range(1, 6):
        await RisingEdge(dut.fe_clk)
        seen.append((edge, int(dut.player_lines.value) - 1, int(dut.fe_valid.value), int(dut.fe_data.value)))
    release_frame = int(dut.frame_index.value)
    _, line5, valid5, word5 = seen[-1]
    await tb.wait_until(first_epoch + 5 * EPOCH_PERIOD + 600)
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)
    counts = {name: await firmware.read(name) - before[name] for name in before}
    events = await firmware.pop_events()
    status = await firmware.read("IRQ_STATUS")

    # Frames around the hole: one mapping before, blanks, a new mapping from the edge-5 sample on
    log = await tb.read_log()
    blanks = sorted(index for index, (blank, _) in log.frames.items() if blank and index >= reset_frame)
    underflow_frame = blanks[0] if blanks else None
    refill = min((index for index, (blank, _) in log.frames.items() if not blank and index > reset_frame
                  and (underflow_frame is None or index > underflow_frame)), default=None)
    if underflow_frame is None or not reset_frame <= underflow_frame <= reset_frame + 2:
        errors.append(f"first blank frame {underflow_frame}, the fe reset began in frame {reset_frame}")
    if refill is None or not valid5 or log.frames[refill][1] != word5:
        errors.append(f"first frame after the fe reset {refill}: word "
                      f"{log.frames[refill][1] if refill is not None else None:08x}, the sample at fe edge 5 "
                      f"was line {line5} word {word5:08x}")
        assert not errors, report(errors)
    if not release_frame + 7 <= refill <= release_frame + 12:
        errors.append(f"first frame after the fe reset at {refill}, the fifth fe edge was in frame "
                      f"{release_frame}; priming at 8 entries puts it 8 to 11 frames later")
    new_lag = refill - line5
    first, last = min(log.frames), max(log.frames)
    frames = []
    for index, blank, word in model_frames(tb.words, lag, live, first, last):
        if index >= refill:
            line = index - new_lag
            blank = not 0 <= line < len(tb.words)
            word = 0 if blank else int(tb.words[line])
        elif index >= underflow_frame:
            blank, word = True, 0
        frames.append((index, blank, word))
    mismatch = check_frames(log, frames)
    if mismatch is not None:
        errors.append(f"u_corr took frames that are not the stream file's: {mismatch}")
    model = build_parity_model(tb, log, firmware)
    run_frames(tb, model, log, frames)
    errors += model_errors(log, model, last)
    errors += compare_records(found, model.records, last)
    errors += record_invariants([records.MeasRecord.from_words(words) for words in found], 5, EPOCH_PERIOD)[0]
    if counts != {"UNDERFLOW_COUNT": 1, "OVERFLOW_COUNT": 0, "GAP_COUNT": 0}:
        errors.append(f"ingress counts over the reset {counts}, expected one underflow")
    fe_events = [(item["kind"], item["slot"], item["detail"], item["index"]) for item in events
                 if item["kind"] in (ingress.EV_FE_UNDERFLOW, ingress.EV_FE_OVERFLOW, ingress.EV_FE_GAP)
                 and item["index"] >= reset_frame]
    if fe_events != [(integ.EV_FE_UNDERFLOW, 0, 0, underflow_frame)]:
        errors.append(f"ingress events {fe_events}, expected one FE_UNDERFLOW at {underflow_frame}")
    if not status & reg("IRQ_FE_UNDERFLOW"):
        errors.append(f"IRQ_STATUS 0x{status:x} lacks FE_UNDERFLOW")
    else:
        await irq_check(tb, reg("IRQ_FE_UNDERFLOW"), "FE_UNDERFLOW", errors)
    tb.write_result("reset_fe_alone.txt",
                    f"fe reset from frame {reset_frame}, underflow at {underflow_frame}, fifth fe edge in frame "
                    f"{release_frame}, first live frame {refill} (line {line5})\n")
    assert not errors, report(errors)


# Every slot active in mixed run-time modes

SEC_LONG_SEED = 128


def mixed_configs(scenario, first_start, lag):
    """Sixteen slots: singles and pairs on both bands and antennas, memory and Gold codes, BOC(1,1), two
    secondary codes, integrations of 1 to 20 periods, four coefficient pairs and two spacings.

    Each slot starts at a code epoch of its band's signal with the truth's Doppler plus a small error, so
    most of them pull in; dumps and records are compared with the model whether they lock or not.
    """
    slots = {}

    def start_for(antenna, band, offset):
        # Of the next eight code epochs, the one where the signal's carrier phase is nearest a half cycle,
        # as the slot starts at phase zero and this keeps the pull-in short
        line, rate = scenario.code_epoch_after(first_start - lag + offset, antenna, band)
        length = scenario.code(band)["length"]
        candidates = [int(round(line + n * length / rate)) for n in range(8)]
        line = min(candidates, key=lambda candidate: abs(
            (scenario.truth_at("carrier_phase", candidate, 0, antenna, band) + 0.25) % 0.5 - 0.25))
        doppler = scenario.truth_at("carrier_freq", line, 0, antenna, band)
        return line + lag, rate, doppler

    def single(slot, band, antenna=0, memory=None, gold_entry=1, boc=0, sec=None, periods=1, sets=(0, 1),
               spacing=16, offset=0, error_hz=1.0):
        apply_index, rate, doppler = start_for(antenna, band, offset)
        spec = scenario.code(band)
        length = spec["length"] if memory is None or memory[1] is None else memory[1]
        config = lane.SlotConfig(
            role=lane.ROLE_SINGLE, antenna=antenna, band=band,
            code_src=lane.CODE_SRC_MEMORY if memory is not None else lane.CODE_SRC_GOLD,
            code_index=memory[0] if memory is not None else gold_entry, code_length=length,
            lfsr1_init=spec.get("init1", 0), lfsr2_init=spec.get("init2", 0), boc=boc,
            sec_enable=int(sec is not None), sec_index=sec or 0, periods=periods, spacing=spacing,
            pull_in_set=sets[0], track_set=sets[1], carr_freq=hz_word(doppler + error_hz),
            code_rate=int(round(rate * 2 ** 32)))
        return config, apply_index

    def pair(slot, band, slave_antenna=1, **options):
        config, apply_index = single(slot, band, **options)
        return (replace(config, role=lane.ROLE_MASTER),
                lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=slave_antenna, band=band,
                                rel_freq=hz_word(0.5)), apply_index)

    # Lane 0: Gold single, BOC memory single with the 128-chip code over 20 periods, memory pair
    slots[0] = single(0, 0)
    slots[1] = single(1, 1, memory=(MEMORY_CODE, None), boc=1, sec=1, periods=20, sets=(2, 3), offset=40)
    slots[2] = pair(2, 1, memory=(MEMORY_CODE, None), sets=(2, 3), offset=80)
    # Lane 1: Gold pair at spacing 8, BOC Gold single on antenna 1 over four periods, memory single with the
    # signal's 10-chip code over five periods
    slots[4] = pair(4, 0, spacing=8, offset=120)
    slots[6] = single(6, 0, antenna=1, boc=1, periods=4, sets=(4, 5), offset=160)
    slots[7] = single(7, 1, antenna=1, memory=(MEMORY_CODE, None), sec=0, periods=5, sets=(2, 3), offset=200)
    # Lane 2: memory pair with the 10-chip code over two periods, Gold pair at spacing 4 with other gains
    slots[8] = pair(8, 1, memory=(MEMORY_CODE, None), sec=0, periods=2, sets=(2, 3), offset=240)
    slots[10] = pair(10, 0, spacing=4, sets=(6, 7), offset=280)
    # Lane 3: band 0 code from memory, second Gold entry on band 1, BOC Gold pair
    slots[12] = single(12, 0, memory=(0, 127), offset=320)
    slots[13] = single(13, 1, antenna=1, gold_entry=2, periods=5, sets=(6, 7), offset=360, error_hz=-4.0)
    slots[14] = pair(14, 0, boc=1, sets=(4, 5), offset=400)
    return slots


async def mixed_modes_run(dut, name, gap=None):
    samples = 30_000
    tb = await start_bench(dut, samples + 2000, name)
    firmware = tb.firmware
    errors = []
    options = {"gaps": f"{gap[0]}:{gap[1]}"} if gap is not None else {}
    scenario = Scenario.make(REPO / "build" / "top_events" / "scenarios" / f"{name}_{cocotb.RANDOM_SEED}",
                             short=True, cn0=CN0, seconds="0.0016", seed=cocotb.RANDOM_SEED, no_data=True,
                             **options)
    tb.words, tb.valid = scenario.words, scenario.valid

    # Tables: codes in every lane, two tap entries, two secondary codes, eight coefficient sets
    tb.link_stream(scenario.folder / "fe.hex")
    band0 = scenario.code(0)
    await firmware.load_tap(1, band0["degree"], band0["taps1"], band0["taps2"], 0)
    taps1, taps2 = GOLD_PAIRS[7]
    await firmware.load_tap(2, 7, taps1, taps2, 0)
    for lane_number in range(4):
        await firmware.load_memory_code(lane_number, MEMORY_CODE, scenario.chips(1))
    await firmware.load_memory_code(3, 0, scenario.chips(0))
    signal_code = scenario.meta["satellites"][0]["secondary"][1]
    await load_secondary(firmware, 0, len(signal_code),
                         sum(1 << chip for chip, value in enumerate(signal_code) if value < 0))
    long_code = random.Random(SEC_LONG_SEED).getrandbits(128)
    await load_secondary(firmware, 1, 128, long_code)
    bands = scenario.meta["bands"]
    # Sets 0 and 1 for band 0 and 2 and 3 for band 1 at the bandwidths of the pair tests, 4 to 7 narrower
    for number in range(4):
        band = number % 2
        chip_rate = bands[band]["code_rate"]
        plan = LoopPlan(integration=635 / 20.46e6, pll=100.0 - 25 * (number // 2), fll=50.0 - 15 * (number // 2),
                        dll=10.0 - 3 * (number // 2), rel=50.0 - 10 * (number // 2), spacing=1.0,
                        chip_rate=chip_rate, carrier=bands[band]["carrier_hz"])
        await firmware.load_coefficients(2 * number, coefficient_words(plan, True))
        await firmware.load_coefficients(2 * number + 1, coefficient_words(plan, False))
    await firmware.load_thresholds(short_code_thresholds(10 ** (CN0 / 10) * 635 / 20.46e6).words())
    await firmware.write("INGRESS_CTRL", 0)
    await firmware.write("CONTROL", reg("CONTROL_ENABLE"))
    await firmware.setup_ring(records.RING_MEAS, MEAS_BASE, 512)
    rng = random.Random(cocotb.RANDOM_SEED)

    def pauses():
        while True:
            yield rng.random() < 0.3

    for channel in (tb.ram.aw_channel, tb.ram.w_channel, tb.ram.b_channel):
        channel.set_pause_generator(pauses())
    await tb.play()
    lag, live = await tb.find_lag(scenario.words)

    # Every slot started, then a config change and a restart in mid-run
    now = int(dut.frame_index.value)
    slots = mixed_configs(scenario, now + 1200, lag)
    for slot, entry in sorted(slots.items()):
        if len(entry) == 3:
            await firmware.commit(slot, entry[0], entry[1], True, entry[2])
        else:
            await firmware.commit(slot, entry[0], None, True, entry[1])
    first_epoch = int(dut.frame_index.value) + 1500
    await firmware.start_epochs(first_epoch, EPOCH_PERIOD)
    # Ingress count and queue emptied before the gap, so that the start-up gap and events stay out
    quiet_from = gap[0] + lag - 400 if gap is not None else first_epoch + 3 * EPOCH_PERIOD
    await tb.wait_until(quiet_from)
    gaps_before = await firmware.read("GAP_COUNT")
    await firmware.pop_events(limit=70)
    await tb.write_at(reg("IRQ_STATUS"), reg("IRQ_FE_GAP"))
    await tb.wait_until(first_epoch + 5 * EPOCH_PERIOD)
    await firmware.commit(12, replace(slots[12][0], spacing=6, track_set=5), None, False, 0)
    restart_at = int(dut.frame_index.value) + 900
    await firmware.commit(0, replace(slots[0][0], carr_freq=slots[0][0].carr_freq + 20_000), None, True, restart_at)
    await tb.wait_until(first_epoch + 21 * EPOCH_PERIOD + 600)

    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)
    counts = {name: await firmware.read(name) for name in
              ("LATE_UPDATE_COUNT", "DUMP_OVERRUN_COUNT", "EPOCH_SKIP_COUNT", "UNDERFLOW_COUNT", "OVERFLOW_COUNT",
               "GAP_COUNT")}
    events = await firmware.pop_events(limit=70)
    gap_status = await firmware.read("IRQ_STATUS") & reg("IRQ_FE_GAP")
    if gap is not None and gap_status:
        await irq_check(tb, reg("IRQ_FE_GAP"), "FE_GAP", errors)
    elif gap is not None or gap_status:
        errors.append(f"IRQ_STATUS.FE_GAP is {int(bool(gap_status))} after a run {'with' if gap else 'without'} "
                      "a gap")
    log = await tb.read_log()
    first, last = min(log.frames), max(log.frames)
    frames = list(gap_frames(scenario.words, scenario.valid, lag, live, first, last))
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_parity_model(tb, log, firmware)
    run_frames(tb, model, log, frames)
    errors += model_errors(log, model, last)
    errors += compare_records(found, model.records, last)
    decoded = [records.MeasRecord.from_words(words) for words in found]
    invariant_errors, groups = record_invariants(decoded, SLOTS, EPOCH_PERIOD)
    errors += invariant_errors
    phase_errors, phases_checked = carrier_phase_invariants(log, firmware, decoded)
    errors += phase_errors

    gap_lines = int(np.count_nonzero(~scenario.valid[max(0, quiet_from - lag):max(0, last - lag)]))
    counts["GAP_COUNT"] -= gaps_before
    expected_counts = dict.fromkeys(counts, 0)
    expected_counts["GAP_COUNT"] = gap_lines
    if counts != expected_counts:
        errors.append(f"counters {counts}, expected {expected_counts}")
    gap_events = [item for item in events if item["kind"] == ingress.EV_FE_GAP]
    if gap is not None:
        gap_start = gap[0] + lag
        if [(item["slot"], item["detail"], item["index"]) for item in gap_events] != [(0, 0, gap_start)]:
            errors.append(f"FE_GAP events {gap_events}, expected one at sample {gap_start}")
        # Every active slot has a dump whose integration spans the gap, and each matched the model above
        spanning = {dump["slot"] for dump in log.dumps
                    if dump["index"] - dump["samples"] < gap_start and dump["index"] > gap_start + gap[1]}
        active = {slot for slot, entry in slots.items()}
        if not active <= spanning:
            errors.append(f"slots {sorted(active - spanning)} have no dump across the gap")
    elif gap_events:
        errors.append(f"FE_GAP events without a gap: {gap_events}")
    longer = {slot: [dump["periods"] for dump in log.dumps if dump["slot"] == slot and dump["periods"] > 1]
              for slot in (7, 8)}
    if not all(longer.values()):
        errors.append(f"dumps over more than one period of slots 7 and 8: {longer}; the configured "
                      "integrations were never reached")
    running = {record.slot for record in decoded if record.index == groups[-1][0].index} if groups else set()
    if len(running) != SLOTS:
        errors.append(f"the last epoch has records of {len(running)} slots, expected all {SLOTS}")
    states = {slot: model.state_changes(slot)[-1][2] if model.state_changes(slot) else None for slot in range(SLOTS)}
    tb.write_result(f"{name}.txt",
                    f"records {len(found)} over {len(groups)} epochs, carrier phases checked {phases_checked}\n"
                    f"dumps {len(log.dumps)}, updates {len(log.updates)}, gap lines {gap_lines}\n"
                    f"dumps over several periods (slot: periods) {longer}\n"
                    f"last state of each slot in the model: {states}\n")
    assert not errors, report(errors)


@cocotb.test()
async def mixed_modes(dut):
    """All 16 slots in mixed modes against the model, with the three invariants on every record and random
    pauses on the record writes."""
    await mixed_modes_run(dut, "mixed_modes")


@cocotb.test()
async def fifo_gap_all_slots(dut):
    """The mixed-mode run with 300 samples of fe_valid low: every slot skips the gap identically."""
    await mixed_modes_run(dut, "fifo_gap_all_slots", gap=(9000, 300))


@cocotb.test()
async def irq_nav_ring(dut):
    """NAV_RECORD and NAV_RING_ERR raised, masked and cleared: a single and a pair master on the same
    signal reach TRACK with one-period symbols, a restart of each closes its open packet, the first packet
    is written and the second gets SLVERR."""
    tb = await start_bench(dut, 44_000, "irq_nav_ring")
    firmware = tb.firmware
    errors = []
    scenario = scenario_for("irq_nav_ring", "0.002")
    await firmware.setup_ring(records.RING_NAV, NAV_BASE, 16)
    run = await start_scenario_pair(tb, scenario, MEAS_BASE, 256, EPOCH_PERIOD, bit_periods=1)
    single = replace(run.setup.master, role=lane.ROLE_SINGLE)
    await firmware.commit(0, single, None, True, run.setup.apply_index)

    async def wait_track(slot, limit):
        await firmware.write("SLOT_STATUS_INDEX", slot)
        for _ in range(limit // 256):
            state = await firmware.read("SLOT_STATUS_STATE")
            if (state & reg("SLOT_STATE_MASK")) >> reg("SLOT_STATE_SHIFT") == integ.CH_TRACK:
                return True
            await tb.wait_samples(256)
        return False

    tracking = [await wait_track(slot, 30_000) for slot in (0, PAIR_MASTER)]
    assert all(tracking), f"TRACK reached by slots 0 and {PAIR_MASTER}: {tracking}"
    await tb.wait_samples(4 * 635)

    # A restart of the single closes its packet, which is written
    await firmware.commit(0, single, None, True, int(dut.frame_index.value) + 700)
    for _ in range(40):
        if await firmware.read("RING_WRITE_INDEX", records.RING_NAV) >= 1:
            break
        await tb.wait_samples(128)
    else:
        errors.append("no navigation packet after the restart of the single")
    await irq_check(tb, reg("IRQ_NAV_RECORD"), "NAV_RECORD", errors)
    words = tb.read_raw_record(NAV_BASE, 0)
    log = await tb.read_log()
    index, slot, count = words[0] & INDEX_MASK, (words[0] >> 48) & 0x7F, words[0] >> 56
    number, per_symbol, bit_sync = words[1] & 0xFFFF, (words[1] >> 16) & 0xFF, (words[1] >> 24) & 1
    dumps = {dump["index"] for dump in log.dumps if dump["slot"] == 0}
    if (slot, number, per_symbol, bit_sync) != (0, 0, 1, 1) or not 1 <= count <= 48 or index not in dumps:
        errors.append(f"first packet: slot {slot}, number {number}, dumps per symbol {per_symbol}, bit sync "
                      f"{bit_sync}, {count} symbols from the dump at {index}")

    # The master's packet meets an error response: the ring stops and holds its level bit
    tb.ram.fail_record(NAV_BASE + 64)
    await firmware.commit(PAIR_MASTER, run.setup.master, run.setup.slave, True, int(dut.frame_index.value) + 700)
    for _ in range(40):
        if await firmware.read("RING_STATUS", records.RING_NAV) & reg("RING_STATUS_ERROR"):
            break
        await tb.wait_samples(128)
    else:
        errors.append("the navigation ring did not stop on the error response")
    await irq_check(tb, reg("IRQ_NAV_RING_ERR"), "NAV_RING_ERR", errors,
                    ("RING_STATUS", reg("RING_STATUS_ERROR"), records.RING_NAV))
    written = await firmware.read("RING_WRITE_INDEX", records.RING_NAV)
    drops = await firmware.read("RING_DROP_COUNT", records.RING_NAV)
    if (written, drops) != (1, 1):
        errors.append(f"navigation ring write index {written} and drops {drops}, expected 1 and 1")
    assert not errors, report(errors)


@cocotb.test()
async def irq_fe_overflow(dut):
    """fe_clk 1% fast: once the FIFO is full every extra write is dropped, counted and reported by one
    FE_OVERFLOW event, and FE_OVERFLOW is raised, masked and cleared."""
    cocotb.start_soon(cycle_watchdog(8000 * FRAME_CYCLES, "irq_fe_overflow"))
    tb = EventsBench(dut)
    await tb.start(fe_period_ps=CORE_PS * FRAME_CYCLES * 99 // 100)
    firmware = tb.firmware
    errors = []
    tb.noise_stream(8000, cocotb.RANDOM_SEED)
    await tb.load_tables()
    await tb.play()
    await tb.wait_samples(3000)
    await firmware.pop_events(limit=70)
    first = await firmware.read("OVERFLOW_COUNT")
    await tb.wait_samples(1000)
    counted = await firmware.read("OVERFLOW_COUNT") - first
    await irq_check(tb, reg("IRQ_FE_OVERFLOW"), "FE_OVERFLOW", errors)
    events = await firmware.pop_events(limit=70)
    last = await firmware.read("OVERFLOW_COUNT") - first
    underflows = await firmware.read("UNDERFLOW_COUNT")
    overflow_events = [item for item in events if item["kind"] == ingress.EV_FE_OVERFLOW]
    if not 5 <= counted:
        errors.append(f"{counted} overflows in 1,000 samples with the sample clock 1% fast, expected about 10")
    if not counted <= len(overflow_events) <= last or any(item["slot"] or item["detail"] for item in overflow_events):
        errors.append(f"{len(overflow_events)} FE_OVERFLOW events for {counted} to {last} dropped writes")
    if underflows:
        errors.append(f"UNDERFLOW_COUNT {underflows} with the sample clock fast")
    assert not errors, report(errors)


# Event order across sources

STORM_LINE = 9000
STORM_GAPS = ((0, 1), (2, 1), (4, 2), (9, 5))
STORM_PULSES = ((1, (0,)), (3, (1, 3)), (7, (0, 1, 2, 3)), (16, (2,)))
PULSE_BYTE = 0x88
STORM_THRESHOLD = 100
STORM_HOLD = 1
STORM_WINDOW = 1024
STORM_SLOT = 12


@cocotb.test()
async def event_order_sources(dut):
    """Ingress gaps, pulses and a window end, code parity errors, restart jobs, an epoch skip, a finished
    job and a ring drop all within a few dozen samples: each source's events read through the event words
    equal its model's, in the order they occurred. The order across sources is free and only reported."""
    samples = 13_000
    tb = await start_bench(dut, samples + 3000, "event_order_sources")
    firmware = tb.firmware
    errors = []
    rng = np.random.default_rng(cocotb.RANDOM_SEED)

    # Stream with the storm's gaps and pulses, a random memory code on lane 3
    tb.noise_stream(samples, cocotb.RANDOM_SEED, gaps=[(STORM_LINE + start, length) for start, length in STORM_GAPS])
    for offset, streams in STORM_PULSES:
        word = int(tb.words[STORM_LINE + offset])
        for stream in streams:
            word = (word & ~(0xFF << (8 * stream))) | (PULSE_BYTE << (8 * stream))
        tb.words[STORM_LINE + offset] = word
    tb.write_stream(tb.valid, tb.words)
    await firmware.load_memory_code(3, MEMORY_CODE, rng.choice([-1, 1], GOLD_LENGTH))
    await tb.load_tables()
    await firmware.write("BLANK_HOLD", every_stream(STORM_HOLD))
    await firmware.write("BLANK_CTRL", every_stream(STORM_THRESHOLD))
    await tb.play()
    lag, live = await tb.find_lag(tb.words)
    storm = STORM_LINE + lag

    # Slots whose dumps fall on the storm, epochs on it, the acquisition ring left disabled
    base = storm - 3 * CODE_PERIOD + 1
    memory = gold_config(band=1, code_src=lane.CODE_SRC_MEMORY, code_index=MEMORY_CODE)
    await firmware.commit(PAIR_MASTER, gold_config(role=lane.ROLE_MASTER),
                          lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0), True, base)
    await firmware.commit(0, gold_config(), None, True, base - 1)
    await firmware.commit(5, gold_config(antenna=1, band=1, carrier_hz=-2.5e6), None, True, base + 2)
    await firmware.commit(9, gold_config(band=1, spacing=8), None, True, base + 5)
    await firmware.commit(STORM_SLOT, memory, None, True, base + 1)
    await firmware.setup_ring(records.RING_MEAS, MEAS_BASE, 64)
    await firmware.start_epochs(storm - 2 * EPOCH_PERIOD, EPOCH_PERIOD)

    # A first job gives the time from push to finish, so the second can be pushed to finish at the storm
    for name, value in stage_job(firmware):
        await firmware.write(name, value)
    pushes = []
    finished = []

    async def push_and_wait(number):
        pushes.append(await firmware.sample_index())
        await firmware.write("JOB_PUSH", 0)
        for _ in range(400):
            if await firmware.read("ACQ_JOB_COUNT") > number:
                finished.append(int(dut.frame_index.value))
                return
            await tb.wait_samples(16)
        raise AssertionError(f"job {number} did not finish within 6,400 samples")

    await push_and_wait(0)
    duration = finished[0] - pushes[0]
    assert int(dut.frame_index.value) + 600 < storm - duration, \
        f"a job takes {duration} samples, too long to place the second one at the storm"

    log = await tb.read_log()
    flip_frame, restore_frame = storm - 4, storm + 3
    code_words = [MEMORY_CODE * 128 + word for word in range(4)]
    quiet = {}
    before = []
    actions = [
        (storm - 3 * STORM_WINDOW - 1, "window"),
        (base + 10, "restart"),
        (storm - EPOCH_PERIOD - 50, "stall"),
        (storm - duration - 400, "drain"),
        (storm - duration, "push"),
        (flip_frame, "flip"),
        (restore_frame, "restore"),
        (storm + 100, "release"),
    ]
    written = None
    for when, action in sorted(actions):
        if action in ("flip", "restore"):
            await tb.wait_cycle(log.frame_cycle(when, tb.frame_cycles) + 14)
            for word in code_words:
                code_ram(dut, 3).flip(word, 5)
            continue
        await tb.wait_until(when)
        if action == "window":
            await firmware.write("INGRESS_WINDOW", STORM_WINDOW)
            written = int(dut.frame_index.value)
        elif action == "restart":
            # The restart's first dump falls on the storm
            await firmware.commit(0, gold_config(carrier_hz=1.26e6), None, True, storm - CODE_PERIOD + 4)
        elif action == "stall":
            tb.ram.aw_channel.pause = True
        elif action == "drain":
            before = await firmware.pop_events(limit=70)
            for name in ("GAP_COUNT", "CODE_PARITY_COUNT"):
                quiet[name] = await firmware.read(name)
            await tb.write_at(reg("IRQ_STATUS"), reg("IRQ_STICKY_MASK"))
        elif action == "push":
            cocotb.start_soon(push_and_wait(1))
        elif action == "release":
            tb.ram.aw_channel.pause = False
    await tb.wait_until(storm + EPOCH_PERIOD + 700)
    if len(finished) != 2:
        errors.append(f"jobs finished at {finished}, expected two")

    after = await firmware.pop_events(limit=70)
    status = await firmware.read("IRQ_STATUS")
    counts = {name: await firmware.read(name) for name in
              ("GAP_COUNT", "CODE_PARITY_COUNT", "EPOCH_SKIP_COUNT", "EVENT_DROP_COUNT", "ACQ_JOB_COUNT")}
    counts["GAP_COUNT"] -= quiet["GAP_COUNT"]
    counts["CODE_PARITY_COUNT"] -= quiet["CODE_PARITY_COUNT"]
    blank_counts = [await firmware.read("BLANK_COUNT", stream) for stream in range(4)]
    acq_drops = await firmware.read("RING_DROP_COUNT", records.RING_ACQ)
    window_status = await firmware.read("WINDOW_STATUS")
    low = await firmware.read("WINDOW_END_LO")
    window_end = (await firmware.read("WINDOW_END_HI")) << 32 | low
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)

    # Models: ingress from the port words, the chain from the frames the ingress hands on
    log = await tb.read_log()
    first, last = min(log.frames), max(log.frames)
    sequence = window_status & reg("WINDOW_SEQUENCE_MASK")
    window_start = window_end - sequence * STORM_WINDOW + 1
    if written is None or not written - 1 <= window_start <= written + 2:
        errors.append(f"first window from sample {window_start}, INGRESS_WINDOW was written at sample {written}")
    core = ingress.IngressCore(thresholds=[STORM_THRESHOLD] * 4, holds=[STORM_HOLD] * 4)
    lane_frames = ingress_lane_frames(core, tb.words, tb.valid, lag, live, first, last, window_start, STORM_WINDOW)
    mismatch = check_frames(log, lane_frames)
    assert mismatch is None, f"frames taken by u_corr against the ingress model: {mismatch}"
    model = build_parity_model(tb, log, firmware)

    def watch(model_now, index):
        if index in (flip_frame, restore_frame):
            for word in code_words:
                model_now.corr.code_ram[3].flip_bit(word, 5)

    run_frames(tb, model, log, lane_frames, watch)
    errors += model_errors(log, model, last)
    decoded = [records.MeasRecord.from_words(words) for words in found]
    errors += record_invariants(decoded, 6, EPOCH_PERIOD)[0]
    phase_errors, phases_checked = carrier_phase_invariants(log, firmware, decoded)
    errors += phase_errors

    # Each source's events against its model
    seen = [event_key(item) for item in before + after if not startup_gap(item, live)]
    expected = {
        "corr": [event_key(item) for item in sorted(model.corr.events, key=lambda item: item.cycle)],
        "tail": [event_key(item) for item in model.events],
        "meas": [(integ.EV_EPOCH_SKIP, 0, 0, storm)],
    }
    for kind, detail, index in core.events:
        if index >= live:
            key = (kind, 0, detail, index)
            expected.setdefault(event_source(key), []).append(key)
    by_source = {}
    for key in seen:
        by_source.setdefault(event_source(key), []).append(key)
    for source, want in expected.items():
        got = by_source.get(source, [])
        if got != want:
            differ = next((n for n, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
            errors.append(f"{source} events: {len(got)} read, the model made {len(want)}; from position {differ} "
                          f"read {got[differ:differ + 4]}, model {want[differ:differ + 4]}")
    done = by_source.get("acq", [])
    if [(kind, slot, detail) for kind, slot, detail, _ in done] != \
            [(integ.EV_ACQ_DONE, 0, number | 1 << 16) for number in range(2)]:
        errors.append(f"acquisition events {done}: expected ACQ_DONE of jobs 0 and 1, passed, slot 0")
    elif not all(pushes[n] <= done[n][3] <= finished[n] for n in range(min(2, len(finished)))):
        errors.append(f"ACQ_DONE at samples {[item[3] for item in done]}, jobs pushed at {pushes} and seen "
                      f"finished at {finished}")
    drops = by_source.get("dma", [])
    if [(kind, slot, detail) for kind, slot, detail, _ in drops] != [(integ.EV_RING_DROP, 0, records.RING_ACQ)] * 2:
        errors.append(f"ring drop events {drops}: expected one for each job's record in the disabled ring 2")
    elif len(done) == 2 and not all(done[n][3] <= drops[n][3] <= done[n][3] + 64 for n in range(2)):
        errors.append(f"RING_DROP at samples {[item[3] for item in drops]}, the jobs finished at "
                      f"{[item[3] for item in done]}")
    if "unknown" in by_source:
        errors.append(f"events of unexpected types {by_source['unknown']}")

    # Across sources the order is free, so the inversions are only counted for the result file
    inversions = cross_source_inversions(seen)
    near = sorted({event_source(key).split("_")[0] for key in seen if storm - 64 <= key[3] <= storm + 128})
    if len(near) < 6:
        errors.append(f"only the sources {near} made events within the storm, which shows little")

    # Counters and interrupt bits of the storm
    want_counts = {"GAP_COUNT": sum(length for _, length in STORM_GAPS),
                   "CODE_PARITY_COUNT": model.corr.counts["code_parity"] - quiet["CODE_PARITY_COUNT"],
                   "EPOCH_SKIP_COUNT": 1, "EVENT_DROP_COUNT": 0, "ACQ_JOB_COUNT": 2}
    if counts != want_counts:
        errors.append(f"counters {counts}, expected {want_counts}")
    if blank_counts != core.blank_counts or acq_drops != 2:
        errors.append(f"BLANK_COUNT {blank_counts} (model {core.blank_counts}), ring 2 drops {acq_drops} (2)")
    raised = [reg(f"IRQ_{name}") for name in ("EVENT", "ACQ_DONE", "EPOCH_SKIP", "RING_DROP", "FE_GAP", "FE_BLANK",
                                              "FE_WINDOW")]
    if any(not status & bit for bit in raised) or status & reg("IRQ_EVENT_DROP"):
        errors.append(f"IRQ_STATUS 0x{status:05x} after the storm")
    tb.write_result("event_order_sources.txt",
                    f"storm at sample {storm}, job time {duration} samples, carrier phases checked "
                    f"{phases_checked}\nsources with events in the storm {near}\n"
                    f"pairs of sources taken against their sample order {len(inversions)}, first {inversions[:4]}\n"
                    + "\n".join(f"{key}" for key in seen if storm - 64 <= key[3] <= storm + 128) + "\n")
    assert not errors, report(errors)


# Interrupt status bit set in the cycle of a clear or an enable

MEET_WINDOW = 128
MEET_OFFSETS = (-2, -1, 0, 1, 2)


class IrqTrace:
    """irq in every cycle, keyed by the harness's cycle count."""

    def __init__(self, dut):
        self.dut = dut
        self.values = {}
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.values[int(self.dut.cycle.value)] = int(self.dut.irq.value)

    def first(self, value, start):
        for cycle in range(start, max(self.values) + 1):
            if self.values.get(cycle) == value:
                return cycle
        return None

    async def wait_first(self, tb, value, start, samples, step=16):
        """The first cycle from `start` with irq at `value`, looked for every `step` samples for at
        most `samples` samples, or None."""
        for _ in range(samples // step):
            await tb.wait_samples(step)
            found = self.first(value, start)
            if found is not None:
                return found
        return None

    def span(self, start, end):
        return [self.values.get(cycle) for cycle in range(start, end)]

    def acted(self, value, offered, what):
        """Cycles from a write offered in cycle `offered` to the change that irq shows one cycle later."""
        changed = self.first(value, offered)
        assert changed is not None, f"{what} written in cycle {offered} never moved irq to {value}"
        return changed - 1 - offered


def expected_irq(initial, set_edge, clear_edge, enable_edge, start, end):
    """irq in cycles start to end - 1 from the interface rules: the status bit is set at set_edge and
    cleared at clear_edge, the set winning when both meet, and irq follows status & enable one cycle
    later. enable_edge None means enabled throughout."""
    def status(edge):
        value = initial
        for step in range(start - 2, edge + 1):
            if step == set_edge:
                value = 1
            elif step == clear_edge:
                value = 0
        return value

    def enabled(edge):
        return enable_edge is None or edge >= enable_edge

    return [int(status(cycle - 1) and enabled(cycle - 1)) for cycle in range(start, end)]


@cocotb.test()
async def irq_set_meets_clear(dut):
    """FE_WINDOW set by a window end in the very cycle that a write of 1 to IRQ_STATUS acts: the set wins.
    Clears one and two cycles before the set leave a dip of that many cycles in irq, and clears after it
    leave the bit clear. An IRQ_ENABLE write acting in the set cycle drives irq in the next cycle. Writes
    of 0 and of other bits leave the bit alone."""
    samples = 3000
    tb = await start_bench(dut, samples + 1000, "irq_set_meets_clear")
    firmware = tb.firmware
    errors = []
    await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    trace = IrqTrace(dut)
    bit = reg("IRQ_FE_WINDOW")
    window_cycles = MEET_WINDOW * FRAME_CYCLES
    await firmware.pop_events(limit=4)
    await firmware.write("IRQ_STATUS", reg("IRQ_STICKY_MASK"))
    await firmware.write("IRQ_ENABLE", bit)
    await firmware.write("INGRESS_WINDOW", MEET_WINDOW)
    watch_from = tb.cycle()

    # The first window end sets the bit at cycle 4 of the window's last frame and irq follows one later
    rise = await trace.wait_first(tb, 1, watch_from, 3 * MEET_WINDOW)
    assert rise is not None, "no window end raised irq"
    set_edge = rise - 1
    low = await firmware.read("WINDOW_END_LO")
    end = (await firmware.read("WINDOW_END_HI")) << 32 | low
    log = await tb.read_log()
    if set_edge != log.frame_cycle(end, tb.frame_cycles) + 4:
        errors.append(f"FE_WINDOW set in cycle {set_edge}, the window's last frame {end} starts in cycle "
                      f"{log.frame_cycle(end, tb.frame_cycles)}; the specification gives cycle 4 of that frame")

    def window_set(number):
        return set_edge + number * window_cycles

    # Writes of 0 and of every other bit leave it set; a write of the bit clears it, which gives the
    # cycles from the write's first edge to its action
    offered = tb.cycle() + 20
    await tb.write_at(reg("IRQ_STATUS"), 0, offered)
    await tb.write_at(reg("IRQ_STATUS"), reg("IRQ_STICKY_MASK") & ~bit)
    if 0 in trace.span(offered, tb.cycle()) or not await firmware.read("IRQ_STATUS") & bit:
        errors.append("a write of 0 or of the other bits to IRQ_STATUS cleared FE_WINDOW")
    offered = tb.cycle() + 20
    await tb.write_at(reg("IRQ_STATUS"), bit, offered)
    await tb.wait_samples(1)
    clear_latency = trace.acted(0, offered, "IRQ_STATUS")

    # The same for IRQ_ENABLE, with the bit set by the next window end
    await tb.wait_cycle(window_set(1) + 40)
    offered = tb.cycle() + 20
    await tb.write_at(reg("IRQ_ENABLE"), 0, offered)
    await tb.wait_samples(1)
    enable_latency = trace.acted(0, offered, "IRQ_ENABLE")
    offered = tb.cycle() + 20
    await tb.write_at(reg("IRQ_ENABLE"), bit, offered)
    await tb.wait_samples(1)
    again = trace.acted(1, offered, "IRQ_ENABLE")
    if again != enable_latency:
        errors.append(f"IRQ_ENABLE writes act {enable_latency} and {again} cycles after they are offered")

    # A clear acting at each offset from the set
    lines = [f"clear acts {clear_latency} cycles and enable {enable_latency} cycles after the write is offered"]
    for number, offset in enumerate(MEET_OFFSETS, 2):
        target = window_set(number)
        initial = int(bool(await firmware.read("IRQ_STATUS") & bit))
        await tb.write_at(reg("IRQ_STATUS"), bit, target + offset - clear_latency)
        await tb.wait_cycle(target + 40)
        status = await firmware.read("IRQ_STATUS") & bit
        seen = trace.span(target - 4, target + 8)
        want = expected_irq(initial, target, target + offset, None, target - 4, target + 8)
        lines.append(f"clear at set {offset:+d}: irq from 4 cycles before the set {seen}, status {int(bool(status))}")
        if seen != want or bool(status) != (offset <= 0):
            errors.append(f"clear acting {offset:+d} cycles from the set in cycle {target}: irq {seen}, expected "
                          f"{want}; IRQ_STATUS bit {int(bool(status))}, expected {int(offset <= 0)}")

    # An enable acting in the set cycle
    number = len(MEET_OFFSETS) + 2
    target = window_set(number)
    await firmware.write("IRQ_ENABLE", 0)
    await firmware.write("IRQ_STATUS", bit)
    await tb.write_at(reg("IRQ_ENABLE"), bit, target - enable_latency)
    await tb.wait_cycle(target + 40)
    seen = trace.span(target - 4, target + 8)
    want = expected_irq(0, target, None, target, target - 4, target + 8)
    lines.append(f"enable at the set: irq from 4 cycles before the set {seen}")
    if seen != want:
        errors.append(f"IRQ_ENABLE acting in the set cycle {target}: irq {seen}, expected {want}")
    tb.write_result("irq_set_meets_clear.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors)


@cocotb.test()
async def event_pop_meets_push(dut):
    """EVENT_POP writes around the cycle in which a window end's FE_WINDOW event enters the queue, with the
    previous window's event at the head: the pop removes the old event and the new one stays, whatever
    the order. Pops of the empty queue just before an entry remove nothing. The cycle in which a pop acts
    is not seen at the pins, so a pop in the entry's own cycle is not told apart from one a cycle later
    on the empty queue."""
    samples = 4000
    tb = await start_bench(dut, samples + 1000, "event_pop_meets_push")
    firmware = tb.firmware
    errors = []
    await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    trace = IrqTrace(dut)
    window_cycles = MEET_WINDOW * FRAME_CYCLES
    await firmware.pop_events(limit=4)
    await firmware.write("IRQ_STATUS", reg("IRQ_STICKY_MASK"))
    await firmware.write("IRQ_ENABLE", reg("IRQ_EVENT"))
    await firmware.write("INGRESS_WINDOW", MEET_WINDOW)
    watch_from = tb.cycle()

    # The cycle in which the first window's event enters the queue, from IRQ_STATUS.EVENT on irq: the
    # bit is set two cycles after the queue takes the event and irq follows one cycle later
    rise = await trace.wait_first(tb, 1, watch_from, 3 * MEET_WINDOW)
    assert rise is not None, "no window end queued an event"
    entered = rise - 2
    await firmware.write("IRQ_ENABLE", 0)

    async def head():
        word0 = await firmware.read("EVENT_WORD0")
        detail = await firmware.read("EVENT_WORD1")
        return (word0 >> 31, word0 & reg("EVENT_TYPE_MASK"), detail & reg("EV_WINDOW_SEQUENCE_MASK"))

    lines = [f"first FE_WINDOW event entered the queue in cycle {entered}"]
    first = await head()
    if first != (1, ingress.EV_FE_WINDOW, 1):
        errors.append(f"head after the first window end (valid, type, sequence) {first}")
    for number, offset in enumerate(MEET_OFFSETS, 1):
        target = entered + number * window_cycles
        await tb.write_at(reg("EVENT_POP"), 0, target + offset - 4)
        await tb.wait_cycle(target + 40)
        now = await head()
        lines.append(f"pop offered at entry {offset - 4:+d}: head {now}")
        if now != (1, ingress.EV_FE_WINDOW, number + 1):
            errors.append(f"pop offered {offset - 4:+d} cycles from the entry of window {number + 1}'s event: head "
                          f"(valid, type, sequence) {now}, expected (1, {ingress.EV_FE_WINDOW}, {number + 1})")

    # The last event popped, the queue is empty and a pop of it changes nothing
    await firmware.write("EVENT_POP", 0)
    empty = await head()
    response, _ = await tb.write_at(reg("EVENT_POP"), 0)
    status = await firmware.read("STATUS")
    if empty != (0, 0, 0) or response != 0 or status & reg("STATUS_EVENT_PENDING"):
        errors.append(f"after the last pop: head {empty}, pop response {response}, STATUS 0x{status:x}")

    # Pops of the empty queue offered from 6 to 2 cycles before an entry: those that act before the entry
    # or with it remove nothing, later ones remove the new event
    outcomes = []
    for number, lead in enumerate(range(6, 1, -1), len(MEET_OFFSETS) + 1):
        target = entered + number * window_cycles
        await tb.write_at(reg("EVENT_POP"), 0, target - lead)
        await tb.wait_cycle(target + 40)
        now = await head()
        outcomes.append(now[0])
        lines.append(f"pop of the empty queue offered at entry {-lead:+d}: head {now}")
        if now[0] and now != (1, ingress.EV_FE_WINDOW, number + 1):
            errors.append(f"head {now} after window {number + 1}'s event entered")
        if now[0]:
            await firmware.write("EVENT_POP", 0)
    if not outcomes[0] or outcomes != sorted(outcomes, reverse=True):
        errors.append(f"the new event stayed (1) or was removed (0) for pops offered 6 to 2 cycles before its entry: "
                      f"{outcomes}; pops acting before the entry must remove nothing")
    tb.write_result("event_pop_meets_push.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors)

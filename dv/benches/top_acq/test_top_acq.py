"""Acquisition jobs pushed through the registers, their records, handoffs and the pull-in that follows."""

import sys
from dataclasses import replace
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import acq_top
from acq_top import (BIN_STEP_HZ, FRAME_CYCLES, GOLD_ENTRY, IF_HZ, MEMORY_CODE, NUM_PE, PERIOD, AcqTop,
                     Satellite, acq_events, amplitude_for, compare_acq, gold_chips, hz_word, make_streams,
                     memory_chips, ordered, pair_configs, push_job, search_job, state_changes,
                     tail_events, write_result, SLOTS_PER_LANE)
from bk_model import acq, chain, ingress, integ, lane, records
from bk_model.signal import GOLD_PAIRS
from chain_env import (ThresholdPlan, memory_code_words, report, short_code_thresholds, table_ram,
                       word_streams)

sys.path.append(str(Path(__file__).resolve().parents[1] / "corr"))
from packing import state_generation_bits  # noqa: E402

BENCH = "top_acq"
MASTER = 2
SLAVE = 3
CN0 = 65.0
THRESHOLD = 10_000
# Jobs of 16 periods per coherent interval tell bins 1 kHz apart, so the handoff starts close in frequency
LONG_THRESHOLD = 500_000
SECONDARY_THRESHOLD = 100_000
RATIO = 512
TRACK_SAMPLES = 36_000


def cyclic_distance(first, second, count):
    distance = abs(first - second) % count
    return min(distance, count - distance)


def check_truth(top, sat, record, wanted_bin, errors, label):
    """The stimulus must put the winner where the signal is, or the test shows nothing. A coherent
    interval of one period is far shorter than the bin spacing's inverse, so there any bin can win."""
    truth = sat.hypothesis_at(record.s0 - top.lag)
    wrong_bin = wanted_bin is not None and record.winner_bin != wanted_bin
    if cyclic_distance(record.winner_hyp, truth, acq_top.hypotheses()) > 1 or wrong_bin:
        errors.append(f"{label}: winner hypothesis {record.winner_hyp} in bin {record.winner_bin}, the signal is "
                      f"at hypothesis {truth} in bin {wanted_bin}")


async def status_state(firmware, slot):
    await firmware.write("SLOT_STATUS_INDEX", slot)
    word = await firmware.read("SLOT_STATUS_STATE")
    return (word >> 4) & 7, (word >> 17) & 1


async def handoff_run(dut, code_src, band, name):
    """Pair configured without a start, a job pushed at it, and the pair pulled in by the handoff alone."""
    lines = 18_000 + TRACK_SAMPLES
    top = AcqTop(dut, BENCH, lines + 10_000, name)
    rng = top.rng
    init1 = init2 = 0
    if code_src == lane.CODE_SRC_MEMORY:
        chips = memory_chips(rng)
    else:
        init1, init2 = (int(value) for value in rng.integers(1, 128, 2))
        chips = gold_chips(init1, init2)
    # One hertz from the centre bin, which a job of 16-period coherent intervals picks
    sat = Satellite(chips, band, start=int(rng.integers(0, PERIOD)), doppler_hz=1.0,
                    amplitude=amplitude_for(CN0))
    words = make_streams(lines, [sat], rng)
    await top.start(words)
    firmware = top.tb.firmware
    if code_src == lane.CODE_SRC_MEMORY:
        await firmware.load_memory_code(MASTER // 4, MEMORY_CODE, 1 - 2 * chips)
    else:
        taps1, taps2 = GOLD_PAIRS[7]
        await firmware.load_tap(GOLD_ENTRY, 7, taps1, taps2, 0)

    # Configure without a start; the job's handoff starts the pair
    master, slave = pair_configs(band, code_src, IF_HZ[band], init1, init2)
    await firmware.commit(MASTER, master, slave, start=False)
    job = search_job(master, MASTER, IF_HZ[band], bins=3, threshold=LONG_THRESHOLD, ratio=RATIO, coherent=16,
                     noncoherent=1)
    pushed = await push_job(top.tb, job)
    record = (await top.wait_acq_records(1, 16_000))[0]
    wanted, restart, wanted_events = top.expected(job, chips, record, number=0)
    errors = compare_acq(record, wanted, "result record")
    if not 0 < record.s0 - pushed < 256:
        errors.append(f"capture started at {record.s0}, the push was taken after sample {pushed}")
    check_truth(top, sat, record, 1, errors, "stimulus")
    if restart is None:
        errors.append(f"the model hands nothing off for {record}")
        assert not errors, report(errors)

    await top.wait_until(restart.apply_index + TRACK_SAMPLES - 4_000)
    events = await firmware.pop_events()
    master_state = await status_state(firmware, MASTER)
    slave_state = await status_state(firmware, SLAVE)
    handoffs = await firmware.read("HANDOFF_COUNT")
    jobs = await firmware.read("ACQ_JOB_COUNT")
    model, log, last, model_errors = await top.model_run([restart])
    errors += model_errors

    if acq_events(events) != [(kind, slot, detail) for kind, slot, detail in wanted_events]:
        errors.append(f"acquisition events {acq_events(events)}, expected {wanted_events}")
    seen_tail = tail_events(events, last)
    model_tail = tail_events(model.events, last)
    if seen_tail != model_tail:
        errors.append(f"tail events (seen, model): {seen_tail} {model_tail}")
    if (handoffs, jobs) != (1, 1):
        errors.append(f"HANDOFF_COUNT {handoffs}, ACQ_JOB_COUNT {jobs}")

    master_changes = state_changes(events, MASTER)
    slave_changes = state_changes(events, SLAVE)
    tracked = [change for change in master_changes if change[2] == integ.CH_TRACK]
    slave_tracked = [change for change in slave_changes if change[2] == integ.SL_TRACK]
    if not tracked:
        errors.append(f"the master never reached TRACK: {master_changes}")
    if not slave_tracked:
        errors.append(f"the slave never reached TRACK: {slave_changes}")
    if master_state != (integ.CH_TRACK, 1) or slave_state != (integ.SL_TRACK, 1):
        errors.append(f"status (state, valid) master {master_state}, slave {slave_state}")
    summary = [f"{name}: job record {record}",
               f"handoff restart {restart}",
               f"master state changes (sample, old, new, reason) {master_changes}",
               f"slave state changes {slave_changes}"]
    if tracked and slave_tracked:
        summary.append(f"master TRACK {tracked[0][0] - restart.apply_index} samples after the restart applied, "
                       f"slave TRACK after {slave_tracked[0][0] - restart.apply_index}")
    write_result(top.tb, f"{name}.txt", summary)
    assert not errors, report(errors + summary)


@cocotb.test()
async def acq_handoff_memory(dut):
    """Memory code on band 1: exhaustive winner, handoff, master and slave to TRACK with no further writes."""
    await handoff_run(dut, lane.CODE_SRC_MEMORY, 1, "acq_handoff_memory")


@cocotb.test()
async def acq_handoff_gold(dut):
    """Gold code on band 0: exhaustive winner, handoff, master and slave to TRACK with no further writes."""
    await handoff_run(dut, lane.CODE_SRC_GOLD, 0, "acq_handoff_gold")


async def capture_status(firmware):
    word = await firmware.read("ACQ_STATUS")
    return (word >> 24) & 1, (word >> 25) & 1, (word >> 26) & 3


@cocotb.test()
async def acq_no_signal_reuse(dut):
    """A job on a stream with no signal fails and hands nothing off; reuse and recapture of a capture."""
    lines = 20_000
    top = AcqTop(dut, BENCH, lines + 10_000, "acq_no_signal_reuse")
    rng = top.rng
    chips = memory_chips(rng)
    sat = Satellite(chips, 0, start=int(rng.integers(0, PERIOD)), doppler_hz=-BIN_STEP_HZ - 200.0,
                    amplitude=amplitude_for(CN0))
    await top.start(make_streams(lines, [sat], rng), epochs=False)
    firmware = top.tb.firmware
    await firmware.load_memory_code(0, MEMORY_CODE, 1 - 2 * chips)
    master, slave = pair_configs(0, lane.CODE_SRC_MEMORY, IF_HZ[0])
    await firmware.commit(0, master, slave, start=False)
    errors = []
    statuses = []

    # Software capture of stream 0, then a reuse of it with other bins
    first = search_job(master, 0, IF_HZ[0], bins=3, threshold=THRESHOLD, ratio=RATIO, target=False)
    reuse = search_job(master, 0, IF_HZ[0] + 3 * BIN_STEP_HZ, bins=2, threshold=THRESHOLD, ratio=RATIO,
                       target=False, reuse=1, shift=3)
    # Stream 3 carries noise only; the job targets the configured pair and must leave it alone
    silent = search_job(master, 0, IF_HZ[0], bins=3, threshold=THRESHOLD, ratio=RATIO, stream=3)
    # Reuse asked after a capture of another stream, so it captures again
    again = search_job(master, 0, IF_HZ[0], bins=3, threshold=THRESHOLD, ratio=RATIO, target=False, reuse=1)
    for number, job in enumerate((first, reuse, silent, again)):
        await push_job(top.tb, job)
        found = await top.wait_acq_records(number + 1, 6_000)
        statuses.append(await capture_status(firmware))
    first_record, reuse_record, silent_record, again_record = found

    wanted, _, _ = top.expected(first, chips, first_record, number=0)
    errors += compare_acq(first_record, wanted, "first job")
    check_truth(top, sat, first_record, None, errors, "stimulus")
    # The reused capture keeps the first job's shift and wipe, and the replay words are taken against
    # the first job's capture word rather than the reuse job's own
    memory = top.capture(first, first_record.s0)
    bins = acq.search(memory, reuse, chips, 16, first.capture_freq)
    wanted, _, _ = acq.outcome(reuse, bins, reuse_record.s0, reuse_record.finish, 1, True, False, False)
    errors += compare_acq(reuse_record, wanted, "reuse job")
    if reuse_record.s0 != first_record.s0:
        errors.append(f"the reuse job ran on the capture at {reuse_record.s0}, not on {first_record.s0}")
    wanted, restart, wanted_events = top.expected(silent, chips, silent_record, number=2)
    errors += compare_acq(silent_record, wanted, "no-signal job")
    if silent_record.passed or silent_record.handoff or restart is not None:
        errors.append(f"the no-signal job passed or handed off: {silent_record}")
    wanted, _, _ = top.expected(again, chips, again_record, number=3, recaptured=True)
    errors += compare_acq(again_record, wanted, "recapture job")
    if statuses != [(1, 0, 0), (1, 0, 0), (1, 0, 3), (1, 0, 0)]:
        errors.append(f"ACQ_STATUS capture (valid, reacq, stream) after each job {statuses}")

    events = await firmware.pop_events()
    want = [(integ.EV_ACQ_DONE, 0, 0 | 1 << 16), (integ.EV_ACQ_DONE, 0, 1 | 1 << 16),
            (integ.EV_ACQ_DONE, 0, 2), (integ.EV_ACQ_DONE, 0, 3 | 1 << 16)]
    if acq_events(events) != want:
        errors.append(f"acquisition events {acq_events(events)}, expected {want}")
    log = await top.tb.read_log()
    if log.restarts:
        errors.append(f"restarts reached the correlator: {log.restarts}")
    counts = [await firmware.read(name) for name in ("ACQ_JOB_COUNT", "HANDOFF_COUNT", "PUSH_COUNT")]
    if counts != [4, 0, 4]:
        errors.append(f"ACQ_JOB_COUNT, HANDOFF_COUNT, PUSH_COUNT {counts}")
    write_result(top.tb, "acq_no_signal_reuse.txt",
                 [f"job {number}: {record}" for number, record in enumerate(found)])
    assert not errors, report(errors)


@cocotb.test()
async def acq_handoff_cancel(dut):
    """A commit and a restart written to target slots after their jobs were pushed cancel both handoffs."""
    lines = 20_000
    top = AcqTop(dut, BENCH, lines + 10_000, "acq_handoff_cancel")
    rng = top.rng
    chips = memory_chips(rng)
    sat = Satellite(chips, 1, start=int(rng.integers(0, PERIOD)), doppler_hz=300.0, amplitude=amplitude_for(CN0))
    await top.start(make_streams(lines, [sat], rng))
    firmware = top.tb.firmware
    await firmware.load_memory_code(0, MEMORY_CODE, 1 - 2 * chips)
    await firmware.load_memory_code(1, MEMORY_CODE, 1 - 2 * chips)
    master, slave = pair_configs(1, lane.CODE_SRC_MEMORY, IF_HZ[1])
    await firmware.commit(2, master, slave, start=False)
    await firmware.commit(4, master, slave, start=False)
    errors = []

    # Job 0 at pair 2, then a commit without start to slot 2
    first = search_job(master, 2, IF_HZ[1], bins=3, threshold=THRESHOLD, ratio=RATIO)
    await push_job(top.tb, first)
    await firmware.commit(2, master, slave, start=False)
    # Job 1 at pair 4, pushed while job 0 runs, then a commit with start to slot 4
    second = search_job(master, 4, IF_HZ[1], bins=3, threshold=THRESHOLD, ratio=RATIO)
    await push_job(top.tb, second)
    start_at = top.now() + 8_000
    await firmware.commit(4, master, slave, start=True, apply_index=start_at)
    found = await top.wait_acq_records(2, 8_000)

    for number, (job, record) in enumerate(zip((first, second), found)):
        wanted, restart, wanted_events = top.expected(job, chips, record, number=number, cancelled=True)
        errors += compare_acq(record, wanted, f"job {number}")
        if not record.cancelled or record.handoff or restart is not None:
            errors.append(f"job {number} was not cancelled: {record}")
        if not record.passed:
            errors.append(f"job {number} failed its tests, so the cancel shows nothing: {record}")
    events = await firmware.pop_events()
    want = []
    for number, record in enumerate(found):
        slot = record.target_slot
        want += [(integ.EV_HANDOFF_CANCEL, slot, number), (integ.EV_ACQ_DONE, slot, number | record.passed << 16)]
    if acq_events(events) != want:
        errors.append(f"acquisition events {acq_events(events)}, expected {want}")
    counts = [await firmware.read(name) for name in ("HANDOFF_CANCEL_COUNT", "HANDOFF_COUNT")]
    if counts != [2, 0]:
        errors.append(f"HANDOFF_CANCEL_COUNT, HANDOFF_COUNT {counts}")
    log = await top.tb.read_log()
    if log.restarts:
        errors.append(f"handoff restarts reached the correlator: {log.restarts}")
    write_result(top.tb, "acq_handoff_cancel.txt", [f"job {number}: {record}" for number, record in enumerate(found)])
    assert not errors, report(errors)


async def result_entries(firmware, count):
    """(best hypothesis, bin, best power, runner-up hypothesis, runner-up power) of the first bins."""
    entries = []
    for number in range(count):
        best = await firmware.read("RESULT_BEST", number)
        entries.append((best & 0xFFFF, (best >> 16) & 0x7F, await firmware.read("RESULT_BEST_POWER", number),
                        (await firmware.read("RESULT_SECOND", number)) & 0xFFFF,
                        await firmware.read("RESULT_SECOND_POWER", number)))
    return entries


@cocotb.test()
async def acq_tie_lowest(dut):
    """Equal peaks half a period apart in three equal bins: the lowest hypothesis and bin win, the
    equal peak is the runner-up, and the handoff starts from the lower one."""
    lines = 12_000
    top = AcqTop(dut, BENCH, lines + 10_000, "acq_tie_lowest")
    rng = top.rng
    # A code whose halves are equal, at 0 Hz, and noise repeated every half period, so the capture
    # has a period of 32 hypotheses and every bin of a zero step sees the same powers
    chips = memory_chips(rng)
    chips[PERIOD // 40:] = chips[:PERIOD // 40]
    sat = Satellite(chips, 0, start=int(rng.integers(0, PERIOD)), doppler_hz=-IF_HZ[0],
                    amplitude=amplitude_for(CN0))
    # The lag is then found only to a multiple of the half period, which the capture cannot tell
    half = make_streams(PERIOD // 2, [sat], rng)
    await top.start(np.tile(half, -(-lines // len(half)))[:lines], epochs=False)
    firmware = top.tb.firmware
    await firmware.load_memory_code(MASTER // 4, MEMORY_CODE, 1 - 2 * chips)
    master, slave = pair_configs(0, lane.CODE_SRC_MEMORY, IF_HZ[0])
    await firmware.commit(MASTER, master, slave, start=False)
    job = replace(search_job(master, MASTER, 0.0, bins=3, threshold=THRESHOLD, ratio=256), center_freq=0,
                  bin_step=0)
    pushed = await push_job(top.tb, job)
    record = (await top.wait_acq_records(1, 8_000))[0]
    await top.wait_samples(200)

    wanted, restart, wanted_events = top.expected(job, chips, record, number=0)
    bins = acq.search(top.capture(job, record.s0), job, chips, NUM_PE)
    errors = compare_acq(record, wanted, "result record")
    if not 0 < record.s0 - pushed < 256:
        errors.append(f"capture started at {record.s0}, the push was taken after sample {pushed}")
    half_hyps = acq_top.hypotheses() // 2
    tied = (wanted.winner_power == wanted.second_power and wanted.second_hyp == wanted.winner_hyp + half_hyps
            and len({(item.best_hyp, item.best_power) for item in bins}) == 1)
    if not tied:
        errors.append(f"the stimulus made no tie: model bins {bins}")
    if record.winner_bin != 0 or record.winner_hyp >= half_hyps or record.second_hyp != record.winner_hyp + half_hyps:
        errors.append(f"winner {record.winner_hyp} in bin {record.winner_bin}, runner-up {record.second_hyp}: "
                      f"ties go to the lowest hypothesis and bin")
    truth = sat.hypothesis_at(record.s0 - top.lag) % half_hyps
    if cyclic_distance(wanted.winner_hyp, truth, half_hyps) > 1:
        errors.append(f"model winner {wanted.winner_hyp}, the signal is at hypothesis {truth} + k x {half_hyps}")
    entries = await result_entries(firmware, 3)
    model_entries = [(item.best_hyp, item.bin, item.best_power, item.second_hyp, item.second_power)
                     for item in bins]
    if entries != model_entries:
        errors.append(f"result register file (seen, model): {entries} {model_entries}")
    log = await top.tb.read_log()
    seen = [acq.Restart(item["slot"], item["apply_index"], item["carr_freq"] & 0xFFFF_FFFF,
                        item["code_rate"] & 0xFFFF_FFFF) for item in log.restarts]
    if restart is None or seen != [restart]:
        errors.append(f"handoff restarts taken by u_corr {seen}, the model's {restart}")
    events = await firmware.pop_events()
    if acq_events(events) != [tuple(item) for item in wanted_events]:
        errors.append(f"acquisition events {acq_events(events)}, expected {wanted_events}")
    summary = [f"job record {record}", f"model bins {bins}", f"handoff restart {restart}"]
    write_result(top.tb, "acq_tie_lowest.txt", summary)
    assert not errors, report(errors + summary)


# Capture wipe at the stream's IF

# The satellite sits at these carriers on streams 0 to 3, one hertz off each
STREAM_IF_HZ = (0.0, 2.5e6, -2.5e6, 4.5e6)
IF_SLOTS = (0, 4, 8, 12)
IF_POWER_DB = 1.0
# A 5-sample sum passes a tone at 2.5 MHz with a gain of |sin(5 pi x) / sin(pi x)| / 5, x = 2.5 / 20.46,
# which is 6.0 dB down, so the model's loss must fall near that
WORD_ZERO_LOSS_DB = (5.0, 7.0)
JOB_SAMPLES = 14_000


def power_db(power, reference):
    return 10 * np.log10(max(power, 1) / max(reference, 1))


@cocotb.test()
async def acq_capture_if(dut):
    """One satellite at IF 0, +2.5, -2.5 and +4.5 MHz on the four streams, each job capturing at its
    stream's IF as software would: the same winner hypothesis, peak powers within 1 dB of the 0 Hz one
    and handoffs at the absolute carrier. A job at +2.5 MHz capturing at word 0 loses about 6 dB."""
    lines = 3_000 + 6 * JOB_SAMPLES
    top = AcqTop(dut, BENCH, lines + 10_000, "acq_capture_if")
    rng = top.rng
    chips = memory_chips(rng)
    doppler_hz = 1.0
    start = int(rng.integers(0, PERIOD))
    words = acq_top.if_streams(lines, chips, start, amplitude_for(CN0),
                               [hz + doppler_hz for hz in STREAM_IF_HZ], rng)
    await top.start(words, epochs=False)
    firmware = top.tb.firmware
    configs = []
    for stream, slot in enumerate(IF_SLOTS):
        await firmware.load_memory_code(slot // 4, MEMORY_CODE, 1 - 2 * chips)
        config, _ = pair_configs(stream & 1, lane.CODE_SRC_MEMORY, STREAM_IF_HZ[stream])
        config = replace(config, role=lane.ROLE_SINGLE, antenna=stream >> 1)
        await firmware.commit(slot, config, None, start=False)
        configs.append(config)
    errors = []

    # A one-period job measures the push-to-S0 delay, so the real jobs can capture from a code epoch
    probe = replace(search_job(configs[0], 0, 0.0, bins=1, target=False), hyp_count=1)
    pushed = await push_job(top.tb, probe, top.now() + 8)
    probe_record = (await top.wait_acq_records(1, 4_000))[0]
    delay = probe_record.s0 - pushed
    epoch = top.lag + start

    jobs = [search_job(configs[stream], IF_SLOTS[stream], STREAM_IF_HZ[stream], bins=3, threshold=LONG_THRESHOLD,
                       ratio=RATIO, coherent=16, noncoherent=1) for stream in range(4)]
    jobs.append(search_job(configs[1], 0, STREAM_IF_HZ[1], bins=3, coherent=16, noncoherent=1, target=False,
                           capture_hz=0.0))
    records = [probe_record]
    for number, job in enumerate(jobs, start=1):
        at = epoch - delay + PERIOD * -(-(top.now() + 64 - epoch + delay) // PERIOD)
        await push_job(top.tb, job, at)
        records = await top.wait_acq_records(number + 1, JOB_SAMPLES)
    log = await top.tb.read_log()

    wanted_records = []
    restarts = []
    for number, (job, record) in enumerate(zip([probe] + jobs, records)):
        wanted, restart, _ = top.expected(job, chips, record, number=number)
        errors += compare_acq(record, wanted, f"job {number}")
        wanted_records.append(wanted)
        if restart is not None:
            restarts.append(restart)
    offsets = [(record.s0 - epoch) % PERIOD for record in records[1:]]
    if any(offsets):
        errors.append(f"captures start {offsets} samples after a code epoch, the pushes aimed at 0 "
                      f"(push to S0 delay {delay})")

    # The wipe keeps the peak where it is and as strong as at 0 Hz
    reference = wanted_records[1]
    figures = []
    for stream in range(4):
        record = records[1 + stream]
        level = power_db(record.winner_power, reference.winner_power)
        figures.append(f"IF {STREAM_IF_HZ[stream] / 1e6:+.1f} MHz: winner hypothesis {record.winner_hyp} bin "
                       f"{record.winner_bin}, power {record.winner_power} ({level:+.2f} dB)")
        if (record.winner_hyp, record.winner_bin) != (0, 1):
            errors.append(f"stream {stream}: winner hypothesis {record.winner_hyp} in bin {record.winner_bin}, the "
                          f"signal is at hypothesis 0 in bin 1")
        if abs(level) > IF_POWER_DB:
            errors.append(f"stream {stream} at {STREAM_IF_HZ[stream] / 1e6:+.1f} MHz: peak {level:+.2f} dB from "
                          f"the 0 Hz one, more than {IF_POWER_DB} dB")

    # Captured at word 0, the same signal at +2.5 MHz loses what the 5-sample sum takes away
    loss = -power_db(wanted_records[5].winner_power, wanted_records[2].winner_power)
    figures.append(f"IF +2.5 MHz captured at word 0: model power {wanted_records[5].winner_power}, {loss:.2f} dB "
                   f"below the capture at the IF")
    if not WORD_ZERO_LOSS_DB[0] <= loss <= WORD_ZERO_LOSS_DB[1]:
        errors.append(f"the model loses {loss:.2f} dB at +2.5 MHz without the wipe, not "
                      f"{WORD_ZERO_LOSS_DB[0]} to {WORD_ZERO_LOSS_DB[1]} dB")

    # Handoffs carry the absolute carrier of the winning bin
    seen = [acq.Restart(item["slot"], item["apply_index"], item["carr_freq"] & 0xFFFF_FFFF,
                        item["code_rate"] & 0xFFFF_FFFF) for item in log.restarts]
    if seen != restarts:
        errors.append(f"handoff restarts taken by u_corr {seen}, the model's {restarts}")
    for restart, stream in zip(restarts, range(4)):
        error_hz = acq.wrap_signed(restart.carr_freq - acq_top.hz_word(STREAM_IF_HZ[stream] + doppler_hz), 32) \
            / 2 ** 32 * acq_top.SAMPLE_RATE
        if restart.slot != IF_SLOTS[stream] or abs(error_hz) > BIN_STEP_HZ / 2:
            errors.append(f"stream {stream}: restart {restart} is {error_hz:.0f} Hz from the signal's carrier")
    summary = figures + [f"restarts {seen}"]
    write_result(top.tb, "acq_capture_if.txt", summary)
    assert not errors, report(errors + summary)


# Recovery without software

SHADE_LINES = 5_800
SEC_LENGTH = 20
REACQ_DELAY = 8_000
SETTLE_SAMPLES = 36_000
RECOVER_SAMPLES = 56_000


def reacquired_pair_events(number):
    """Events of reacquisition job `number` handing a LOST master back, in order: the handoff, the
    result, the master's PULL_IN and TRACK, and its slave's SEED and TRACK."""
    return [(integ.EV_HANDOFF, MASTER, number), (integ.EV_ACQ_DONE, MASTER, number | 1 << 16),
            (integ.EV_STATE, MASTER, integ.CH_PULL_IN | integ.CH_LOST << 4 | integ.REASON_RESTART << 8),
            (integ.EV_STATE, MASTER, integ.CH_TRACK | integ.CH_PULL_IN << 4 | integ.REASON_LOCK << 8),
            (integ.EV_STATE, SLAVE, integ.SL_SEED | integ.SL_WAIT_MASTER << 4),
            (integ.EV_STATE, SLAVE, integ.SL_TRACK | integ.SL_SEED << 4 | integ.REASON_LOCK << 8)]


@cocotb.test()
async def recovery_master_lost(dut):
    """Master shaded to LOST while its slave keeps signal; reacquired and handed off with no register write."""
    start_lead = 2_000
    lines = start_lead + 4_000 + SETTLE_SAMPLES + SHADE_LINES + RECOVER_SAMPLES
    top = AcqTop(dut, BENCH, lines + 10_000, "recovery_master_lost")
    rng = top.rng
    chips = memory_chips(rng)
    sat = Satellite(chips, 1, start=int(rng.integers(0, PERIOD)), doppler_hz=1.0, amplitude=amplitude_for(CN0))
    shade_from = start_lead + 4_000 + SETTLE_SAMPLES
    sat.shades = [(0, shade_from, shade_from + SHADE_LINES)]
    settings = acq_top.reacq_settings(bins=3, threshold=LONG_THRESHOLD, ratio=RATIO, coherent=16, noncoherent=1)
    await top.start(make_streams(lines, [sat], rng), loss_dumps=8, reacq=settings, reacq_delay=REACQ_DELAY)
    firmware = top.tb.firmware
    await firmware.load_memory_code(MASTER // 4, MEMORY_CODE, 1 - 2 * chips)
    master, slave = pair_configs(1, lane.CODE_SRC_MEMORY, IF_HZ[1])
    master, apply_index = await acq_top.start_pair_at_truth(top, sat, master, slave, MASTER)
    shade_index = shade_from + top.lag
    await top.wait_until(shade_index - 2_000)
    before = (await status_state(firmware, MASTER), await status_state(firmware, SLAVE))
    commits_before = len((await top.tb.read_log()).commits)

    # From here on nothing is written until the end
    await top.wait_until(shade_index + SHADE_LINES + RECOVER_SAMPLES - 4_000)
    after = (await status_state(firmware, MASTER), await status_state(firmware, SLAVE))
    found = await top.acq_records()
    events = await firmware.pop_events()
    model, log, last, errors = await top.model_run()
    job_errors, restarts, wanted_events = acq_top.check_jobs(top, found, model, {MASTER: (master, chips)},
                                                             settings, [])
    errors += job_errors
    if top.restarts_seen != restarts:
        errors.append(f"handoff restarts taken by u_corr {top.restarts_seen}, the model's {restarts}")
    if acq_events(events) != [tuple(item) for item in wanted_events]:
        errors.append(f"acquisition events {acq_events(events)}, the model's {wanted_events}")
    if len(log.commits) != commits_before:
        errors.append(f"u_corr took {len(log.commits) - commits_before} commits after the pair was tracking")

    if before != ((integ.CH_TRACK, 1), (integ.SL_TRACK, 1)):
        errors.append(f"before the shade (state, valid) master {before[0]}, slave {before[1]}")
    if after != ((integ.CH_TRACK, 1), (integ.SL_TRACK, 1)):
        errors.append(f"at the end (state, valid) master {after[0]}, slave {after[1]}")
    seen_tail = tail_events(events, last)
    model_tail = tail_events(model.events, last)
    if seen_tail != model_tail:
        errors.append(f"tail events (seen, model): {seen_tail} {model_tail}")

    # The specified path: master leaves TRACK, slave waits for it, master LOST, handoff, both back
    master_changes = state_changes(events, MASTER)
    slave_changes = state_changes(events, SLAVE)
    left = [change for change in master_changes if change[0] >= shade_index and change[1] == integ.CH_TRACK]
    waited = [change for change in slave_changes if change[0] >= shade_index and change[2] == integ.SL_WAIT_MASTER]
    if not left or not waited or waited[0][0] != left[0][0] or waited[0][3] != integ.REASON_MASTER_LOST:
        errors.append(f"the slave did not leave TRACK with reason master lost in the job where its master left "
                      f"TRACK: master {master_changes}, slave {slave_changes}")
    handed = [record for record in found if record.reacq and record.handoff]
    wanted = []
    if left:
        wanted += [(integ.EV_STATE, MASTER, left[0][2] | integ.CH_TRACK << 4 | left[0][3] << 8),
                   (integ.EV_STATE, SLAVE, integ.SL_WAIT_MASTER | integ.SL_TRACK << 4
                    | integ.REASON_MASTER_LOST << 8)]
    wanted += [(integ.EV_STATE, MASTER, integ.CH_LOST | integ.CH_DEGRADED << 4 | integ.REASON_LOSS << 8)]
    if handed:
        number = handed[0].job_number
        wanted += reacquired_pair_events(number)
    else:
        errors.append(f"no reacquisition job handed off: {found}")
    if not ordered(events, wanted):
        errors.append(f"events out of the specified order; wanted in order {wanted}")
    summary = [f"shade of antenna 0 from sample {shade_index} for {SHADE_LINES} samples",
               f"master state changes (sample, old, new, reason) {master_changes}",
               f"slave state changes {slave_changes}"] + [f"job record {record}" for record in found]
    write_result(top.tb, "recovery_master_lost.txt", summary)
    assert not errors, report(errors + summary)


BLOCK_PERIODS = 16
RELOCK_DUMPS = 30


@cocotb.test()
async def recovery_slave_blockage(dut):
    """Antenna 1 blocked under a tracking pair: the slave is invalid from its first blocked dump, goes
    LOST while the master tracks, and is back in TRACK within RELOCK_DUMPS dumps of the first clear one."""
    start_lead = 2_000
    lines = start_lead + 4_000 + 22_000 + BLOCK_PERIODS * PERIOD + 26_000
    top = AcqTop(dut, BENCH, lines + 10_000, "recovery_slave_blockage")
    rng = top.rng
    chips = memory_chips(rng)
    sat = Satellite(chips, 1, start=int(rng.integers(0, PERIOD)), doppler_hz=1.0, amplitude=amplitude_for(CN0))
    # The blockage starts on a code epoch, so no dump is partly blocked
    block_line = sat.start + PERIOD * -(-(start_lead + 4_000 + 22_000 - sat.start) // PERIOD)
    sat.shades = [(1, block_line, block_line + BLOCK_PERIODS * PERIOD)]
    await top.start(make_streams(lines, [sat], rng), loss_dumps=8)
    firmware = top.tb.firmware
    await firmware.load_memory_code(MASTER // 4, MEMORY_CODE, 1 - 2 * chips)
    master, slave = pair_configs(1, lane.CODE_SRC_MEMORY, IF_HZ[1])
    await acq_top.start_pair_at_truth(top, sat, master, slave, MASTER)
    blocked_from = block_line + top.lag
    blocked_to = blocked_from + BLOCK_PERIODS * PERIOD
    await top.wait_until(blocked_from - 1_000)
    before = (await status_state(firmware, MASTER), await status_state(firmware, SLAVE))
    await top.wait_until(lines + top.lag - 3_000)
    after = (await status_state(firmware, MASTER), await status_state(firmware, SLAVE))
    events = await firmware.pop_events()
    model, log, last, errors = await top.model_run()
    if top.restarts_seen:
        errors.append(f"restarts reached the correlator: {top.restarts_seen}")
    seen_tail = tail_events(events, last)
    model_tail = tail_events(model.events, last)
    if seen_tail != model_tail:
        errors.append(f"tail events (seen, model): {seen_tail} {model_tail}")
    if before != ((integ.CH_TRACK, 1), (integ.SL_TRACK, 1)):
        errors.append(f"before the blockage (state, valid) master {before[0]}, slave {before[1]}")
    if after != ((integ.CH_TRACK, 1), (integ.SL_TRACK, 1)):
        errors.append(f"at the end (state, valid) master {after[0]}, slave {after[1]}")

    # Slave states against the pair's dumps around the blockage
    dumps = sorted(dump["index"] for dump in log.dumps if dump["slot"] == MASTER)
    first_blocked = next((index for index in dumps if index - PERIOD + 1 >= blocked_from), None)
    first_clear = next((index for index in dumps if index - PERIOD + 1 >= blocked_to), None)
    if first_blocked is None or first_clear is None:
        errors.append(f"no pair dump after the blockage began or ended: last dumps {dumps[-4:]}")
        assert not errors, report(errors)
    master_changes = [change for change in state_changes(events, MASTER) if change[0] >= blocked_from]
    slave_changes = [change for change in state_changes(events, SLAVE) if change[0] >= blocked_from]
    summary = [f"antenna 1 blocked from sample {blocked_from} to {blocked_to}",
               f"first blocked dump {first_blocked}, first clear dump {first_clear}",
               f"slave state changes (sample, old, new, reason) {slave_changes}"]
    if master_changes:
        errors.append(f"the master changed state during or after the blockage: {master_changes}")
    if not slave_changes or slave_changes[0][0] != first_blocked or slave_changes[0][1] != integ.SL_TRACK:
        errors.append(f"the slave did not leave TRACK at its first blocked dump {first_blocked}")
    if not any(change[2] == integ.SL_LOST and change[0] < blocked_to for change in slave_changes):
        errors.append("the slave did not reach LOST during the blockage")
    relocked = [change for change in slave_changes if change[0] >= first_clear and change[2] == integ.SL_TRACK]
    if relocked:
        dumps_taken = (relocked[0][0] - first_clear) // PERIOD + 1
        summary.append(f"slave back in TRACK at sample {relocked[0][0]}, clear dump {dumps_taken}")
        if dumps_taken > RELOCK_DUMPS:
            errors.append(f"the slave took {dumps_taken} clear dumps to re-lock, the limit is {RELOCK_DUMPS}")
    else:
        errors.append("the slave did not return to TRACK after the blockage")

    # The same in the slave's measurement records
    meas = await firmware.read("RING_WRITE_INDEX", records.RING_MEAS)
    found = [records.MeasRecord.from_words(top.tb.read_raw_record(acq_top.MEAS_BASE, index))
             for index in range(meas)]
    slave_records = [record for record in found if record.slot == SLAVE]
    blocked = [record for record in slave_records if first_blocked <= record.index < first_clear]
    if not blocked or any(record.valid for record in blocked):
        errors.append(f"slave records during the blockage are missing or valid: {blocked}")
    back = [record for record in slave_records if record.index >= first_clear and record.valid]
    if not back:
        errors.append("no valid slave record after the blockage")
    elif relocked and (back[0].index - back[0].lock_time) & integ.INDEX_MASK != relocked[0][0]:
        errors.append(f"record lock start {(back[0].index - back[0].lock_time) & integ.INDEX_MASK}, TRACK "
                      f"event at {relocked[0][0]}")
    write_result(top.tb, "recovery_slave_blockage.txt", summary)
    assert not errors, report(errors + summary)


def alternation_errors(found, model, slot, pushed_count):
    """Job kinds against the choice rule: when a request is pending and software jobs wait, the kind
    that did not run last goes. A job starts when the previous record is taken, just after its finish
    index. Returns the errors and the number of starts too close to a request to judge."""
    errors = []
    unclear = 0
    requests = sorted(item["index"] for item in model.reacq if item["slot"] == slot)
    served = 0
    software_started = 0
    for position, record in enumerate(found):
        if position == 0:
            software_started += not record.reacq
            served = len([index for index in requests if index <= record.s0]) if record.reacq else served
            continue
        start = found[position - 1].finish
        pending = [index for index in requests[served:] if index < start]
        if any(abs(index - start) < 64 for index in requests[served:]):
            unclear += 1
        elif pending and software_started < pushed_count:
            want = not found[position - 1].reacq
            if bool(record.reacq) != want:
                errors.append(f"job {position} is {'a reacquisition' if record.reacq else 'software'}, but both "
                              f"kinds waited and job {position - 1} was of the other kind")
        elif pending and not record.reacq:
            errors.append(f"job {position} is software while only a reacquisition waited")
        elif not pending and record.reacq:
            errors.append(f"job {position} is a reacquisition with no request pending at sample {start}")
        if record.reacq:
            served = len([index for index in requests if index < start])
        else:
            software_started += 1
    return errors, unclear


@cocotb.test()
async def recovery_setting_satellite(dut):
    """A satellite sets: its reacquisition fails and is retried after REACQ_DELAY, while queued software
    jobs run in turn with it and reuse or recapture as the reacquisition captures come between."""
    start_lead = 2_000
    set_line = start_lead + 4_000 + SETTLE_SAMPLES
    lines = set_line + 40_000
    top = AcqTop(dut, BENCH, lines + 10_000, "recovery_setting_satellite")
    rng = top.rng
    chips = memory_chips(rng)
    other_chips = memory_chips(rng)
    setting = Satellite(chips, 0, start=int(rng.integers(0, PERIOD)), doppler_hz=1.0,
                        amplitude=amplitude_for(CN0), sets_at=set_line)
    staying = Satellite(other_chips, 1, start=int(rng.integers(0, PERIOD)), doppler_hz=1800.0,
                        amplitude=amplitude_for(CN0))
    settings = acq_top.reacq_settings(bins=3, threshold=THRESHOLD, ratio=RATIO)
    await top.start(make_streams(lines, [setting, staying], rng), loss_dumps=8, reacq=settings,
                    reacq_delay=REACQ_DELAY)
    firmware = top.tb.firmware
    await firmware.load_memory_code(0, MEMORY_CODE, 1 - 2 * chips)
    await firmware.load_memory_code(1, MEMORY_CODE + 2, 1 - 2 * other_chips)
    master, slave = pair_configs(0, lane.CODE_SRC_MEMORY, IF_HZ[0])
    master, apply_index = await acq_top.start_pair_at_truth(top, setting, master, slave, MASTER)

    # Six software jobs for the other satellite, pushed before the master can be LOST
    await top.wait_until(set_line + top.lag + 3_000)
    other, _ = pair_configs(1, lane.CODE_SRC_MEMORY, IF_HZ[1])
    other.code_index = MEMORY_CODE + 2
    software = []
    for number in range(6):
        job = search_job(other, 4, IF_HZ[1], bins=24, threshold=THRESHOLD, ratio=RATIO, target=False, reuse=1)
        software.append((job, other_chips))
        await push_job(top.tb, job)
    await top.wait_software_records(len(software), lines + top.lag - 3_000)
    await top.wait_samples(1_000)

    found = await top.acq_records()
    state = await status_state(firmware, MASTER)
    events = acq_top.recorded_events(await firmware.pop_events(), found)
    model, log, last, errors = await top.model_run()
    job_errors, restarts, wanted_events = acq_top.check_jobs(top, found, model, {MASTER: (master, chips)},
                                                             settings, software)
    errors += job_errors
    if top.restarts_seen or restarts:
        errors.append(f"restarts taken by u_corr {top.restarts_seen}, the model's {restarts}")
    if acq_events(events) != [tuple(item) for item in wanted_events]:
        errors.append(f"acquisition events {acq_events(events)}, the model's {wanted_events}")
    seen_tail = tail_events(events, last)
    model_tail = tail_events(model.events, last)
    if seen_tail != model_tail:
        errors.append(f"tail events (seen, model): {seen_tail} {model_tail}")
    if state[0] != integ.CH_LOST:
        errors.append(f"the master is in state {state[0]} at the end, not LOST")

    reacq = [record for record in found if record.reacq]
    if len(reacq) < 2:
        errors.append(f"{len(reacq)} reacquisition jobs ran, a retry needs at least 2")
    if any(record.passed or record.handoff for record in reacq):
        errors.append("a reacquisition of the set satellite passed")
    requests = sorted(item["index"] for item in model.reacq if item["slot"] == MASTER)
    if any(later - earlier < REACQ_DELAY for earlier, later in zip(requests, requests[1:])):
        errors.append(f"model requests closer than REACQ_DELAY: {requests}")
    order_errors, unclear = alternation_errors(found, model, MASTER, len(software))
    errors += order_errors
    # A retry asked before REACQ_DELAY would run on a request that an earlier job already served
    served = [max([index for index in requests if index <= record.s0], default=None) for record in reacq]
    if None in served or len(set(served)) != len(served):
        errors.append(f"reacquisition captures at {[record.s0 for record in reacq]} do not each follow a "
                      f"request of their own among {requests}")
    elif len(found) > 2:
        unserved = [index for index in requests if index < found[-3].finish and index not in served]
        if unserved:
            errors.append(f"requests at {unserved} were never run, the captures followed {served}")
    after_reacq = [record for earlier, record in zip(found, found[1:]) if earlier.reacq and not record.reacq]
    if not any(record.recaptured for record in after_reacq):
        errors.append("no reuse job followed a reacquisition capture and captured again")
    if not any(record.reused for record in found):
        errors.append("no reuse job ran on an earlier software capture")
    kinds = "".join("R" if record.reacq else "S" for record in found)
    flags = [("reused" if record.reused else "recaptured" if record.recaptured else "captured") for record in found]
    if "RS" not in kinds or "SR" not in kinds:
        errors.append(f"the jobs ran as {kinds}, so no alternation was seen")
    summary = [f"satellite set at sample {set_line + top.lag}",
               f"requests of slot {MASTER} (model): {requests}",
               f"jobs in order: {kinds}, {flags}",
               f"starts too close to a request to judge the choice: {unclear}",
               f"master state changes {state_changes(events, MASTER)}"]
    write_result(top.tb, "recovery_setting_satellite.txt", summary + [f"job record {r}" for r in found])
    assert not errors, report(errors + summary)


def long_dump_errors(top, log, sat, slot, periods, label, begin, end, summary, events):
    """After a restart at `begin`, one-period dumps only, then dumps of `periods` periods, the first
    ending at a secondary-code epoch of the signal, and at the first such epoch after the switching
    update that the TRACK dump sends."""
    dumps = sorted((dump["index"], dump["periods"]) for dump in log.dumps if dump["slot"] == slot
                   and dump["index"] > begin and (end is None or dump["index"] < end))
    long_dumps = [item for item in dumps if item[1] == periods]
    if not long_dumps:
        return [f"after the {label} no dump of {periods} periods: {dumps[:4]} ... {dumps[-4:]}"]
    errors = []
    tracked = [change[0] for change in state_changes(events, slot)
               if change[2] == integ.CH_TRACK and begin < change[0] < long_dumps[0][0]]
    if not tracked or long_dumps[0][0] - tracked[0] > (periods + 1) * PERIOD:
        errors.append(f"after the {label} the first long dump ends at {long_dumps[0][0]}, not within "
                      f"{periods + 1} periods of the TRACK dump ({tracked})")
    first_long = dumps.index(long_dumps[0])
    others = [item for item in dumps[:first_long] if item[1] != 1]
    if others:
        errors.append(f"after the {label} dumps of more than one period before the switch: {others}")
    position = (long_dumps[0][0] - top.lag - sat.start) / PERIOD
    if abs(position - round(position)) > 0.1 or round(position) % periods:
        errors.append(f"after the {label} the first long dump ends at sample {long_dumps[0][0]}, "
                      f"{position:.2f} periods from the first secondary epoch, not at an epoch")
    summary.append(f"after the {label}: {first_long} one-period dumps, then {len(long_dumps)} of {periods} "
                   f"periods, the first ending at sample {long_dumps[0][0]}")
    return errors


@cocotb.test()
async def acq_handoff_long_integration(dut):
    """A single set for 20 periods started by a handoff dumps every period until it is in TRACK with
    secondary sync, then dumps 20 periods from a secondary-code epoch."""
    single = 6
    sec_length = 20
    lines = 90_000
    top = AcqTop(dut, BENCH, lines + 10_000, "acq_handoff_long_integration")
    rng = top.rng
    chips = memory_chips(rng)
    secondary = rng.integers(0, 2, sec_length)
    sat = Satellite(chips, 0, start=int(rng.integers(0, PERIOD)), doppler_hz=1.0, amplitude=amplitude_for(CN0),
                    secondary=secondary)
    await top.start(make_streams(lines, [sat], rng))
    firmware = top.tb.firmware
    await firmware.load_memory_code(single // 4, MEMORY_CODE, 1 - 2 * chips)
    await acq_top.load_secondary(top, 1, secondary)
    config, _ = pair_configs(0, lane.CODE_SRC_MEMORY, IF_HZ[0], periods=sec_length)
    config = acq_top.replace(config, role=lane.ROLE_SINGLE, sec_enable=1, sec_index=1)
    await firmware.commit(single, config, None, start=False)
    # Secondary chips flip the sign every period, so the job sums one period coherently, and with
    # 31 us coherent intervals bins 1 kHz apart look alike, so it searches the one bin
    job = search_job(config, single, IF_HZ[0], bins=1, threshold=SECONDARY_THRESHOLD, ratio=RATIO, coherent=1,
                     noncoherent=16)
    await push_job(top.tb, job)
    record = (await top.wait_acq_records(1, 16_000))[0]
    wanted, restart, wanted_events = top.expected(job, chips, record, number=0)
    errors = compare_acq(record, wanted, "result record")
    check_truth(top, sat, record, 0, errors, "stimulus")
    if restart is None:
        errors.append(f"the model hands nothing off for {record}")
        assert not errors, report(errors)

    await top.wait_until(lines + top.lag - 3_000)
    state = await status_state(firmware, single)
    events = await firmware.pop_events()
    model, log, last, model_errors = await top.model_run([restart])
    errors += model_errors
    if acq_events(events) != [tuple(item) for item in wanted_events]:
        errors.append(f"acquisition events {acq_events(events)}, expected {wanted_events}")
    if tail_events(events, last) != tail_events(model.events, last):
        errors.append(f"tail events (seen, model): {tail_events(events, last)} {tail_events(model.events, last)}")
    if state != (integ.CH_TRACK, 1):
        errors.append(f"(state, valid) at the end {state}")
    summary = [f"handoff restart {restart}", f"state changes {state_changes(events, single)}"]
    errors += long_dump_errors(top, log, sat, single, sec_length, "handoff", restart.apply_index, None, summary,
                               events)
    write_result(top.tb, "acq_handoff_long_integration.txt", summary)
    assert not errors, report(errors + summary)


async def long_recovery_run(dut, name, lines, shade_at, shade_lines):
    """A single set for 20 periods, shaded on antenna 0 from the line `shade_at` gives for the signal."""
    top = AcqTop(dut, BENCH, lines + 10_000, name)
    rng = top.rng
    chips = memory_chips(rng)
    secondary = rng.integers(0, 2, SEC_LENGTH)
    sat = Satellite(chips, 0, start=int(rng.integers(0, PERIOD)), doppler_hz=1.0, amplitude=amplitude_for(CN0),
                    secondary=secondary)
    shade_from = shade_at(sat)
    sat.shades = [(0, shade_from, shade_from + shade_lines)]
    single = 6
    sec_length = SEC_LENGTH
    settings = acq_top.reacq_settings(bins=1, threshold=SECONDARY_THRESHOLD, ratio=RATIO, coherent=1,
                                      noncoherent=16)
    # The power tests start again when the slot switches to 20 periods and wait for 2**DEV_SHIFT long
    # dumps, 410,000 samples at the default of 5. A shift of 1 arms them after two long dumps.
    thresholds = short_code_thresholds(10 ** (CN0 / 10) * PERIOD / acq_top.SAMPLE_RATE)
    thresholds.loss_dumps = 2
    thresholds.dev_shift = 1
    await top.start(make_streams(lines, [sat], rng), thresholds=thresholds, reacq=settings,
                    reacq_delay=REACQ_DELAY)
    firmware = top.tb.firmware
    await firmware.load_memory_code(single // 4, MEMORY_CODE, 1 - 2 * chips)
    await acq_top.load_secondary(top, 1, secondary)
    config, _ = pair_configs(0, lane.CODE_SRC_MEMORY, IF_HZ[0], periods=sec_length)
    config = acq_top.replace(config, role=lane.ROLE_SINGLE, sec_enable=1, sec_index=1)
    config, apply_index = await acq_top.start_pair_at_truth(top, sat, config, None, single)
    await top.wait_until(shade_from + top.lag - 2_000)
    before = await status_state(firmware, single)
    await top.wait_until(lines + top.lag - 3_000)
    after = await status_state(firmware, single)
    found = await top.acq_records()
    events = await firmware.pop_events()
    model, log, last, errors = await top.model_run()
    job_errors, restarts, wanted_events = acq_top.check_jobs(top, found, model, {single: (config, chips)},
                                                             settings, [])
    errors += job_errors
    if top.restarts_seen != restarts:
        errors.append(f"handoff restarts taken by u_corr {top.restarts_seen}, the model's {restarts}")
    if acq_events(events) != [tuple(item) for item in wanted_events]:
        errors.append(f"acquisition events {acq_events(events)}, the model's {wanted_events}")
    seen_tail = tail_events(events, last)
    if seen_tail != tail_events(model.events, last):
        errors.append(f"tail events (seen, model): {seen_tail} {tail_events(model.events, last)}")
    if before != (integ.CH_TRACK, 1) or after != (integ.CH_TRACK, 1):
        errors.append(f"(state, valid) before the shade {before}, at the end {after}")

    summary = [f"shade from sample {shade_from + top.lag} for {shade_lines} samples",
               f"state changes (sample, old, new, reason) {state_changes(events, single)}"]
    errors += long_dump_errors(top, log, sat, single, sec_length, "start", apply_index, shade_from + top.lag,
                               summary, events)
    if restarts:
        errors += long_dump_errors(top, log, sat, single, sec_length, "handoff", restarts[-1].apply_index, None,
                                   summary, events)
    else:
        errors.append("no handoff restart, so no recovery to check")
    write_result(top.tb, f"{name}.txt", summary + [f"job record {r}" for r in found])
    assert not errors, report(errors + summary)


@cocotb.test()
async def recovery_long_integration(dut):
    """A single set for 20 periods is lost and reacquired: it dumps every period until frequency lock and
    secondary sync, reaches TRACK and returns to 20 periods at a secondary-code epoch."""
    shade_from = 2_000 + 4_000 + 50_000
    shade_lines = 2 * SEC_LENGTH * PERIOD + 2_500
    await long_recovery_run(dut, "recovery_long_integration", shade_from + shade_lines + 70_000,
                            lambda sat: shade_from, shade_lines)


@cocotb.test()
async def recovery_long_integration_short(dut):
    """The same loss and recovery with the shade over exactly two 20-period dumps, the first that start
    after line 43,000, which are the first two that the power tests judge at seed 1."""
    long_dump = SEC_LENGTH * PERIOD
    first = 43_000

    def shade_at(sat):
        return sat.start + long_dump * -(-(first - sat.start) // long_dump)

    await long_recovery_run(dut, "recovery_long_integration_short", first + 3 * long_dump + 56_000, shade_at,
                            2 * long_dump)


WRAP_SLOT = 2
# Two register writes between commits of the burst, and the slot's visit hold
WRAP_SLACK = 64


@cocotb.test()
async def acq_restart_generation_wrap(dut):
    """Twenty commits with start to one running slot, written back to back from just after its first dump.

    The slot's generation steps at most once per 32-sample block, so each commit after the first of
    a block waits for the block to end and is taken soon after, and the generation comes round
    within the burst. The first dump's update, stored when the burst starts, is never applied.
    Dumps, updates and records against the model.
    """
    lines = 9_000
    top = AcqTop(dut, BENCH, lines + 10_000, "acq_restart_generation_wrap")
    rng = top.rng
    chips = memory_chips(rng)
    sat = Satellite(chips, 1, start=int(rng.integers(0, PERIOD)), doppler_hz=300.0, amplitude=amplitude_for(CN0))
    await top.start(make_streams(lines, [sat], rng))
    firmware = top.tb.firmware
    await firmware.load_memory_code(WRAP_SLOT // 4, MEMORY_CODE, 1 - 2 * chips)
    master, _ = pair_configs(1, lane.CODE_SRC_MEMORY, IF_HZ[1])
    single = replace(master, role=lane.ROLE_SINGLE)
    start_at = top.now() + 300
    await firmware.commit(WRAP_SLOT, single, None, start=True, apply_index=start_at)
    await acq_top.stage_commit(firmware, single, None, 0)

    # The burst starts once the first dump's update has been stored. Each commit changes only the
    # carrier word, and its apply index of 0 has passed, so it applies at the slot's next visit.
    await top.wait_until(start_at + PERIOD + 40)
    responses = []
    for number in range(20):
        word = hz_word(IF_HZ[1] + 50.0 * (number + 1))
        await firmware.write("CFG_FIRST", word, 4)
        before = top.now()
        await acq_top.commit_in_cycle(top, int(dut.cycle.value), WRAP_SLOT, replace(single, carr_freq=word), None,
                                      True, 0)
        responses.append(top.now() - before)
    await top.wait_samples(2_000)
    model, log, last, errors = await top.model_run([])

    starts = [entry for entry in log.commits if entry["slot"] == WRAP_SLOT and entry["start"]]
    burst = starts[1:]
    if len(burst) != 20:
        errors.append(f"u_corr took {len(burst)} commits of the burst, 20 written")
    dumps = [dump for dump in model.corr.dump_generations(WRAP_SLOT) if dump[1] == 1]
    stored = [update for cycle, update in model.updates if update["slot"] == WRAP_SLOT and dumps
              and update["apply_index"] == dumps[-1][0] + lane.UPDATE_DELAY and burst and cycle < burst[0]["cycle"]]
    if not stored:
        errors.append(f"no update of the first generation was stored before the burst (dumps of it {dumps})")
    labels = [f"commit {number} of the burst" for number in range(len(burst))]
    errors += acq_top.restart_take_errors(model, log, WRAP_SLOT, burst, labels, WRAP_SLACK)
    taken = [acq_top.index_of_cycle(log, entry["cycle"]) for entry in burst]
    steps = len(model.corr.stepping_writes(WRAP_SLOT))
    # A commit taken before the slot's visit has applied the one before it replaces that one and does
    # not step, so the count is the model's. The burst must still bring the generation round.
    if steps < 17:
        errors.append(f"the slot's generation stepped {steps} times in all, so the burst did not bring it round")
    summary = [f"first dump at {dumps}, burst taken at samples {taken}", f"commit responses in samples {responses}"]
    write_result(top.tb, "acq_restart_generation_wrap.txt", summary)
    assert not errors, report(errors + summary)


DECISION_OFFSETS = (-1, 0, 2)
DECISION_TARGET = 2
PROBE_SLOT = 12
PROBE_LIMIT = 10


@cocotb.test()
async def acq_commit_at_decision(dut):
    """A pair commit to a handoff's target offered one cycle before, in and two cycles after the decision.

    Every job is the same job pushed at the same sample phase, so its handoff restart reaches u_corr
    in the same cycle (K) after the push. The correlator takes no commit from the decision D until
    K, so probe commits to an idle slot, offered one cycle earlier in each job, find D as the first
    cycle whose probe waits until K + 1. A commit to the target offered before D then cancels the
    handoff and is reported, and one offered from D on is taken after the restart and leaves the
    handoff standing. Neither is lost, and no record is marked both handed off and cancelled.
    """
    spacing = 6 * PERIOD
    jobs_most = 1 + PROBE_LIMIT + len(DECISION_OFFSETS)
    lines = 4_000 + jobs_most * spacing
    top = AcqTop(dut, BENCH, lines + 10_000, "acq_commit_at_decision")
    rng = top.rng
    chips = memory_chips(rng)
    sat = Satellite(chips, 1, start=int(rng.integers(0, PERIOD)), doppler_hz=300.0, amplitude=amplitude_for(CN0))
    await top.start(make_streams(lines, [sat], rng))
    firmware = top.tb.firmware
    await firmware.load_memory_code(0, MEMORY_CODE, 1 - 2 * chips)
    master, slave = pair_configs(1, lane.CODE_SRC_MEMORY, IF_HZ[1])
    probe = lane.SlotConfig(role=lane.ROLE_OFF)
    errors = []

    # The harness shows the queue's restart_hold, whose first cycle is the decision
    holds = []

    async def watch_hold():
        while True:
            await RisingEdge(dut.restart_hold)
            holds.append(int(dut.cycle.value))

    cocotb.start_soon(watch_hold())

    # Latency of a COMMIT write from its first edge to u_corr, on the pair's first commit
    await acq_top.stage_commit(firmware, master, slave, 0)
    issued = await acq_top.commit_in_cycle(top, int(dut.cycle.value) + 40, DECISION_TARGET, master, slave, False, 0)
    log = await top.tb.read_log()
    latency = log.commits[-1]["cycle"] - issued
    job = search_job(master, DECISION_TARGET, IF_HZ[1], bins=3, threshold=THRESHOLD, ratio=RATIO)
    pushed = []

    async def run_job(commit=None):
        """One job at the next push phase, with a commit (slot, first, second, offset from K) or none."""
        at_index = top.now() + 64 + (-(top.now() + 64 - pushed[0]) % spacing if pushed else 0)
        await push_job(top.tb, job, at_index=at_index)
        pushed.append(at_index)
        offered = None
        if commit is not None:
            slot, first, second, back = commit
            await acq_top.stage_commit(firmware, first, second, 0)
            log = await top.tb.read_log()
            offered = log.frame_cycle(at_index, acq_top.FRAME_CYCLES) + lead - back
            await acq_top.commit_in_cycle(top, offered - latency, slot, first, second, False, 0)
        await top.wait_acq_records(len(pushed), spacing - 64)
        log = await top.tb.read_log()
        restart = log.frame_cycle(at_index, acq_top.FRAME_CYCLES) + lead
        return offered, restart, log

    # Reference job, then probes stepping back from K until one is taken at once
    lead = 0
    await run_job()
    log = await top.tb.read_log()
    if len(log.restarts) != 1:
        errors.append(f"the reference job made restarts {log.restarts}")
        assert not errors, report(errors)
    lead = log.restarts[0]["cycle"] - log.frame_cycle(pushed[0], acq_top.FRAME_CYCLES)
    decision_back = None
    probes = []
    for back in range(1, PROBE_LIMIT + 1):
        offered, restart, log = await run_job((PROBE_SLOT, probe, None, back))
        taken = [entry["cycle"] for entry in log.commits if entry["slot"] == PROBE_SLOT][-1]
        probes.append((back, taken - offered))
        if log.restarts[-1]["cycle"] != restart:
            errors.append(f"probe job {len(pushed) - 1}: restart in cycle {log.restarts[-1]['cycle']}, not {restart}")
        if taken == offered:
            decision_back = back - 1
            break
        if taken != restart + 1:
            errors.append(f"probe offered {back} cycles before the restart was taken in {taken - restart} from it, "
                          f"expected the cycle after the restart")
    if decision_back is None or decision_back < 1:
        errors.append(f"no decision found before the restart: (cycles before K, wait) {probes}")
        assert not errors, report(errors)
    log = await top.tb.read_log()
    last_decision = log.restarts[-1]["cycle"] - decision_back
    if last_decision not in holds:
        errors.append(f"the probes put the decision in cycle {last_decision}, restart_hold rose in cycles "
                      f"{holds[-3:]}")

    # The commits to the target
    planned = {}
    for offset in DECISION_OFFSETS:
        moved = replace(master, carr_freq=hz_word(IF_HZ[1] + 20.0 * len(pushed)))
        offered, restart, _ = await run_job((DECISION_TARGET, moved, slave, decision_back - offset))
        planned[len(pushed) - 1] = (offered - offset, restart, offered, offset)

    await top.wait_samples(spacing)
    found = await top.acq_records()
    events = await firmware.pop_events()
    log = await top.tb.read_log()
    wanted_restarts = []
    wanted_events = []
    outcomes = []
    for number, record in enumerate(found):
        seen = False
        if number in planned:
            decision, restart_cycle, offered, offset = planned[number]
            seen = offset < 0
            if seen:
                wanted_taken = offered
            elif offered <= restart_cycle:
                wanted_taken = restart_cycle + 1
            else:
                wanted_taken = offered
            taken = [entry["cycle"] for entry in log.commits if entry["slot"] == DECISION_TARGET
                     and decision - 64 < entry["cycle"] < decision + 64]
            if taken != [wanted_taken]:
                errors.append(f"job {number}: the commit offered in D{offset:+d} was taken in cycles "
                              f"{[cycle - decision for cycle in taken]} from D, expected D{wanted_taken - decision:+d}")
            restarts = [entry["cycle"] for entry in log.restarts if entry["slot"] == DECISION_TARGET
                        and decision - 64 < entry["cycle"] < decision + 64]
            if restarts != ([] if seen else [restart_cycle]):
                errors.append(f"job {number}: handoff restarts reached u_corr in cycles {restarts}, expected "
                              f"{[] if seen else [restart_cycle]}")
            outcomes.append((offset, record.handoff, record.cancelled))
        wanted, restart, job_events = top.expected(job, chips, record, number=number, cancelled=seen)
        errors += compare_acq(record, wanted, f"job {number}")
        if record.handoff and record.cancelled:
            errors.append(f"job {number} is marked both handed off and cancelled")
        if (record.handoff, record.cancelled) != (int(not seen), int(seen)):
            errors.append(f"job {number}: HANDOFF {record.handoff}, CANCELLED {record.cancelled}, "
                          f"expected {int(not seen)} and {int(seen)}")
        if restart is not None:
            wanted_restarts.append(restart)
        wanted_events += job_events
    if len(found) != len(pushed):
        errors.append(f"{len(found)} acquisition records, {len(pushed)} expected")
    if acq_events(events) != wanted_events:
        errors.append(f"acquisition events {acq_events(events)}, expected {wanted_events}")

    # The chain model with every commit and restart that u_corr took, so every commit is applied
    model, log, last, model_errors = await top.model_run(wanted_restarts)
    errors += model_errors
    for number, (decision, restart_cycle, offered, offset) in planned.items():
        if decision not in holds:
            errors.append(f"job {number}: decision taken in cycle {decision}, restart_hold rose in cycles "
                          f"{[cycle for cycle in holds if abs(cycle - decision) < 64]}")
    summary = [f"commit latency {latency} cycles, handoff restart {lead} cycles after the push's sample",
               f"(cycles before K, wait) of the probes {probes}, decision {decision_back} cycles before K",
               f"(offset from D, handoff, cancelled) {outcomes}"] + [f"job {n}: {r}" for n, r in enumerate(found)]
    write_result(top.tb, "acq_commit_at_decision.txt", summary)
    assert not errors, report(errors + summary)


PARITY_LINES = 76_000
PARITY_TRACK_LIMIT = 30_000
PARITY_RECOVER_LIMIT = 44_000
RESTART_LEAD = 3_000


async def wait_pair_valid(top, limit):
    """Polls the pair's status once per code period; returns the sample where both read TRACK and VALID."""
    firmware = top.tb.firmware
    deadline = top.now() + limit
    while top.now() < deadline:
        if (await status_state(firmware, MASTER), await status_state(firmware, SLAVE)) == \
                ((integ.CH_TRACK, 1), (integ.SL_TRACK, 1)):
            return top.now()
        await top.wait_samples(PERIOD)
    return None


async def flip_pending_restart(top, master, slave, errors):
    """A software start of the tracking pair with its apply sample well ahead. Its commit applies at the
    master's next dump, and the restart entry is flipped after that dump and before the apply sample."""
    tb = top.tb
    start_at = top.now() + RESTART_LEAD
    await tb.firmware.commit(MASTER, master, slave, True, start_at)
    log = await tb.read_log()
    taken = log.commits[-1]["cycle"]
    while True:
        await top.wait_samples(64)
        log = await tb.read_log()
        if [dump for dump in log.dumps if dump["slot"] == MASTER and dump["cycle"] > taken]:
            break
    frame = top.now() + 8
    if frame + 64 > start_at:
        errors.append(f"the flip at sample {frame} comes too close to the restart's apply sample {start_at}")
    return frame


async def flip_stored_update(top, errors):
    """The master's next loop update, flipped once u_corr has stored it and well before it falls due."""
    tb = top.tb
    since = int(top.dut.cycle.value)
    for _ in range(64):
        await top.wait_samples(32)
        log = await tb.read_log()
        stored = [update for update in log.updates if update["slot"] == MASTER and update["cycle"] > since]
        if stored and lane.index_diff(stored[-1]["apply_index"], top.now()) > 40:
            return top.now() + 8
        if stored:
            since = stored[-1]["cycle"]
    errors.append("no loop update of the master was stored early enough to flip")
    return top.now() + 8


async def parity_recovery_run(dut, table, name):
    """A tracked pair whose master's restart entry, update entry or state generation is flipped, until both
    are back in TRACK."""
    top = AcqTop(dut, BENCH, PARITY_LINES + 10_000, name)
    rng = top.rng
    chips = memory_chips(rng)
    sat = Satellite(chips, 1, start=int(rng.integers(0, PERIOD)), doppler_hz=1.0, amplitude=amplitude_for(CN0))
    settings = acq_top.reacq_settings(bins=3, threshold=LONG_THRESHOLD, ratio=RATIO, coherent=16, noncoherent=1)
    await top.start(make_streams(PARITY_LINES, [sat], rng), reacq=settings, reacq_delay=REACQ_DELAY)
    firmware = top.tb.firmware
    await firmware.load_memory_code(MASTER // 4, MEMORY_CODE, 1 - 2 * chips)
    master, slave = pair_configs(1, lane.CODE_SRC_MEMORY, IF_HZ[1])
    master, apply_index = await acq_top.start_pair_at_truth(top, sat, master, slave, MASTER)
    valid_at = await wait_pair_valid(top, apply_index + PARITY_TRACK_LIMIT - top.now())
    assert valid_at is not None, "the pair never reached TRACK with the slave valid, so the flip shows nothing"
    errors = []

    # The flip, in an idle cycle between the frame's last write-back and the next frame's first read
    bit = 0
    if table == lane.TABLE_RESTART:
        frame = await flip_pending_restart(top, master, slave, errors)
    elif table == lane.TABLE_UPDATE:
        frame = await flip_stored_update(top, errors)
    else:
        frame = top.now() + 8
    log = await top.tb.read_log()
    generation = [dump for dump in log.dumps if dump["slot"] == MASTER][-1]["generation"]
    cycle = log.frame_cycle(frame, FRAME_CYCLES) + 14
    await top.wait_cycle(cycle)
    array, word = table_ram(dut, table, MASTER, SLOTS_PER_LANE)
    if table == lane.TABLE_STATE:
        bit = int(rng.choice(state_generation_bits(array.width(word))))
    array.flip(word, bit)
    flips = [(cycle, MASTER, table, "generation") if table == lane.TABLE_STATE else (cycle, MASTER, table)]
    await top.wait_samples(4)
    await firmware.write("SLOT_STATUS_INDEX", MASTER)
    status_word = await firmware.read("SLOT_STATUS_STATE")
    counted = await firmware.read("STATE_PARITY_COUNT")

    left_at = None
    for _ in range(8):
        await top.wait_samples(PERIOD // 2)
        if (await status_state(firmware, MASTER))[0] != integ.CH_TRACK:
            left_at = top.now()
            break
    if left_at is None:
        errors.append(f"the master was still in TRACK {4 * PERIOD} samples after the flip")
    back_at = await wait_pair_valid(top, PARITY_RECOVER_LIMIT)
    if back_at is None:
        errors.append(f"the pair was not back in TRACK with the slave valid {PARITY_RECOVER_LIMIT} samples after "
                      f"the flip")
    await top.wait_samples(2 * acq_top.EPOCH_PERIOD + 320)
    after = (await status_state(firmware, MASTER), await status_state(firmware, SLAVE))
    found = await top.acq_records()
    events = await firmware.pop_events()
    model, log, last, model_errors = await top.model_run(flips=flips)
    errors += model_errors
    job_errors, restarts, wanted_events = acq_top.check_jobs(top, found, model, {MASTER: (master, chips)},
                                                             settings, [])
    errors += job_errors
    if top.restarts_seen != restarts:
        errors.append(f"handoff restarts taken by u_corr {top.restarts_seen}, the model's {restarts}")
    if acq_events(events) != [tuple(item) for item in wanted_events]:
        errors.append(f"acquisition events {acq_events(events)}, the model's {wanted_events}")
    if model.corr.unspecified:
        errors.append(f"the run reached cases the specification leaves open: {model.corr.unspecified[:4]}")

    # Status right after the flip: the dumps' generation, nothing pending, one parity error counted
    if (status_word >> 8) & 0xF != generation or status_word >> 25 & 1 or counted != 1:
        errors.append(f"after the flip SLOT_STATUS_STATE 0x{status_word:08x} (generation {(status_word >> 8) & 0xF}, "
                      f"restart pending {status_word >> 25 & 1}) and STATE_PARITY_COUNT {counted}; generation "
                      f"{generation}, none pending and 1 expected")
    if after != ((integ.CH_TRACK, 1), (integ.SL_TRACK, 1)):
        errors.append(f"at the end (state, valid) master {after[0]}, slave {after[1]}")

    # Events: the correlator's parity event, then the tail's, against the model
    parity_seen = [(item["kind"], item["slot"], item["detail"], item["index"]) for item in events
                   if item["kind"] == lane.EV_STATE_PARITY]
    parity_model = [item.key() for item in model.corr.events if item.kind == lane.EV_STATE_PARITY]
    parity_model += [(item["kind"], item["slot"], item["detail"], item["index"]) for item in model.events
                     if item["kind"] == integ.EV_STATE_PARITY]
    if parity_seen != parity_model or len(parity_seen) != 1 or parity_seen[0][1:3] != (MASTER, 0):
        errors.append(f"STATE_PARITY events {parity_seen}, the model's {parity_model}, one for slot {MASTER} "
                      f"with detail 0 expected")
    reported = [(item.slot, item.table) for item in model.corr.state_errors]
    if reported != [(MASTER, table)]:
        errors.append(f"the model's state errors (slot, table) {reported}")
    kinds = (integ.EV_SLIP, integ.EV_STATE)
    seen_tail = [key for key in tail_events(events, last) if key[0] in kinds]
    model_tail = [key for key in tail_events(model.events, last) if key[0] in kinds]
    if seen_tail != model_tail:
        errors.append(f"tail events (seen, model): {seen_tail} {model_tail}")

    # The specified path: LOST by parity, slave waits, reacquisition, both back
    wanted = [(integ.EV_STATE, MASTER, integ.CH_LOST | integ.CH_TRACK << 4 | integ.REASON_PARITY << 8),
              (integ.EV_STATE, SLAVE, integ.SL_WAIT_MASTER | integ.SL_TRACK << 4 | integ.REASON_MASTER_LOST << 8)]
    handed = [record for record in found if record.reacq and record.handoff]
    if handed:
        number = handed[0].job_number
        wanted += reacquired_pair_events(number)
    else:
        errors.append(f"no reacquisition job handed off: {found}")
    if not ordered(events, wanted):
        errors.append(f"events out of the specified order; wanted in order {wanted}")

    # Dumps of the master: none ran the dropped restart, the first after the flip is degraded
    dumps = [dump for dump in log.dumps if dump["slot"] == MASTER]
    flipped = [dump for dump in dumps if dump["cycle"] > cycle]
    if not flipped or flipped[0]["degraded"] != 1 or flipped[0]["generation"] != generation:
        errors.append(f"first master dump after the flip {flipped[:1]}, degraded with generation {generation} "
                      f"expected")
    if table == lane.TABLE_STATE and flipped and flipped[0]["restarted"] != 0:
        errors.append(f"first master dump after the flip of its state word carries restarted: {flipped[0]}")
    handoff_generation = (generation + 1) & lane.GEN_MASK
    stray = [dump["index"] for dump in dumps if dump["generation"] not in (generation, handoff_generation)
             and dump["cycle"] > cycle]
    if stray or not [dump for dump in flipped if dump["generation"] == handoff_generation]:
        errors.append(f"master dumps after the flip carry generations "
                      f"{sorted({dump['generation'] for dump in flipped})}, {generation} then {handoff_generation} "
                      f"expected")

    master_changes = state_changes(events, MASTER)
    slave_changes = state_changes(events, SLAVE)
    summary = [f"{name}: pair valid at {valid_at}, flip of bit {bit} at sample {frame} (cycle {cycle}), "
               f"master out of TRACK by {left_at}, back in TRACK with the slave valid by {back_at}",
               f"master state changes (sample, old, new, reason) {master_changes}",
               f"slave state changes {slave_changes}"] + [f"job record {record}" for record in found]
    write_result(top.tb, f"{name}.txt", summary)
    assert not errors, report(errors + summary)


@cocotb.test()
async def restart_parity_recovery(dut):
    """A tracked master's pending start flipped: the entry is dropped and the generation set back, the
    master goes LOST by parity, is reacquired with no register write, and the pair returns to TRACK.
    Dumps, updates, records, jobs and events against the model."""
    await parity_recovery_run(dut, lane.TABLE_RESTART, "restart_parity_recovery")


@cocotb.test()
async def parity_update_entry(dut):
    """A tracked master's stored loop update flipped: the entry is dropped with STATE_PARITY table 3, and
    the master recovers through LOST and reacquisition while its slave waits and seeds again."""
    await parity_recovery_run(dut, lane.TABLE_UPDATE, "parity_update_entry")


@cocotb.test()
async def state_generation_recovery(dut):
    """A generation bit of a tracked master's state word flipped: the lane rebuilds the generation, so the
    next dump carries the current one with degraded, the master goes LOST by parity and is reacquired with
    no register write, and the pair returns to TRACK. Dumps, updates, records, jobs and events against the
    model."""
    await parity_recovery_run(dut, lane.TABLE_STATE, "state_generation_recovery")


# Quick lock and loss, with the slip flags of each epoch interval

EIGHTH_LENGTH = 128
EIGHTH_PERIOD = 1024
EIGHTH_RATE = 1 << 29
# A whole number of carrier cycles per code period, so a start at a code epoch starts in phase
EIGHTH_IF_HZ = -5 * acq_top.SAMPLE_RATE / EIGHTH_PERIOD
EPOCH_MARGIN = 1200


def quick_thresholds():
    """Threshold words of a pair that locks within a few dumps and goes LOST after two bad ones."""
    return ThresholdPlan(pli_lock=13107, pli_drop=4096, pli_shift=1, mag_shift=3, dev_shift=3, power_drop=620,
                         power_ok=400, freq_lock=8192, freq_dumps=3, bit_periods=4, bit_edges=3, innov=16384,
                         relock=8192, recover_dumps=2, loss_dumps=2, lock_dumps=3)


def eighth_chip_streams(count, chips, start, carrier_hz, amplitude, rng, relative=0.3, relative_rate_hz=2.0):
    """One satellite on band 1 of both antennas with a 128-chip code at exactly 1/8 chip per sample, so
    every code period is 1,024 samples; chip 0 starts at line `start`."""
    lines = np.arange(count)
    iq = rng.normal(0.0, acq_top.NOISE_SIGMA, (4, count, 2))
    chip = ((lines - start) // 8) % EIGHTH_LENGTH
    code = 1.0 - 2.0 * np.asarray(chips, dtype=np.float64)[chip]
    phase = carrier_hz * (lines - start) / acq_top.SAMPLE_RATE
    for antenna in (0, 1):
        turns = phase + (relative + relative_rate_hz * lines / acq_top.SAMPLE_RATE if antenna else 0.0)
        value = amplitude * code * np.exp(2j * np.pi * turns)
        iq[2 * antenna + 1, :, 0] += value.real
        iq[2 * antenna + 1, :, 1] += value.imag
    return ingress.pack_streams(np.clip(np.rint(iq), -8, 7).astype(np.int64))


async def first_dump(top, slot, not_before, limit):
    """Index of the slot's first dump from the port log, polled until the sample `limit`."""
    await top.wait_until(not_before)
    while True:
        log = await top.tb.read_log()
        dumps = [dump["index"] for dump in log.dumps if dump["slot"] == slot]
        if dumps:
            return dumps[0]
        if top.now() > limit:
            raise AssertionError(f"slot {slot} made no dump by sample {top.now()}")
        await top.wait_samples(256)


async def meas_records(top):
    count = await top.tb.firmware.read("RING_WRITE_INDEX", records.RING_MEAS)
    return [records.MeasRecord.from_words(top.tb.read_raw_record(acq_top.MEAS_BASE, index))
            for index in range(count)]


@cocotb.test()
async def slip_flag_one_interval(dut):
    """A pair with one dump per epoch interval, one sample before the epoch: the slave's seed slip shows
    SLIP in the record of the next epoch only, and the records after it show SLIP 0 up to the next slip."""
    lines = 21_000
    top = AcqTop(dut, BENCH, lines + 10_000, "slip_flag_one_interval")
    rng = top.rng
    chips = rng.integers(0, 2, EIGHTH_LENGTH)
    start = int(rng.integers(0, EIGHTH_PERIOD))
    carrier_hz = EIGHTH_IF_HZ + 1.0
    words = eighth_chip_streams(lines, chips, start, carrier_hz, amplitude_for(CN0), rng)
    await top.start(words, thresholds=quick_thresholds(), epochs=False)
    firmware = top.tb.firmware
    pull_in, track = acq_top.pair_coefficients(EIGHTH_PERIOD, acq_top.SAMPLE_RATE / 8)
    await firmware.load_coefficients(0, pull_in)
    await firmware.load_coefficients(1, track)
    await firmware.load_memory_code(MASTER // SLOTS_PER_LANE, MEMORY_CODE, 1 - 2 * chips)
    master, slave = pair_configs(1, lane.CODE_SRC_MEMORY, carrier_hz + 1.0)
    master = replace(master, code_length=EIGHTH_LENGTH, code_rate=EIGHTH_RATE)
    line = start + EIGHTH_PERIOD * -(-(top.now() + 1500 - top.lag - start) // EIGHTH_PERIOD)
    apply_index = line + top.lag
    await firmware.commit(MASTER, master, slave, True, apply_index)

    # Epochs one sample after the pair's dumps, from the first one still 1,024 samples ahead
    dump = await first_dump(top, MASTER, apply_index + EIGHTH_PERIOD, apply_index + 4 * EIGHTH_PERIOD)
    first_epoch = dump + 1 + EIGHTH_PERIOD * -(-(top.now() + EPOCH_MARGIN - dump - 1) // EIGHTH_PERIOD)
    await firmware.start_epochs(first_epoch, EIGHTH_PERIOD)
    await top.wait_until(lines + top.lag - 1_500)
    events = await firmware.pop_events()
    model, log, last, errors = await top.model_run()
    seen_tail = tail_events(events, last)
    model_tail = tail_events(model.events, last)
    if seen_tail != model_tail:
        errors.append(f"tail events (seen, model): {seen_tail} {model_tail}")

    # The case: the seed dump lies one sample before an epoch, and no slip follows it
    slips = [item["index"] for item in model.events if item["kind"] == integ.EV_SLIP and item["slot"] == SLAVE]
    seeds = [item["index"] for item in model.events if item["kind"] == integ.EV_SLIP and item["slot"] == SLAVE
             and item["detail"] == integ.CAUSE_RESEED]
    summary = [f"pair start {apply_index}, epochs from {first_epoch} every {EIGHTH_PERIOD}",
               f"slave SLIP events in the model at {slips}, seeds at {seeds}",
               f"slave state changes (sample, old, new, reason) {state_changes(model.events, SLAVE)}"]
    if not seeds:
        errors.append("the model's slave never seeds")
        assert not errors, report(errors + summary)
    seed = seeds[0]
    flagged = seed + 1
    following = [index for index in slips if index > seed]
    clean_until = following[0] if following else last
    if flagged < first_epoch or (flagged - first_epoch) % EIGHTH_PERIOD:
        errors.append(f"the seed dump {seed} is not one sample before an epoch")

    # SLIP 1 at the epoch after the seed and 0 at every later one, in the model and in the ring
    wanted = {record.index: record for record in model.records if record.slot == SLAVE
              and record.index + 256 + 64 <= last}
    found = {record.index: record for record in await meas_records(top) if record.slot == SLAVE}
    later = sorted(index for index in wanted if flagged < index <= clean_until)
    if flagged not in wanted or len(later) < 3:
        errors.append(f"the model built no slave record at {flagged} or fewer than three after it: "
                      f"{sorted(wanted)}")
    else:
        model_flags = [wanted[index].slip for index in [flagged] + later]
        if model_flags != [1] + [0] * len(later):
            errors.append(f"model slave SLIP from epoch {flagged}: {model_flags}")
        seen_flags = [(index, found[index].slip, found[index].slip_count) for index in [flagged] + later
                      if index in found]
        summary.append(f"slave records from {flagged} (epoch, SLIP, slip count): {seen_flags}")
        if [flag for _, flag, _ in seen_flags] != model_flags or len(seen_flags) != len(model_flags):
            errors.append(f"slave SLIP from epoch {flagged} (epoch, SLIP, slip count) {seen_flags}, the model's "
                          f"{model_flags}")
        if len({count for _, _, count in seen_flags}) > 1:
            errors.append(f"the slave's slip count moved with no slip after the seed: {seen_flags}")
    write_result(top.tb, "slip_flag_one_interval.txt", summary)
    assert not errors, report(errors + summary)


BLOCK_AFTER_TRACK = 7
START_LINE = 2_500
TRACK_LINES = 20_000
BLOCKED_RECOVER_LINES = 36_000


def blocked_track_thresholds():
    """The short-code words with a fast phase-lock average and two-dump loss and recovery. The master
    reaches TRACK after FREQ_DUMPS (20) dumps, while the power test still waits 2**DEV_SHIFT (32)
    dumps after the restart, and the tight frequency test keeps the pull-in after a handoff sound."""
    words = short_code_thresholds(10 ** (CN0 / 10) * PERIOD / acq_top.SAMPLE_RATE)
    return replace(words, pli_lock=13107, pli_drop=4096, pli_shift=1, bit_periods=4, bit_edges=3,
                   recover_dumps=2, loss_dumps=2, lock_dumps=3)


def model_track_line(words, chips, master, slave, start_line, thresholds, limit):
    """Line of the dump at which the chain model takes the master into TRACK, run on the stream alone with
    the sample index equal to the line."""
    model = chain.ChainModel(SLOTS_PER_LANE, FRAME_CYCLES)
    pull_in, track = acq_top.pair_coefficients()
    model.set_coef(0, pull_in)
    model.set_coef(1, track)
    model.set_thresholds(thresholds.words())
    for address, word in memory_code_words(MEMORY_CODE, 1 - 2 * chips).items():
        model.write_code(MASTER // SLOTS_PER_LANE, address, word)
    model.commit(FRAME_CYCLES * (start_line - 1_000), MASTER, True, True, start_line, master, slave)
    seen = 0
    for line in range(limit):
        model.frame(line, FRAME_CYCLES * line, word_streams(int(words[line])))
        if len(model.events) != seen:
            seen = len(model.events)
            tracked = [index for index, _, new, _ in model.state_changes(MASTER) if new == integ.CH_TRACK]
            if tracked:
                return tracked[0]
    return None


@cocotb.test()
async def recovery_master_blocked_at_track(dut):
    """Antenna 0 loses the satellite within one period of the master reaching TRACK, for seven periods, while
    antenna 1 keeps it: the master leaves TRACK and goes LOST before the signal returns, none of its records
    in the blockage is valid, and it is reacquired with no register write."""
    lines = START_LINE + TRACK_LINES + BLOCK_AFTER_TRACK * PERIOD + BLOCKED_RECOVER_LINES
    top = AcqTop(dut, BENCH, lines + 10_000, "recovery_master_blocked_at_track")
    rng = top.rng
    chips = memory_chips(rng)
    sat = Satellite(chips, 1, start=int(rng.integers(0, PERIOD)), doppler_hz=1.0, amplitude=amplitude_for(CN0))
    periods = lines // PERIOD + 2
    sat.secondary = np.repeat(rng.integers(0, 2, periods // 4 + 1), 4)[:periods]
    noise_seed = int(rng.integers(0, 1 << 32))
    thresholds = blocked_track_thresholds()
    settings = acq_top.reacq_settings(bins=3, threshold=LONG_THRESHOLD, ratio=RATIO, coherent=16, noncoherent=1)
    master, slave = pair_configs(1, lane.CODE_SRC_MEMORY, IF_HZ[1])
    master = replace(master, carr_freq=hz_word(sat.carrier_hz + 1.0))
    start_line = sat.start + PERIOD * -(-(START_LINE - sat.start) // PERIOD)

    # The blockage starts at the code epoch after the master's TRACK dump in a model run of the clear stream
    clear = make_streams(lines, [sat], np.random.default_rng(noise_seed))
    track_line = model_track_line(clear, chips, master, slave, start_line, thresholds,
                                  start_line + TRACK_LINES)
    assert track_line is not None, "the master does not reach TRACK in a model run of the clear stream"
    shade_from = track_line + 1
    shade_to = shade_from + BLOCK_AFTER_TRACK * PERIOD
    sat.shades = [(0, shade_from, shade_to)]
    words = make_streams(lines, [sat], np.random.default_rng(noise_seed))
    await top.start(words, thresholds=thresholds, reacq=settings, reacq_delay=REACQ_DELAY)
    firmware = top.tb.firmware
    await firmware.load_memory_code(MASTER // SLOTS_PER_LANE, MEMORY_CODE, 1 - 2 * chips)
    apply_index = start_line + top.lag
    assert apply_index > top.now() + 256, f"the start at {apply_index} is too close to sample {top.now()}"
    await firmware.commit(MASTER, master, slave, True, apply_index)
    await top.wait_until(lines + top.lag - 2_000)
    after = (await status_state(firmware, MASTER), await status_state(firmware, SLAVE))
    found = await top.acq_records()
    events = await firmware.pop_events(limit=256)
    model, log, last, errors = await top.model_run()
    job_errors, restarts, wanted_events = acq_top.check_jobs(top, found, model, {MASTER: (master, chips)},
                                                             settings, [])
    errors += job_errors
    if top.restarts_seen != restarts:
        errors.append(f"handoff restarts taken by u_corr {top.restarts_seen}, the model's {restarts}")
    if acq_events(events) != [tuple(item) for item in wanted_events]:
        errors.append(f"acquisition events {acq_events(events)}, the model's {wanted_events}")
    seen_tail = tail_events(events, last)
    model_tail = tail_events(model.events, last)
    if seen_tail != model_tail:
        errors.append(f"tail events (seen, model): {seen_tail} {model_tail}")
    if after != ((integ.CH_TRACK, 1), (integ.SL_TRACK, 1)):
        errors.append(f"at the end (state, valid) master {after[0]}, slave {after[1]}")

    # TRACK where the model run of the clear stream put it, then out of TRACK for good until LOST
    blocked_from, blocked_to = shade_from + top.lag, shade_to + top.lag
    master_changes = state_changes(events, MASTER)
    tracked = [change for change in master_changes if change[2] == integ.CH_TRACK]
    summary = [f"antenna 0 blocked from sample {blocked_from} to {blocked_to}",
               f"master state changes (sample, old, new, reason) {master_changes}",
               f"slave state changes {state_changes(events, SLAVE)}"]
    if not tracked or tracked[0][0] != track_line + top.lag:
        errors.append(f"the master reached TRACK at {tracked[0][0] if tracked else None}, the model run of the "
                      f"clear stream at {track_line + top.lag}")
    inside = [change for change in master_changes if blocked_from <= change[0] < blocked_to]
    lost = [change for change in inside if change[2] == integ.CH_LOST]
    if not lost or any(change[2] == integ.CH_TRACK for change in inside):
        errors.append("the master did not go from TRACK to LOST without returning to TRACK in the blockage")
    elif lost[0][1] != integ.CH_DEGRADED or lost[0][3] != integ.REASON_LOSS:
        errors.append(f"the master went LOST from state {lost[0][1]} with reason {lost[0][3]}")
    handed = [record for record in found if record.reacq and record.handoff]
    wanted = [(integ.EV_STATE, MASTER, integ.CH_LOST | integ.CH_DEGRADED << 4 | integ.REASON_LOSS << 8)]
    if handed:
        wanted += reacquired_pair_events(handed[0].job_number)
    else:
        errors.append(f"no reacquisition job handed off: {found}")
    if not ordered(events, wanted):
        errors.append(f"events out of the specified order; wanted in order {wanted}")

    # No valid master record from the dump at which the model takes the master out of TRACK to the end of
    # the blockage. The averaged phase-lock test may keep it in TRACK for a blocked dump or two.
    left = [index for index, old, _, _ in model.state_changes(MASTER)
            if old == integ.CH_TRACK and blocked_from <= index < blocked_to]
    master_records = [record for record in await meas_records(top) if record.slot == MASTER]
    blocked = [record for record in master_records if left and left[0] <= record.index < blocked_to]
    inside_records = [(record.index, record.state, record.valid) for record in master_records
                      if blocked_from <= record.index < blocked_to]
    summary.append(f"master records in the blockage (epoch, state, valid) {inside_records}")
    if not left:
        errors.append("the model's master does not leave TRACK in the blockage")
    elif not blocked or any(record.valid for record in blocked):
        errors.append(f"master records from its model exit from TRACK at {left[0]} to the end of the blockage "
                      f"are missing or valid")
    write_result(top.tb, "recovery_master_blocked_at_track.txt", summary)
    assert not errors, report(errors + summary)


FADE_AFTER_TRACK = 2
FADE_PERIODS = 6
FADE_LOSS_DUMPS = 14
FADE_RECOVER_LINES = 12_000


@cocotb.test()
async def recovery_master_fade(dut):
    """Antenna 0 fades for six periods from two dumps after the master reaches TRACK, while the power test
    still waits: the master leaves TRACK on its PLI drop, none of its records in DEGRADED is valid, and it
    returns to TRACK once its PLI average is back, without going LOST or asking for reacquisition."""
    lines = START_LINE + TRACK_LINES + (FADE_AFTER_TRACK + FADE_PERIODS) * PERIOD + FADE_RECOVER_LINES
    top = AcqTop(dut, BENCH, lines + 10_000, "recovery_master_fade")
    rng = top.rng
    chips = memory_chips(rng)
    sat = Satellite(chips, 1, start=int(rng.integers(0, PERIOD)), doppler_hz=1.0, amplitude=amplitude_for(CN0))
    periods = lines // PERIOD + 2
    sat.secondary = np.repeat(rng.integers(0, 2, periods // 4 + 1), 4)[:periods]
    noise_seed = int(rng.integers(0, 1 << 32))
    thresholds = replace(blocked_track_thresholds(), loss_dumps=FADE_LOSS_DUMPS)
    master, slave = pair_configs(1, lane.CODE_SRC_MEMORY, IF_HZ[1])
    master = replace(master, carr_freq=hz_word(sat.carrier_hz + 1.0))
    start_line = sat.start + PERIOD * -(-(START_LINE - sat.start) // PERIOD)

    # The fade starts at a code epoch after the master's TRACK dump in a model run of the clear stream
    clear = make_streams(lines, [sat], np.random.default_rng(noise_seed))
    track_line = model_track_line(clear, chips, master, slave, start_line, thresholds,
                                  start_line + TRACK_LINES)
    assert track_line is not None, "the master does not reach TRACK in a model run of the clear stream"
    fade_from = track_line + 1 + FADE_AFTER_TRACK * PERIOD
    fade_to = fade_from + FADE_PERIODS * PERIOD
    sat.shades = [(0, fade_from, fade_to)]
    words = make_streams(lines, [sat], np.random.default_rng(noise_seed))
    await top.start(words, thresholds=thresholds)
    firmware = top.tb.firmware
    await firmware.load_memory_code(MASTER // SLOTS_PER_LANE, MEMORY_CODE, 1 - 2 * chips)
    apply_index = start_line + top.lag
    assert apply_index > top.now() + 256, f"the start at {apply_index} is too close to sample {top.now()}"
    await firmware.commit(MASTER, master, slave, True, apply_index)
    await top.wait_until(lines + top.lag - 2_000)
    after = (await status_state(firmware, MASTER), await status_state(firmware, SLAVE))
    found = await top.acq_records()
    events = await firmware.pop_events(limit=256)
    model, log, last, errors = await top.model_run()
    if found or acq_events(events):
        errors.append(f"acquisition records {found} and events {acq_events(events)}, none expected")
    seen_tail = tail_events(events, last)
    model_tail = tail_events(model.events, last)
    if seen_tail != model_tail:
        errors.append(f"tail events (seen, model): {seen_tail} {model_tail}")
    if after != ((integ.CH_TRACK, 1), (integ.SL_TRACK, 1)):
        errors.append(f"at the end (state, valid) master {after[0]}, slave {after[1]}")

    # TRACK where the clear run put it, out on the PLI drop inside the fade, back to TRACK after it
    faded_from, faded_to = fade_from + top.lag, fade_to + top.lag
    master_changes = state_changes(events, MASTER)
    slave_changes = state_changes(events, SLAVE)
    summary = [f"antenna 0 faded from sample {faded_from} to {faded_to}",
               f"master state changes (sample, old, new, reason) {master_changes}",
               f"slave state changes {slave_changes}"]
    tracked = [change for change in master_changes if change[2] == integ.CH_TRACK]
    if not tracked or tracked[0][0] != track_line + top.lag:
        errors.append(f"the master reached TRACK at {tracked[0][0] if tracked else None}, the model run of the "
                      f"clear stream at {track_line + top.lag}")
    later = [change for change in master_changes if change[0] > track_line + top.lag]
    wanted = [(integ.CH_TRACK, integ.CH_DEGRADED, integ.REASON_LOSS),
              (integ.CH_DEGRADED, integ.CH_TRACK, integ.REASON_LOCK)]
    if [change[1:] for change in later] != wanted:
        errors.append(f"master changes after TRACK {later}, wanted (old, new, reason) {wanted}")
    elif not faded_from <= later[0][0] < faded_to + PERIOD or later[1][0] < faded_to:
        errors.append(f"the master left TRACK at {later[0][0]} and returned at {later[1][0]}, the fade is from "
                      f"{faded_from} to {faded_to}")
    returned = [change for change in slave_changes if later and change[0] > later[0][0]
                and change[2] == integ.SL_TRACK]
    if not returned:
        errors.append("the slave did not return to TRACK after the fade")

    # Every master record from its exit from TRACK to its return reads DEGRADED and invalid
    master_records = [record for record in await meas_records(top) if record.slot == MASTER]
    if len(later) == 2:
        degraded = [record for record in master_records if later[0][0] <= record.index < later[1][0]]
        summary.append(f"master records in DEGRADED (epoch, state, valid) "
                       f"{[(record.index, record.state, record.valid) for record in degraded]}")
        if not degraded or any(record.valid or record.state != integ.CH_DEGRADED for record in degraded):
            errors.append("master records from its exit from TRACK to its return are missing, valid or not "
                          "DEGRADED")
    if any(record.valid for record in master_records if record.state == integ.CH_DEGRADED):
        errors.append("a master record in DEGRADED is valid")
    write_result(top.tb, "recovery_master_fade.txt", summary)
    assert not errors, report(errors + summary)

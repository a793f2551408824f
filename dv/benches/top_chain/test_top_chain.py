"""One master-slave pair from the fe port to the measurement ring, checked against the chain model."""

import random
from dataclasses import dataclass, replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from bk_model import chain, integ, lane, records, regs
from chain_env import (INDEX_MASK, MEMORY_CODE, REPO, SAMPLE_RATE, SHORT_PERIOD, ChainBench, Firmware, Scenario,
                       build_model, check_frames, compare_dumps, compare_records, compare_updates, cycle_watchdog,
                       latency_test, memory_code_words, model_frames, pair_setup, record_invariants, reg, report,
                       run_model, word_streams)

SLOTS_PER_LANE = 4
FRAME_CYCLES = 16
BENCH = "top_chain"
SCENARIOS = REPO / "build" / BENCH / "scenarios"
CN0 = 65.0
RING_BASE = 0x10_0000
EPOCH_PERIOD = 1024
MASTER = 2
SLAVE = 3
RELATIVE_RMS_LIMIT = 0.02
RELOCK_MARGIN = 20


@dataclass
class PairRun:
    scenario: Scenario
    setup: object
    lag: int
    live: int
    first_epoch: int
    ring_size: int


async def start_bench(dut, samples, what):
    cocotb.start_soon(cycle_watchdog(samples * FRAME_CYCLES, what))
    tb = ChainBench(dut, BENCH, SLOTS_PER_LANE, FRAME_CYCLES)
    await tb.start()
    return tb


def scenario_for(name, seconds, **options):
    return Scenario.make(SCENARIOS / f"{name}_{cocotb.RANDOM_SEED}", short=True, cn0=CN0, seconds=seconds,
                         seed=cocotb.RANDOM_SEED, **options)


async def start_pair(tb, scenario, ring_size, lead=1500, epoch_lead=1500, start_sample=None):
    """Firmware bring-up: code, loops, thresholds, ring 0, the pair's start and the epochs.

    With start_sample the pair starts at the code epoch that pair_setup picks from that sample of
    the scenario, rather than from the bench's own sample index, so a model run can predict it.
    """
    firmware = tb.firmware
    tb.link_stream(scenario.folder / "fe.hex")
    await firmware.load_memory_code(0, 3, scenario.chips(1))
    await firmware.write("INGRESS_CTRL", 0)
    await firmware.write("CONTROL", reg("CONTROL_ENABLE"))
    await firmware.setup_ring(records.RING_MEAS, RING_BASE, ring_size)
    await tb.play()
    lag, live = await tb.find_lag(scenario.words)

    now = int(tb.dut.frame_index.value)
    not_before = now + lead if start_sample is None else start_sample + lag
    setup = pair_setup(scenario, not_before, lag, CN0)
    await firmware.load_coefficients(0, setup.pull_in)
    await firmware.load_coefficients(1, setup.track)
    await firmware.load_thresholds(setup.thresholds)
    now = int(tb.dut.frame_index.value)
    assert setup.apply_index > now + 256, f"the start at {setup.apply_index} is too close to sample {now}"
    await firmware.commit(MASTER, setup.master, setup.slave, True, setup.apply_index)
    first_epoch = setup.apply_index + epoch_lead
    await firmware.start_epochs(first_epoch, EPOCH_PERIOD)
    return PairRun(scenario, setup, lag, live, first_epoch, ring_size)


async def ring_records(tb, ring, base):
    count = await tb.firmware.read("RING_WRITE_INDEX", ring)
    return [tb.read_raw_record(base, index) for index in range(count)]


async def health(tb):
    """Counters that must stay 0 in every test here, by register."""
    errors = []
    for name in ("LATE_UPDATE_COUNT", "DUMP_OVERRUN_COUNT", "EPOCH_SKIP_COUNT", "UNDERFLOW_COUNT",
                 "OVERFLOW_COUNT"):
        value = await tb.firmware.read(name)
        if value:
            errors.append(f"{name} is {value}")
    return errors


async def model_check(tb, run, skip_lines=0):
    """Runs the chain model on what the bench did and compares dumps, updates and the model's records."""
    log = await tb.read_log(skip_lines)
    first, last = min(log.frames), max(log.frames)
    frames = list(model_frames(run.scenario.words, run.lag, run.live, first, last))
    mismatch = check_frames(log, frames)
    assert mismatch is None, f"u_corr took frames that are not the stream file's: {mismatch}"
    model = build_model(tb, log, tb.firmware)
    run_model(tb, model, log, frames)
    errors = compare_dumps(log, model, last - 2)
    errors += compare_updates(log, model, last - 64 + 256)
    if len(model.jobs_of(MASTER)) < 4:
        errors.append(f"the pair made only {len(model.jobs_of(MASTER))} dumps in the model, too few for the test")
    return model, log, last, errors


def model_track_entry(scenario, start_sample, samples, epoch_lead):
    """Sample of the scenario at which the chain model puts the slave in TRACK, or None.

    The model runs alone on the scenario with the pair started as start_pair starts it, at 16
    cycles a frame and with the commit taken before the first frame.
    """
    setup = pair_setup(scenario, start_sample, 0, CN0)
    model = chain.ChainModel(SLOTS_PER_LANE, FRAME_CYCLES)
    for address, word in memory_code_words(MEMORY_CODE, scenario.chips(1)).items():
        model.write_code(0, address, word)
    model.set_coef(0, setup.pull_in)
    model.set_coef(1, setup.track)
    model.set_thresholds(setup.thresholds)
    model.commit(0, MASTER, 1, 1, setup.apply_index, setup.master, setup.slave)
    model.plan_epochs(setup.apply_index + epoch_lead, EPOCH_PERIOD)

    changes_seen = 0
    for index in range(samples):
        model.frame(index, (index + 1) * FRAME_CYCLES, word_streams(int(scenario.words[index])))
        changes = model.state_changes(SLAVE)
        if len(changes) > changes_seen:
            changes_seen = len(changes)
            if changes[-1][2] == integ.SL_TRACK:
                return changes[-1][0]
    return None


# Tests

@cocotb.test()
async def pair_track(dut):
    """Slot 2 master and slot 3 slave on band 1 through bring-up, lock and 100 epochs of records."""
    samples = 150_000
    tb = await start_bench(dut, samples + 30_000, "pair_track")
    scenario = scenario_for("pair_track", "0.009")
    run = await start_pair(tb, scenario, ring_size=512)
    await tb.wait_until(run.setup.apply_index + samples)

    found = await ring_records(tb, records.RING_MEAS, RING_BASE)
    errors = await health(tb)
    model, log, last, model_errors = await model_check(tb, run)
    errors += model_errors
    errors += compare_records(found, model.records, last)
    decoded = [records.MeasRecord.from_words(words) for words in found]
    invariant_errors, groups = record_invariants(decoded, 2, EPOCH_PERIOD)
    errors += invariant_errors

    # Relative phase against truth over the records where the slave is valid
    valid = [record for record in decoded if record.role == lane.ROLE_SLAVE and record.valid]
    if len(valid) < 50:
        errors.append(f"only {len(valid)} valid slave records in the ring; the model's slave states "
                      f"(sample, old, new, reason) {model.state_changes(SLAVE)}")
    else:
        indices = np.array([record.index for record in valid])
        relative = np.array([record.rel_phase for record in valid], dtype=float) / 2 ** 32
        truth = scenario.relative_phase(indices - run.lag, 1)
        error = relative - truth
        error -= np.round(np.mean(error))
        rms = float(np.sqrt(np.mean(error ** 2)))
        tb.write_result("pair_track.txt",
                        f"valid slave records {len(valid)}\nrelative phase error RMS {rms:.4f} cycle, "
                        f"largest {np.max(np.abs(error)):.4f} cycle, limit {RELATIVE_RMS_LIMIT} cycle RMS\n")
        if rms > RELATIVE_RMS_LIMIT:
            errors.append(f"relative phase error {rms:.4f} cycle RMS over {len(valid)} records, limit "
                          f"{RELATIVE_RMS_LIMIT}")
    assert not errors, report(errors)


@cocotb.test()
async def update_latency(dut):
    """All 16 slots dump on one sample; every update reaches bk_corr before its apply sample."""
    await latency_test(dut, BENCH, SLOTS_PER_LANE, FRAME_CYCLES, cocotb.RANDOM_SEED)


@cocotb.test()
async def dma_backpressure(dut):
    """Records through random pauses on AW, W and B, with the address and attributes of every burst."""
    tb = await start_bench(dut, 40_000, "dma_backpressure")
    scenario = scenario_for("dma_backpressure", "0.004")
    rng = random.Random(cocotb.RANDOM_SEED)

    def pauses():
        while True:
            yield rng.random() < 0.6

    tb.ram.aw_channel.set_pause_generator(pauses())
    tb.ram.w_channel.set_pause_generator(pauses())
    tb.ram.b_channel.set_pause_generator(pauses())
    await tb.firmware.write("DMA_CTRL", 0x5 | 0x2 << 4)
    run = await start_pair(tb, scenario, ring_size=64)
    epochs = 10
    await tb.wait_until(run.first_epoch + epochs * EPOCH_PERIOD + 600)

    found = await ring_records(tb, records.RING_MEAS, RING_BASE)
    errors = await health(tb)
    model, log, last, model_errors = await model_check(tb, run)
    errors += model_errors + compare_records(found, model.records, last)
    errors += record_invariants([records.MeasRecord.from_words(words) for words in found], 2, EPOCH_PERIOD)[0]
    if len(found) != 2 * (epochs + 1):
        errors.append(f"{len(found)} records written, {2 * (epochs + 1)} epochs' worth expected")
    for number, burst in enumerate(tb.ram.bursts):
        want = {"awid": 0, "awaddr": RING_BASE + 64 * number, "awlen": 7, "awsize": 3, "awburst": 1,
                "awlock": 0, "awcache": 0x5, "awprot": 0x2}
        if burst != want:
            errors.append(f"burst {number}: {burst}, expected {want}")
    drops = await tb.firmware.read("RING_DROP_COUNT", records.RING_MEAS)
    status = await tb.firmware.read("IRQ_STATUS")
    if drops:
        errors.append(f"RING_DROP_COUNT {drops} with a free ring")
    if not status & reg("IRQ_MEAS_RECORD"):
        errors.append(f"IRQ_STATUS 0x{status:x} lacks MEAS_RECORD")
    assert not errors, report(errors)


@cocotb.test()
async def dma_error(dut):
    """SLVERR on one record stops ring 0 and holds the error interrupt until software clears it."""
    tb = await start_bench(dut, 30_000, "dma_error")
    scenario = scenario_for("dma_error", "0.004")
    firmware = tb.firmware
    await firmware.write("IRQ_ENABLE", reg("IRQ_MEAS_RING_ERR"))
    tb.ram.fail_record(RING_BASE + 64 * 3)
    run = await start_pair(tb, scenario, ring_size=64)
    errors = []

    # Epoch 1's slave record fails; epochs 2 and 3 find the ring stopped

    def epoch(k):
        return run.first_epoch + k * EPOCH_PERIOD

    await tb.wait_until(epoch(1) + 600)
    status = await firmware.read("RING_STATUS", records.RING_MEAS)
    index = await firmware.read("RING_WRITE_INDEX", records.RING_MEAS)
    if not status & reg("RING_STATUS_ERROR") or index != 3 or dut.irq.value != 1:
        errors.append(f"after the error response: RING_STATUS 0x{status:x}, write index {index}, irq {dut.irq.value}")
    await tb.wait_until(epoch(3) + 600)
    if dut.irq.value != 1:
        errors.append("irq fell while ERROR was still set")
    await firmware.write("RING_STATUS", reg("RING_STATUS_ERROR"), records.RING_MEAS)
    for _ in range(3):
        await RisingEdge(dut.clk)
    if dut.irq.value != 0:
        errors.append("irq still high after ERROR was cleared")
    await tb.wait_until(epoch(6) + 600)

    drops = await firmware.read("RING_DROP_COUNT", records.RING_MEAS)
    irq_status = await firmware.read("IRQ_STATUS")
    found = await ring_records(tb, records.RING_MEAS, RING_BASE)
    errors += await health(tb)
    model, log, last, model_errors = await model_check(tb, run)
    errors += model_errors

    # Ring model: records 0 to 2 land, record 3 fails, epochs 2 and 3 are dropped, then the ring resumes at 3
    expected = model.records[:3] + model.records[8:]
    errors += compare_records(found, expected, last)
    if len(found) != 3 + 6:
        errors.append(f"write index {len(found)}, expected 9")
    if drops != 5:
        errors.append(f"RING_DROP_COUNT {drops}, expected 5 (the failed record and epochs 2 and 3)")
    if not irq_status & reg("IRQ_RING_DROP"):
        errors.append(f"IRQ_STATUS 0x{irq_status:x} lacks RING_DROP")
    drop_events = [item for item in await firmware.pop_events() if item["kind"] == integ.EV_RING_DROP]
    if not drop_events or drop_events[0]["detail"] != records.RING_MEAS:
        errors.append(f"RING_DROP events {drop_events}")
    assert not errors, report(errors)


@cocotb.test()
async def dma_full_ring(dut):
    """A ring of 4 that software does not read keeps 3 records and drops and counts the rest."""
    tb = await start_bench(dut, 30_000, "dma_full_ring")
    scenario = scenario_for("dma_full_ring", "0.004")
    firmware = tb.firmware
    run = await start_pair(tb, scenario, ring_size=4)

    def epoch(k):
        return run.first_epoch + k * EPOCH_PERIOD

    errors = []

    await tb.wait_until(epoch(3) + 600)
    first = [tb.read_raw_record(RING_BASE, index) for index in range(4)]
    index = await firmware.read("RING_WRITE_INDEX", records.RING_MEAS)
    status = await firmware.read("RING_STATUS", records.RING_MEAS)
    drops = await firmware.read("RING_DROP_COUNT", records.RING_MEAS)
    irq_status = await firmware.read("IRQ_STATUS")
    if index != 3 or not status & reg("RING_STATUS_FULL") or drops != 5:
        errors.append(f"full ring: write index {index}, RING_STATUS 0x{status:x}, drops {drops}; "
                      "expected 3, FULL and 5")
    if not irq_status & reg("IRQ_RING_DROP"):
        errors.append(f"IRQ_STATUS 0x{irq_status:x} lacks RING_DROP")

    # Software reads all three; epochs 4 and 5 fill slots 3, 0 and 1 and drop the last record
    await firmware.write("RING_READ_INDEX", 3, records.RING_MEAS)
    await tb.wait_until(epoch(5) + 600)
    second = [tb.read_raw_record(RING_BASE, index) for index in range(4)]
    index = await firmware.read("RING_WRITE_INDEX", records.RING_MEAS)
    drops = await firmware.read("RING_DROP_COUNT", records.RING_MEAS)

    errors += await health(tb)
    model, log, last, model_errors = await model_check(tb, run)
    errors += model_errors
    ring = records.Ring(base=RING_BASE, size=4)
    ring.enable()
    by_epoch = [[record for record in model.records if record.index == epoch(k)] for k in range(6)]
    for k in range(4):
        for record in by_epoch[k]:
            ring.offer(record)
    ring.consume(3)
    for k in range(4, 6):
        for record in by_epoch[k]:
            ring.offer(record)
    expected_first = {at: record for at, record in ring.written[:3]}
    expected_second = dict(expected_first)
    expected_second.update({at: record for at, record in ring.written[3:]})
    for at, record in expected_first.items():
        errors += [f"first pass {line}" for line in compare_records([first[at]], [record], 0)]
    for at, record in expected_second.items():
        errors += [f"second pass {line}" for line in compare_records([second[at]], [record], 0)]
    if index != ring.write_index or drops != ring.drops:
        errors.append(f"write index {index}, drops {drops}; ring model {ring.write_index} and {ring.drops}")
    assert not errors, report(errors)


@cocotb.test()
async def dma_wrap(dut):
    """24 records through a ring of 5, software reading after every epoch."""
    tb = await start_bench(dut, 40_000, "dma_wrap")
    scenario = scenario_for("dma_wrap", "0.004")
    firmware = tb.firmware
    run = await start_pair(tb, scenario, ring_size=5)

    def epoch(k):
        return run.first_epoch + k * EPOCH_PERIOD

    read = []
    read_index = 0
    for k in range(12):
        await tb.wait_until(epoch(k) + 600)
        index = await firmware.read("RING_WRITE_INDEX", records.RING_MEAS)
        while read_index != index:
            read.append(tb.read_raw_record(RING_BASE, read_index))
            read_index = (read_index + 1) % 5
        await firmware.write("RING_READ_INDEX", read_index, records.RING_MEAS)

    errors = await health(tb)
    drops = await firmware.read("RING_DROP_COUNT", records.RING_MEAS)
    model, log, last, model_errors = await model_check(tb, run)
    errors += model_errors
    expected = [record for record in model.records if record.index <= epoch(11)]
    errors += compare_records(read, expected, epoch(11) + 600)
    errors += record_invariants([records.MeasRecord.from_words(words) for words in read], 2, EPOCH_PERIOD)[0]
    if len(read) != 24 or drops:
        errors.append(f"{len(read)} records read, {drops} dropped; expected 24 and 0")
    assert not errors, report(errors)


@cocotb.test()
async def dma_reset_mid_burst(dut):
    """Core reset during a record burst, a register read in the first cycle after it, then records again."""
    tb = await start_bench(dut, 50_000, "dma_reset_mid_burst")
    scenario = scenario_for("dma_reset_mid_burst", "0.006")
    run = await start_pair(tb, scenario, ring_size=64)
    errors = []

    # Third beat of the first burst of epoch 2
    await tb.wait_until(run.first_epoch + 2 * EPOCH_PERIOD)
    bursts = len(tb.ram.bursts)
    while True:
        await RisingEdge(dut.clk)
        if len(tb.ram.bursts) > bursts or dut.m_axi_awvalid.value == 1:
            break
    beats = 0
    while beats < 3:
        await RisingEdge(dut.clk)
        if dut.m_axi_wvalid.value == 1 and dut.m_axi_wready.value == 1:
            beats += 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    reset_line = (await tb.read_log()).line_count
    for _ in range(10):
        await RisingEdge(dut.clk)
        await ReadOnly()
        held = {name: int(getattr(dut, name).value) for name in
                ("m_axi_awvalid", "m_axi_wvalid", "s_axil_awready", "s_axil_wready", "s_axil_arready",
                 "s_axil_bvalid", "s_axil_rvalid", "irq")}
        if any(held.values()):
            errors.append(f"during core reset: {held}")
            break

    # Read of ID presented together with the release of reset; ready must come at edge 4, taken at edge 5
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_axil_araddr.value = reg("ID")
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 0
    taken_at = None
    for edge in range(1, 12):
        await RisingEdge(dut.clk)
        if dut.s_axil_arready.value == 1:
            taken_at = edge
            break
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    dut.s_axil_rready.value = 1
    data = None
    for _ in range(20):
        await RisingEdge(dut.clk)
        if dut.s_axil_rvalid.value == 1:
            data = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
            break
    await FallingEdge(dut.clk)
    dut.s_axil_rready.value = 0

    # The AXI4-Lite master's R sink saw that response too; it is not one of its own reads
    tb.axil.read_if.r_channel.clear()
    if taken_at != 5 or data != (reg("ID_VALUE"), 0):
        errors.append(f"first-cycle read: taken at edge {taken_at} (expected 5), data {data}")

    # Everything starts again from reset values
    registers = {name: await tb.firmware.read(name, records.RING_MEAS) for name in
                 ("RING_WRITE_INDEX", "RING_CTRL", "RING_DROP_COUNT")}
    if any(registers.values()):
        errors.append(f"ring registers after reset {registers}")
    tb.firmware = Firmware(tb.axil)
    tb.ram.bursts.clear()
    new_base = RING_BASE + 0x8000
    firmware = tb.firmware
    await firmware.load_memory_code(0, 3, scenario.chips(1))
    await firmware.write("CONTROL", reg("CONTROL_ENABLE"))
    await firmware.setup_ring(records.RING_MEAS, new_base, 64)
    lag, live = await tb.find_lag(scenario.words, skip_lines=reset_line)
    now = int(dut.frame_index.value)
    setup = pair_setup(scenario, now + 1500, lag, CN0)
    await firmware.load_coefficients(0, setup.pull_in)
    await firmware.load_coefficients(1, setup.track)
    await firmware.load_thresholds(setup.thresholds)
    await firmware.commit(MASTER, setup.master, setup.slave, True, setup.apply_index)
    first_epoch = setup.apply_index + 1500
    await firmware.start_epochs(first_epoch, EPOCH_PERIOD)
    after = PairRun(scenario, setup, lag, live, first_epoch, 64)
    await tb.wait_until(first_epoch + 4 * EPOCH_PERIOD + 600)

    found = await ring_records(tb, records.RING_MEAS, new_base)
    errors += await health(tb)
    model, log, last, model_errors = await model_check(tb, after, skip_lines=reset_line)
    errors += model_errors + compare_records(found, model.records, last)
    errors += record_invariants([records.MeasRecord.from_words(words) for words in found], 2, EPOCH_PERIOD)[0]
    for number, burst in enumerate(tb.ram.bursts):
        if burst["awaddr"] != new_base + 64 * number:
            errors.append(f"burst {number} after reset at 0x{burst['awaddr']:x}")
    assert not errors, report(errors)


@cocotb.test()
async def restart_no_stale_update(dut):
    """A restart written one period ahead while the pair keeps dumping: no old-generation update lands."""
    tb = await start_bench(dut, 40_000, "restart_no_stale_update")
    scenario = scenario_for("restart_no_stale_update", "0.004")
    run = await start_pair(tb, scenario, ring_size=64)
    firmware = tb.firmware
    errors = []

    # Just after a dump of the master, restart the pair at the sample 100 past its next dump
    await tb.wait_until(run.setup.apply_index + 12 * SHORT_PERIOD)
    log = await tb.read_log()
    last_dump = max(dump["index"] for dump in log.dumps if dump["slot"] == MASTER)
    await tb.wait_until(last_dump + 20)
    apply_index = last_dump + SHORT_PERIOD + 100
    restarted = replace(run.setup.master, carr_freq=run.setup.master.carr_freq + 40_000)
    await firmware.commit(MASTER, restarted, run.setup.slave, True, apply_index)
    await tb.wait_until(apply_index + 8 * SHORT_PERIOD)

    errors += await health(tb)
    model, log, last, model_errors = await model_check(tb, run)
    errors += model_errors
    found = await ring_records(tb, records.RING_MEAS, RING_BASE)
    errors += compare_records(found, model.records, last)

    written = log.commits[-1]["cycle"]
    old_generation = [dump["generation"] for dump in log.dumps if dump["slot"] == MASTER
                      and dump["index"] <= last_dump][-1]
    between = [dump for dump in log.dumps if dump["slot"] == MASTER and last_dump < dump["index"] < apply_index]
    if not between or between[0]["generation"] != old_generation:
        errors.append(f"expected a dump of the old generation between the restart and its apply, got {between}")
    stale = [update for update in log.updates if update["slot"] == MASTER
             and update["generation"] == old_generation and update["cycle"] > written + 4]
    if stale:
        errors.append(f"old-generation updates taken after the restart was written at cycle {written}: {stale}")
    after = [dump for dump in log.dumps if dump["slot"] == MASTER and dump["index"] >= apply_index]
    if not after:
        errors.append("no dump after the restart applied")
    else:
        first = after[0]
        if first["generation"] == old_generation or first["carr_freq"] != restarted.carr_freq \
                or first["code_rate"] != restarted.code_rate:
            errors.append(f"first dump after the restart: generation {first['generation']}, carrier "
                          f"{first['carr_freq']}, code rate {first['code_rate']}; restart words "
                          f"{restarted.carr_freq}, {restarted.code_rate}")
        if not SHORT_PERIOD - 8 <= first["index"] - apply_index < SHORT_PERIOD + 8:
            errors.append(f"first dump after the restart at {first['index']}, not a period after {apply_index}")
    assert not errors, report(errors)


@cocotb.test()
async def slave_relock(dut):
    """50 ms blockage of antenna 1: the slave is invalid from its first blocked dump and back within 30 dumps."""
    start_sample = 3000
    epoch_lead = 1000
    latest_start = 0.007
    seconds = f"{latest_start + 0.050 + 0.003:.4f}"

    # Blockage placed after the model's TRACK entry. Both scenarios must have the same length,
    # because the generator draws the data bits, and so the geometry after them, by length.
    clear = scenario_for("slave_relock_clear", seconds)
    latest_entry = int(latest_start * SAMPLE_RATE) - RELOCK_MARGIN * SHORT_PERIOD
    track_entry = model_track_entry(clear, start_sample, latest_entry, epoch_lead)
    assert track_entry is not None, f"the model's slave is not in TRACK by sample {latest_entry} of the scenario"
    blockage_start = (track_entry + RELOCK_MARGIN * SHORT_PERIOD) / SAMPLE_RATE
    samples = int((blockage_start + 0.050 + 0.003) * SAMPLE_RATE)
    tb = await start_bench(dut, samples + 20_000, "slave_relock")
    scenario = scenario_for("slave_relock", seconds, blockage="50ms", blockage_start=f"{blockage_start * 1000:.4f}ms")
    blocked_from, blocked_to = scenario.blockage()
    if not np.array_equal(scenario.words[:blocked_from], clear.words[:blocked_from]):
        raise AssertionError("the streams before the blockage differ from those the model ran on")
    run = await start_pair(tb, scenario, ring_size=4096, lead=1000, epoch_lead=epoch_lead,
                           start_sample=start_sample)
    blocked_from, blocked_to = scenario.blockage()
    blocked_from += run.lag
    blocked_to += run.lag
    await tb.wait_until(blocked_to + 40 * SHORT_PERIOD)

    errors = await health(tb)
    events = await tb.firmware.pop_events()
    found = await ring_records(tb, records.RING_MEAS, RING_BASE)
    model, log, last, model_errors = await model_check(tb, run)
    errors += model_errors + compare_records(found, model.records, last)

    # Events of the chain tail against the model's
    tail_kinds = (integ.EV_SLIP, integ.EV_STATE)
    seen_events = [(item["kind"], item["slot"], item["detail"], item["index"]) for item in events
                   if item["kind"] in tail_kinds and item["index"] <= last - 64]
    model_events = [(item["kind"], item["slot"], item["detail"], item["index"]) for item in model.events
                    if item["kind"] in tail_kinds and item["index"] <= last - 64]
    if seen_events != model_events:
        errors.append(f"tail events (seen, model): {seen_events} {model_events}")

    # Dumps of the pair relative to the blockage
    dumps = sorted(dump["index"] for dump in log.dumps if dump["slot"] == MASTER)
    first_blocked = next(index for index in dumps if index - SHORT_PERIOD + 1 >= blocked_from)
    first_clear = next(index for index in dumps if index - SHORT_PERIOD + 1 >= blocked_to)
    changes = [(index, old, new, reason) for kind, slot, detail, index in seen_events
               if kind == integ.EV_STATE and slot == SLAVE
               for old, new, reason in [((detail >> 4) & 7, detail & 7, (detail >> 8) & 15)]]
    before = [change for change in changes if change[0] < blocked_from]
    tracking = before and before[-1][2] == integ.SL_TRACK
    invalid = [change for change in changes if blocked_from <= change[0] and change[2] != integ.SL_TRACK]
    relocked = [change for change in changes if change[0] >= first_clear and change[2] == integ.SL_TRACK]
    summary = [f"model's slave in TRACK at sample {track_entry + run.lag}",
               f"blockage from sample {blocked_from} to {blocked_to}",
               f"first fully blocked dump {first_blocked}, first clear dump {first_clear}",
               f"slave state changes (sample, old, new, reason): {changes}"]
    if not tracking:
        errors.append("the slave was not in TRACK when the blockage began")
    if not invalid or invalid[0][0] > first_blocked:
        errors.append(f"the slave did not leave TRACK by its first fully blocked dump {first_blocked}")
    if not relocked:
        errors.append("the slave did not return to TRACK after the blockage")
    else:
        dumps_taken = (relocked[0][0] - first_clear) // SHORT_PERIOD + 1
        summary.append(f"back in TRACK at sample {relocked[0][0]}, the {dumps_taken}th clear dump")
        if dumps_taken > 30:
            errors.append(f"the slave took {dumps_taken} dumps to re-lock, limit 30")

    # The same seen in the records
    slave_records = [records.MeasRecord.from_words(words) for words in found]
    slave_records = [record for record in slave_records if record.slot == SLAVE]
    after_block = [record for record in slave_records if record.index >= first_blocked]
    if not after_block or after_block[0].valid:
        errors.append("the first record after the first blocked dump shows the slave valid")
    back = [record for record in slave_records if record.index >= first_clear and record.valid]
    if back:
        lock_start = (back[0].index - back[0].lock_time) & INDEX_MASK
        summary.append(f"first valid record after the blockage: epoch {back[0].index}, lock start {lock_start}")
        if relocked and lock_start != relocked[0][0]:
            errors.append(f"record lock start {lock_start}, TRACK event at {relocked[0][0]}")
    else:
        errors.append("no valid slave record after the blockage")
    tb.write_result("slave_relock.txt", "\n".join(summary) + "\n")
    assert not errors, report(errors + summary)


# Registers that refuse a written value by their own rule

OKAY = 0
SLVERR = 2


async def write_word(tb, address, value):
    response = await tb.axil.write(address, (value & 0xFFFF_FFFF).to_bytes(4, "little"))
    return int(response.resp)


async def read_word(tb, address):
    response = await tb.axil.read(address, 4)
    return int.from_bytes(response.data, "little"), int(response.resp)


@cocotb.test()
async def range_checked_writes(dut):
    """Every register that range-checks its written field: a word with reserved bits set around a legal field is
    taken with OKAY and reads back the field, and an illegal field, with or without reserved bits, gets SLVERR
    and leaves the register as it was. Responses and values from the model's write rules."""
    tb = await start_bench(dut, 20_000, "range_checked_writes")
    errors = []
    lines = []

    async def attempt(name, address, value, outcome, held, readable=True):
        """One write and its read-back; returns the value the register holds afterwards."""
        response = await write_word(tb, address, value)
        want_response = OKAY if outcome.accepted else SLVERR
        want = outcome.stored if outcome.accepted else held
        seen, read_response = await read_word(tb, address)
        shown = want if readable else 0
        lines.append(f"{name} <- 0x{value:08x}: response {response}, reads 0x{seen:08x}; model {want_response}, "
                     f"0x{shown:08x}")
        if response != want_response or read_response != OKAY or seen != shown:
            errors.append(lines[-1])
        return want

    # Read indices of disabled rings of 100 records
    ring_size = 100
    ring_values = (0x8A1D_0005, 0x0000_0063, 0x0000_0064, 0xFFFF_0064, 0x8A1D_FFFF, 0xFFFF_0000)
    for ring in range(3):
        await tb.firmware.write("RING_CTRL", 0, ring)
        if await write_word(tb, reg("RING_SIZE", ring), ring_size) != OKAY:
            errors.append(f"ring {ring}: RING_SIZE {ring_size} refused")
        held = 0
        for value in ring_values:
            held = await attempt(f"ring {ring} RING_READ_INDEX", reg("RING_READ_INDEX", ring), value,
                                 regs.ring_read_index_write(value, ring_size), held)

    # Slot status index at the test build's slot count
    held = 0
    for value in (0xFFFF_FF83, 0x0000_0010, 0xFFFF_FF90, 0x8000_000F, 0x0000_007F, 0xFFFF_FF80):
        held = await attempt("SLOT_STATUS_INDEX", reg("SLOT_STATUS_INDEX"), value,
                             regs.slot_status_index_write(value, tb.slots), held)

    # Epoch period, whose field is the whole word
    held, _ = await read_word(tb, reg("EPOCH_PERIOD"))
    for value in (0x8000_0400, regs.EPOCH_PERIOD_MIN - 1, 0xFFFF_FFFF, 0, regs.EPOCH_PERIOD_MIN):
        held = await attempt("EPOCH_PERIOD", reg("EPOCH_PERIOD"), value, regs.epoch_period_write(value), held)

    # Commits of the reset staging words (OFF), with bit 7 and bits 31:10 set
    reserved = 0xFFFF_FC80
    accepted = refused = 0
    for slot, pair in ((15, 0), (tb.slots, 0), (5, 1), (14, 1), (0, 0), (tb.slots - 1, 1)):
        value = reserved | slot | (reg("COMMIT_PAIR") if pair else 0)
        outcome = regs.commit_write(value, tb.slots, lane.ROLE_OFF, lane.ROLE_OFF)
        await attempt(f"COMMIT slot {slot} pair {pair}", reg("COMMIT"), value, outcome, 0, readable=False)
        accepted += outcome.accepted
        refused += not outcome.accepted
        if not outcome.accepted:
            status, _ = await read_word(tb, reg("COMMIT_STATUS"))
            reason = (status & reg("COMMIT_REASON_MASK")) >> reg("COMMIT_REASON_SHIFT")
            if reason != outcome.reason or not status & reg("COMMIT_STATUS_ERROR"):
                errors.append(f"COMMIT slot {slot} pair {pair}: COMMIT_STATUS 0x{status:08x}, model reason "
                              f"{outcome.reason}")
    counts = (await tb.firmware.read("COMMIT_COUNT"), await tb.firmware.read("COMMIT_REJECT_COUNT"))
    lines.append(f"COMMIT_COUNT and COMMIT_REJECT_COUNT {counts}, model {(accepted, refused)}")
    if counts != (accepted, refused):
        errors.append(lines[-1])
    tb.write_result("range_checked_writes.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors)

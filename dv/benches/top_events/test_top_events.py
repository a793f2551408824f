"""Top-level tests of events, interrupts, commits at a dump, parity errors and resets."""

import cocotb
from cocotb.triggers import RisingEdge

from bk_model import integ, lane, records
from chain_env import config_words, reg, report
from events_env import (CODE_PERIOD, GOLD_ENTRY, SLOTS, SLOTS_PER_LANE, build_parity_model, check_frames,
                        gold_config, model_errors, run_frames, start_bench)

MEAS_BASE = 0x10_0000
NAV_BASE = 0x20_0000
ACQ_BASE = 0x30_0000
EPOCH_PERIOD = 1024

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
                    f"commit latency {latency} cycles\n" + "\n".join(lines) + "\n")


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


# Interrupts

async def irq_check(tb, bit, name, errors, clear_through=None):
    """A raised status bit: masked it keeps irq low, enabled it drives irq, and its own clear drops it.

    clear_through is (register, value, *args) for a level bit that is cleared at its source.
    """
    dut = tb.dut
    firmware = tb.firmware
    status = await firmware.read("IRQ_STATUS")
    pending = await firmware.read("IRQ_PENDING")
    if not status & bit:
        errors.append(f"{name}: IRQ_STATUS 0x{status:05x} lacks the bit after its source fired")
        return
    if pending & bit or dut.irq.value != 0:
        errors.append(f"{name}: masked, yet IRQ_PENDING 0x{pending:05x}, irq {dut.irq.value}")

    _, offered = await tb.write_at(reg("IRQ_ENABLE"), bit)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    pending = await firmware.read("IRQ_PENDING")
    if dut.irq.value != 1 or not pending & bit:
        errors.append(f"{name}: enabled, yet irq {dut.irq.value}, IRQ_PENDING 0x{pending:05x}")

    if clear_through is None:
        await tb.write_at(reg("IRQ_STATUS"), bit)
    else:
        # A level bit ignores a write of 1 to IRQ_STATUS
        await tb.write_at(reg("IRQ_STATUS"), bit)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        if dut.irq.value != 1:
            errors.append(f"{name}: a write of 1 to IRQ_STATUS cleared a level bit")
        register, value, *args = clear_through
        await tb.write_at(reg(register, *args), value)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    status = await firmware.read("IRQ_STATUS")
    if dut.irq.value != 0 or status & bit:
        errors.append(f"{name}: after the clear irq {dut.irq.value}, IRQ_STATUS 0x{status:05x}")
    await tb.write_at(reg("IRQ_ENABLE"), 0)


async def clear_all_irq(tb):
    await tb.write_at(reg("IRQ_STATUS"), reg("IRQ_STICKY_MASK"))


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

    # Quiet start: nothing pending, empty queue reads 0 and a pop of it is harmless
    words = [await firmware.read(name) for name in ("IRQ_STATUS", "IRQ_ENABLE", "IRQ_PENDING", "EVENT_WORD0",
                                                    "EVENT_WORD1", "EVENT_WORD2", "EVENT_WORD3")]
    status = await firmware.read("STATUS")
    response, _ = await tb.write_at(reg("EVENT_POP"), 0)
    if any(words) or status & reg("STATUS_EVENT_PENDING") or response != 0 or dut.irq.value != 0:
        errors.append(f"after reset: IRQ and event words {[hex(word) for word in words]}, STATUS 0x{status:x}, "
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

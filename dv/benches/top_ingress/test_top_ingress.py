"""Top-level ingress tests: pulse blanking under a tracked pair, histograms and stuck bits over AXI4-Lite,
and each reset alone in the middle of a window."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from bk_model import ingress, records
from chain_env import Firmware, compare_records, record_invariants, reg, report, word_streams
from events_env import (EPOCH_PERIOD, FRAME_CYCLES, MEAS_BASE, PAIR_SLAVE, build_parity_model, check_frames,
                        event_source, gap_frames, ingress_lane_frames, irq_check, model_errors, ring_contents,
                        scenario_for, start_bench, start_scenario_pair, start_traffic, wait_valid)

BENCH = "top_ingress"
BLANK_THRESHOLD = 80
BLANK_HOLD = 3
WINDOW = 1024


def every_stream(value):
    return sum((value & 0xFF) << (8 * stream) for stream in range(4))


def port_frames(tb, log, lag, live):
    """(index, blank, port word) of every logged frame, from the stream file with its gaps."""
    first, last = min(log.frames), max(log.frames)
    return list(gap_frames(tb.words, tb.valid, lag, live, first, last))


def run_ingress(core, frames, settings=()):
    """Feeds the ingress model; settings are (first frame, action) applied before that frame.

    Returns the frames as the lanes see them, with a frame whose four streams are all blanked marked
    blank, as the lanes skip it in the same way.
    """
    pending = sorted(settings, key=lambda item: item[0])
    out = []
    for index, blank, word in frames:
        while pending and pending[0][0] <= index:
            pending.pop(0)[1](core)
        _, _, out_word, all_blanked = core.step(index, blank, word)
        out.append((index, bool(blank or all_blanked), int(out_word)))
    return out


def run_chain(tb, log, firmware, lane_frames):
    model = build_parity_model(tb, log, firmware)
    for index, blank, word in lane_frames:
        streams = ((0, 0),) * 4 if blank else word_streams(word)
        model.frame(index, log.frame_cycle(index, tb.frame_cycles), streams, blank)
    return model


async def read_window(firmware):
    """(sequence, end index, 128 bins) of one published window, read as the interface document asks:
    status, bins, status again, repeated if a window ended in between."""
    for _ in range(4):
        before = await firmware.read("WINDOW_STATUS")
        bins = [await firmware.axil.read_dword(ingress.histogram_address(stream, component, bin_index))
                for stream in range(4) for component in range(2) for bin_index in range(16)]
        low = await firmware.read("WINDOW_END_LO")
        high = await firmware.read("WINDOW_END_HI")
        after = await firmware.read("WINDOW_STATUS")
        if before == after:
            return before, high << 32 | low, bins
    raise AssertionError("a window ended during every one of four histogram reads")


async def wait_window(tb, sequence, limit_samples):
    firmware = tb.firmware
    waited = 0
    while waited < limit_samples:
        status = await firmware.read("WINDOW_STATUS")
        if status & reg("WINDOW_VALID") and status & reg("WINDOW_SEQUENCE_MASK") >= sequence:
            return status
        await tb.wait_samples(64)
        waited += 64
    return None


def window_settings(start, length):
    return [(start, lambda core: core.restart_window(length))]


def compare_windows(read, core, errors):
    """Windows read over AXI4-Lite against the model's windows of the same sequence number."""
    by_sequence = {window.sequence: window for window in core.windows}
    for status, end, bins in read:
        sequence = status & reg("WINDOW_SEQUENCE_MASK")
        window = by_sequence.get(sequence)
        if window is None:
            errors.append(f"window {sequence} read, the model published {sorted(by_sequence)[:8]}")
            continue
        want = ingress.histogram_words(window.histogram)
        if end != window.end_index or bins != want:
            wrong = [(n, bins[n], want[n]) for n in range(len(want)) if bins[n] != want[n]]
            errors.append(f"window {sequence}: end {end} (model {window.end_index}), bins that differ "
                          f"(word, seen, model) {wrong[:6]}")


def window_start_from(end, length, written, errors):
    """The first window's start from its end. `written` is the sample index read just after the write's
    response, which can already be the frame after the one the write landed in."""
    start = end - length + 1
    if not written - 1 <= start <= written + 2:
        errors.append(f"first window from sample {start}, INGRESS_WINDOW was written at sample {written}")
    return start


@cocotb.test()
async def ingress_pulse_pair(dut):
    """A tracked pair on band 1 through a pulse train blanked at threshold 80 with a hold of 3: frames,
    dumps, updates and records against the model, blank counts, FE_BLANK events and the interrupt."""
    tb = await start_bench(dut, 46_000, "ingress_pulse_pair", BENCH)
    firmware = tb.firmware
    errors = []
    scenario = scenario_for("ingress_pulse_pair", "0.0022", pulse_rate=4000, pulse_samples=20,
                            pulse_amplitude=40)
    run = await start_scenario_pair(tb, scenario, MEAS_BASE, 256, EPOCH_PERIOD)
    await firmware.write("BLANK_HOLD", every_stream(BLANK_HOLD))
    await firmware.write("BLANK_CTRL", every_stream(BLANK_THRESHOLD))
    blank_from = int(dut.frame_index.value) + 1
    pulses = [start + run.lag for start, _ in scenario.meta["pulses"]]
    astride = [start for start in pulses if blank_from - 25 <= start <= blank_from + 4]
    assert not astride, f"a pulse at {astride} meets the frame at {blank_from} where blanking starts"
    valid_at = await wait_valid(tb, PAIR_SLAVE, 34_000)
    await tb.wait_samples(2 * EPOCH_PERIOD)

    counts = [await firmware.read("BLANK_COUNT", stream) for stream in range(4)]
    events = await firmware.pop_events(limit=70)
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)
    status = await firmware.read("IRQ_STATUS")
    log = await tb.read_log()
    frames = port_frames(tb, log, run.lag, run.live)
    core = ingress.IngressCore()
    lane_frames = run_ingress(core, frames, [
        (blank_from, lambda model: (setattr(model, "thresholds", [BLANK_THRESHOLD] * 4),
                                    setattr(model, "holds", [BLANK_HOLD] * 4)))])
    mismatch = check_frames(log, lane_frames)
    if mismatch is not None:
        errors.append(f"frames taken by u_corr against the ingress model: {mismatch}")
    model = run_chain(tb, log, firmware, lane_frames)
    last = max(log.frames)
    errors += model_errors(log, model, last)
    errors += compare_records(found, model.records, last)
    errors += record_invariants([records.MeasRecord.from_words(words) for words in found], 2, EPOCH_PERIOD)[0]
    if counts != core.blank_counts:
        errors.append(f"BLANK_COUNT {counts}, model {core.blank_counts}")
    if not any(core.blank_counts):
        errors.append("the model blanked nothing, so the run shows nothing")
    seen = [(item["detail"], item["index"]) for item in events if item["kind"] == ingress.EV_FE_BLANK]
    want = [(stream, index) for kind, stream, index in core.events if kind == ingress.EV_FE_BLANK]
    if seen != want[:len(seen)] or len(seen) + await firmware.read("EVENT_DROP_COUNT") < len(want):
        errors.append(f"FE_BLANK events (stream, sample) {seen[:6]}, model {want[:6]}")
    if status & reg("IRQ_FE_BLANK"):
        await irq_check(tb, reg("IRQ_FE_BLANK"), "FE_BLANK", errors)
    else:
        errors.append(f"IRQ_STATUS 0x{status:x} lacks FE_BLANK")
    tb.write_result("ingress_pulse_pair.txt",
                    f"pulses {len(pulses)}, blank counts {counts}, model {core.blank_counts}, slave valid at "
                    f"{valid_at}\n")
    assert not errors, report(errors)


@cocotb.test()
async def ingress_histograms(dut):
    """Windows of 1,024 samples with slots running and a gap of 200 samples: five histograms read over
    AXI4-Lite during traffic, against the model, with FE_WINDOW events and the interrupt."""
    samples = 14_000
    tb = await start_bench(dut, samples + 2000, "ingress_histograms", BENCH)
    firmware = tb.firmware
    errors = []
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED, gaps=((6000, 200),))
    await start_traffic(tb)
    await firmware.write("INGRESS_WINDOW", WINDOW)
    written = int(dut.frame_index.value)
    read = []
    for sequence in range(1, 9):
        if await wait_window(tb, sequence, 2 * WINDOW) is None:
            errors.append(f"window {sequence} never published")
            break
        if sequence % 2:
            read.append(await read_window(firmware))
    events = await firmware.pop_events(limit=70)
    status = await firmware.read("IRQ_STATUS")

    log = await tb.read_log()
    frames = port_frames(tb, log, lag, live)
    core = ingress.IngressCore()
    assert read, report(errors)
    first_end = read[0][1] - ((read[0][0] & reg("WINDOW_SEQUENCE_MASK")) - 1) * WINDOW
    start = window_start_from(first_end, WINDOW, written, errors)
    lane_frames = run_ingress(core, frames, window_settings(start, WINDOW))
    mismatch = check_frames(log, lane_frames)
    if mismatch is not None:
        errors.append(f"frames taken by u_corr against the ingress model: {mismatch}")
    compare_windows(read, core, errors)
    seen = [(item["detail"], item["index"]) for item in events if item["kind"] == ingress.EV_FE_WINDOW]
    want = [(detail, index) for kind, detail, index in core.events if kind == ingress.EV_FE_WINDOW]
    if seen != want[:len(seen)] or len(seen) < 8:
        errors.append(f"FE_WINDOW events (detail, sample) {seen[:4]}, model {want[:4]}")
    if status & reg("IRQ_FE_WINDOW"):
        await irq_check(tb, reg("IRQ_FE_WINDOW"), "FE_WINDOW", errors)
    else:
        errors.append(f"IRQ_STATUS 0x{status:x} lacks FE_WINDOW")
    assert not errors, report(errors)


@cocotb.test()
async def ingress_stuck_bit(dut):
    """Bit 2 of stream 2's Q held at 1 at the fe port from line 6,000: the first window wholly after it
    reports the bit stuck with its level, FE_WINDOW carries NEW_STUCK and the bit, FE_STUCK is raised, masked
    and cleared, and later windows report it again without a new event bit."""
    samples = 12_000
    stuck_line = 6000
    bit = ingress.fe_bit(2, 1, 2)
    tb = await start_bench(dut, samples + 2000, "ingress_stuck_bit", BENCH)
    firmware = tb.firmware
    errors = []
    tb.noise_stream(samples, cocotb.RANDOM_SEED)
    tb.words[stuck_line:] |= np.uint32(1 << bit)
    tb.write_stream(tb.valid, tb.words)
    await tb.load_tables()
    await tb.play()
    lag, live = await tb.find_lag(tb.words)
    await firmware.write("INGRESS_WINDOW", 512)
    written = int(dut.frame_index.value)
    await tb.wait_until(stuck_line + lag + 3 * 512)
    stuck = await firmware.read("STUCK_STATUS")
    level = await firmware.read("STUCK_LEVEL")
    window = await firmware.read("WINDOW_STATUS")
    low = await firmware.read("WINDOW_END_LO")
    end = (await firmware.read("WINDOW_END_HI")) << 32 | low
    events = await firmware.pop_events(limit=70)
    status = await firmware.read("IRQ_STATUS")

    assert window & reg("WINDOW_VALID"), f"no window published by sample {end}: WINDOW_STATUS 0x{window:x}"
    log = await tb.read_log()
    frames = port_frames(tb, log, lag, live)
    core = ingress.IngressCore()
    sequence = window & reg("WINDOW_SEQUENCE_MASK")
    first_end = end - (sequence - 1) * 512
    start = window_start_from(first_end, 512, written, errors)
    run_ingress(core, frames, window_settings(start, 512))
    published = [item for item in core.windows if item.end_index <= end]
    if not published or (stuck, level) != (published[-1].stuck, published[-1].level):
        errors.append(f"STUCK_STATUS 0x{stuck:08x}, STUCK_LEVEL 0x{level:08x}, model "
                      f"{[(hex(item.stuck), hex(item.level)) for item in published[-1:]]}")
    if not stuck >> bit & 1:
        errors.append(f"bit {bit} not reported stuck: STUCK_STATUS 0x{stuck:08x}")
    seen = [(item["detail"], item["index"]) for item in events if item["kind"] == ingress.EV_FE_WINDOW]
    want = [(detail, index) for kind, detail, index in core.events if kind == ingress.EV_FE_WINDOW
            and index <= end]
    if seen != want:
        errors.append(f"FE_WINDOW events (detail, sample) {seen}, model {want}")
    newly = [detail for detail, _ in want if detail & ingress.WINDOW_NEW_STUCK]
    if not any((detail >> ingress.WINDOW_BIT_SHIFT) & 0x1F == bit for detail in newly):
        errors.append(f"no modelled FE_WINDOW event names bit {bit} as newly stuck: {newly}")
    if status & reg("IRQ_FE_STUCK"):
        await irq_check(tb, reg("IRQ_FE_STUCK"), "FE_STUCK", errors)
    else:
        errors.append(f"IRQ_STATUS 0x{status:x} lacks FE_STUCK")
    assert not errors, report(errors)


@cocotb.test()
async def ingress_reset_fe_mid_window(dut):
    """An fe reset of 24 sample periods in the middle of a window: the window goes on, counts nothing for the
    blank frames and ends on time, and its histogram matches the model."""
    samples = 12_000
    tb = await start_bench(dut, samples + 2000, "ingress_reset_fe_mid_window", BENCH)
    firmware = tb.firmware
    errors = []
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    await start_traffic(tb)
    await firmware.write("INGRESS_WINDOW", WINDOW)
    written = int(dut.frame_index.value)
    first = await wait_window(tb, 1, 2 * WINDOW)
    assert first is not None, "no window published"
    status, end, _ = await read_window(firmware)
    first_end = end - ((status & reg("WINDOW_SEQUENCE_MASK")) - 1) * WINDOW

    # fe reset from the middle of window 3
    await tb.wait_until(first_end + WINDOW + WINDOW // 2)
    await FallingEdge(dut.fe_clk)
    dut.fe_rst_n.value = 0
    reset_frame = int(dut.frame_index.value)
    for _ in range(24):
        await FallingEdge(dut.fe_clk)
    dut.fe_rst_n.value = 1
    for _ in range(5):
        await RisingEdge(dut.fe_clk)
    line5 = int(dut.player_lines.value) - 1
    if await wait_window(tb, 3, 2 * WINDOW) is None:
        errors.append("window 3 never published")
    window3 = await read_window(firmware)
    await wait_window(tb, 4, 2 * WINDOW)
    window4 = await read_window(firmware)

    log = await tb.read_log()
    blanks = sorted(index for index, (blank, _) in log.frames.items() if blank and index >= reset_frame)
    refill = min((index for index, (blank, _) in log.frames.items() if not blank and index > blanks[0]),
                 default=None) if blanks else None
    if refill is None or log.frames[refill][1] != int(tb.words[line5]):
        errors.append(f"first frame after the fe reset {refill} is not line {line5}, the sample at fe edge 5")
        assert not errors, report(errors)
    new_lag = refill - line5
    frames = []
    for index, blank, word in port_frames(tb, log, lag, live):
        if index >= refill:
            line = index - new_lag
            blank = not 0 <= line < len(tb.words)
            word = 0 if blank else int(tb.words[line])
        elif index >= blanks[0]:
            blank, word = True, 0
        frames.append((index, blank, word))
    core = ingress.IngressCore()
    start = window_start_from(first_end, WINDOW, written, errors)
    run_ingress(core, frames, window_settings(start, WINDOW))
    compare_windows([window3, window4], core, errors)
    if window3[1] != first_end + 2 * WINDOW:
        errors.append(f"window 3 ended at {window3[1]}, on time would be {first_end + 2 * WINDOW}")
    assert not errors, report(errors)


@cocotb.test()
async def ingress_reset_core_mid_window(dut):
    """A core reset in the middle of a window with blanking on: every ingress register reads its reset value
    after it, no window runs until INGRESS_WINDOW is written again, and the next windows match the model."""
    samples = 12_000
    tb = await start_bench(dut, samples + 2000, "ingress_reset_core_mid_window", BENCH)
    firmware = tb.firmware
    errors = []
    await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    await firmware.write("BLANK_CTRL", every_stream(20))
    await firmware.write("BLANK_HOLD", every_stream(1))
    await firmware.write("INGRESS_WINDOW", WINDOW)
    if await wait_window(tb, 1, 2 * WINDOW) is None:
        errors.append("no window before the reset")
    await tb.wait_samples(WINDOW // 2)

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    reset_line = (await tb.read_log()).line_count
    for _ in range(12):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)

    tb.firmware = firmware = Firmware(tb.axil)
    names = ("INGRESS_CTRL", "BLANK_CTRL", "BLANK_HOLD", "INGRESS_WINDOW", "STUCK_STATUS", "STUCK_LEVEL",
             "WINDOW_STATUS", "WINDOW_END_LO", "WINDOW_END_HI", "GAP_COUNT", "UNDERFLOW_COUNT", "GAP_RUN_COUNT",
             "BLANK_RUN_COUNT")
    values = {name: await firmware.read(name) for name in names}
    values.update({f"BLANK_COUNT{stream}": await firmware.read("BLANK_COUNT", stream) for stream in range(4)})
    bins = [await firmware.axil.read_dword(ingress.histogram_address(stream, component, bin_index))
            for stream in range(4) for component in range(2) for bin_index in range(16)]
    if any(values.values()) or any(bins):
        errors.append(f"ingress registers after core reset {values}, histogram words set {sum(map(bool, bins))}")
    await tb.wait_samples(2 * WINDOW)
    if await firmware.read("WINDOW_STATUS"):
        errors.append("a window was published after core reset without INGRESS_WINDOW being written")

    await tb.load_tables()
    lag, live = await tb.find_lag(tb.words, skip_lines=reset_line)
    await firmware.write("INGRESS_WINDOW", WINDOW)
    written = int(dut.frame_index.value)
    read = []
    for sequence in (1, 2):
        if await wait_window(tb, sequence, 2 * WINDOW) is None:
            errors.append(f"window {sequence} after the reset never published")
            break
        read.append(await read_window(firmware))
    log = await tb.read_log(reset_line)
    frames = port_frames(tb, log, lag, live)
    core = ingress.IngressCore()
    if read:
        first_end = read[0][1] - ((read[0][0] & reg("WINDOW_SEQUENCE_MASK")) - 1) * WINDOW
        start = window_start_from(first_end, WINDOW, written, errors)
        run_ingress(core, frames, window_settings(start, WINDOW))
        compare_windows(read, core, errors)
    assert not errors, report(errors)


# Run counters

RUN_THRESHOLD = 100
RUN_PULSE_BYTE = 0x88
RUN_SPACING = 6
QUEUE_DEPTH = 64


def run_burst(first_line, items, rng):
    """Gap runs of 1 to 3 lines and pulse runs of 1 or 2 lines on one to four streams, taking turns
    RUN_SPACING lines apart. Returns the gaps (line, length) and the pulses (line, length, streams)."""
    gaps = []
    pulses = []
    for number in range(items):
        line = first_line + RUN_SPACING * number
        if number % 2 == 0:
            gaps.append((line, 1 + int(rng.integers(3))))
        else:
            streams = sorted(int(stream) for stream in rng.choice(4, 1 + int(rng.integers(4)), replace=False))
            pulses.append((line, 1 + int(rng.integers(2)), streams))
    return gaps, pulses


def per_source(events):
    found = {}
    for key in events:
        found.setdefault(event_source(key), []).append(key)
    return found


@cocotb.test()
async def ingress_run_counts(dut):
    """Bursts of short gaps and pulses on all four streams, read over AXI4-Lite: GAP_RUN_COUNT and
    BLANK_RUN_COUNT equal the runs of the stimulus and the model while events are queued, dropped by the
    full queue and turned off, and the events taken plus the drops equal the runs of the first burst."""
    samples = 6_000
    tb = await start_bench(dut, samples + 2000, "ingress_run_counts", BENCH)
    firmware = tb.firmware
    errors = []
    rng = np.random.default_rng(cocotb.RANDOM_SEED)

    # The first burst makes more events than the queue holds, the second comes with events off
    first_gaps, first_pulses = run_burst(3_000, 100, rng)
    second_gaps, second_pulses = run_burst(4_200, 30, rng)
    tb.noise_stream(samples, cocotb.RANDOM_SEED, sigma=1.5, gaps=first_gaps + second_gaps)
    for line, length, streams in first_pulses + second_pulses:
        for number in range(line, line + length):
            word = int(tb.words[number])
            for stream in streams:
                word = (word & ~(0xFF << (8 * stream))) | (RUN_PULSE_BYTE << (8 * stream))
            tb.words[number] = word
    tb.write_stream(tb.valid, tb.words)
    await tb.load_tables()
    await firmware.write("BLANK_CTRL", every_stream(RUN_THRESHOLD))
    await tb.play()
    lag, live = await tb.find_lag(tb.words)
    stimulus = {"gap": len(first_gaps) + len(second_gaps),
                "blank": sum(len(streams) for _, _, streams in first_pulses + second_pulses)}
    first_runs = len(first_gaps) + sum(len(streams) for _, _, streams in first_pulses)

    # Counts before the bursts, which hold the gap that the port showed before the player started
    names = ("GAP_RUN_COUNT", "BLANK_RUN_COUNT", "EVENT_DROP_COUNT")
    assert int(dut.frame_index.value) < 3_000 + lag - 200, "the first burst began before the counts were read"
    await firmware.pop_events(limit=70)
    before = {name: await firmware.read(name) for name in names}
    await tb.wait_until(3_000 + RUN_SPACING * 100 + lag + 100)
    await firmware.write("INGRESS_CTRL", reg("INGRESS_GAP_EVENT_OFF") | reg("INGRESS_BLANK_EVENT_OFF"))
    events_off = int(dut.frame_index.value)
    await tb.wait_until(4_200 + RUN_SPACING * 30 + lag + 100)
    after = {name: await firmware.read(name) for name in names}
    events = await firmware.pop_events(limit=QUEUE_DEPTH + 8)
    counts = {name: (after[name] - before[name]) & 0xFFFF_FFFF for name in names}

    log = await tb.read_log()
    core = ingress.IngressCore(thresholds=[RUN_THRESHOLD] * 4)
    lane_frames = ingress_lane_frames(core, tb.words, tb.valid, lag, live, min(log.frames), max(log.frames))
    mismatch = check_frames(log, lane_frames)
    if mismatch is not None:
        errors.append(f"frames taken by u_corr against the ingress model: {mismatch}")
    seen = {"gap": counts["GAP_RUN_COUNT"], "blank": counts["BLANK_RUN_COUNT"]}
    modelled = {"gap": core.gap_run_count, "blank": core.blank_run_count}
    if seen != stimulus or seen != modelled:
        errors.append(f"run counts over the bursts {seen}, stimulus {stimulus}, model {modelled}")

    # The queue takes events until it is full and drops the rest, so each source's events read are the
    # first of the model's. Nothing after the write that turned events off may be queued.
    taken = [(item["kind"], item["slot"], item["detail"], item["index"]) for item in events]
    wanted = [(kind, 0, detail, index) for kind, detail, index in core.events if index < events_off]
    if len(wanted) != first_runs:
        errors.append(f"the model makes {len(wanted)} events in the first burst for {first_runs} runs")
    for source, got in per_source(taken).items():
        want = per_source(wanted).get(source, [])
        if got != want[:len(got)]:
            errors.append(f"{source} events read {got[:4]}, the model's first {want[:4]}")
    if len(taken) + counts["EVENT_DROP_COUNT"] != first_runs:
        errors.append(f"{len(taken)} events read and {counts['EVENT_DROP_COUNT']} dropped for {first_runs} runs")
    if len(taken) != QUEUE_DEPTH or not counts["EVENT_DROP_COUNT"]:
        errors.append(f"{len(taken)} events read, {counts['EVENT_DROP_COUNT']} dropped: the queue never filled")
    tb.write_result("ingress_run_counts.txt",
                    f"runs {seen}, events read {len(taken)}, dropped {counts['EVENT_DROP_COUNT']}, events off "
                    f"from sample {events_off}\n")
    assert not errors, report(errors)


FE_RESET_SPACING = 160
FE_RESET_FRAMES = 3


@cocotb.test()
async def ingress_fe_reset_every_cycle(dut):
    """fe_rst_n alone falls once in every core cycle of a frame, under traffic: the first blank frame is the
    one the interface states for that cycle, each reset counts exactly one underflow with its event in that
    frame, the frames before it and after the refill are the stream's in order, dumps, updates and records
    match the model, and a register write in the first cycle after each reset ends is taken."""
    frame_cycles = FRAME_CYCLES
    samples = 3_000 + frame_cycles * FE_RESET_SPACING
    tb = await start_bench(dut, samples + 2_000, "ingress_fe_reset_every_cycle", BENCH)
    firmware = tb.firmware
    errors = []
    lines = []
    lag, live = await tb.start_noise_run(samples, cocotb.RANDOM_SEED)
    await start_traffic(tb)
    await tb.wait_samples(200)
    log = await tb.read_log()
    base_cycle, base_index = log.discontinuities[-1]

    def frame_start(index):
        return base_cycle + (index - base_index) * frame_cycles

    resets = []
    scratch = 0x5EED_0000
    for offset in range(frame_cycles):
        underflows = await firmware.read("UNDERFLOW_COUNT")
        frame = int(dut.frame_index.value) + 4
        await tb.wait_cycle(frame_start(frame) + offset)
        dut.fe_rst_n.value = 0
        for _ in range(FE_RESET_FRAMES):
            await FallingEdge(dut.fe_clk)
        dut.fe_rst_n.value = 1
        released = int(dut.cycle.value)

        # The line the FIFO takes at fe edge 5 after the release, and a write in the next core cycle
        async def fifth_line():
            for _ in range(5):
                await RisingEdge(dut.fe_clk)
            return int(dut.player_lines.value) - 1

        line_task = cocotb.start_soon(fifth_line())
        response, offered = await tb.write_at(reg("SCRATCH"), scratch + offset, released + 1)
        line5 = await line_task
        if response != 0 or offered != released + 1:
            errors.append(f"offset {offset}: SCRATCH write offered at cycle {offered} after the release in cycle "
                          f"{released}, response {response}")
        resets.append((frame, offset, ingress.first_blank_after_fe_reset(frame, offset, frame_cycles), line5))
        await tb.wait_samples(FE_RESET_SPACING - 4 - FE_RESET_FRAMES)
        counted = await firmware.read("UNDERFLOW_COUNT") - underflows
        if counted != 1:
            errors.append(f"offset {offset}: UNDERFLOW_COUNT grew by {counted} over one fe reset")
        if await firmware.read("SCRATCH") != scratch + offset:
            errors.append(f"offset {offset}: SCRATCH does not read back the write after the release")

    events = await firmware.pop_events(limit=64)
    found = await ring_contents(tb, records.RING_MEAS, MEAS_BASE)
    log = await tb.read_log()
    last = max(log.frames)

    # Frames: the stream up to the first blank frame, blank until the refill, then the stream from line 5
    expected = {}
    segment_lag, segment_from = lag, min(log.frames)
    for frame, offset, first_blank, line5 in resets + [(None, None, last + 1, None)]:
        for index in range(segment_from, first_blank):
            line = index - segment_lag
            blank = index < live or not 0 <= line < len(tb.words)
            expected[index] = (blank, 0 if blank else int(tb.words[line]))
        if frame is None:
            break
        blank_seen = min((index for index in log.frames if index >= frame and log.frames[index][0]), default=None)
        refill = min((index for index in log.frames if blank_seen is not None and index > blank_seen
                      and not log.frames[index][0]), default=None)
        lines.append(f"fall in frame_cycle {offset} of frame {frame}: first blank frame {blank_seen}, stated "
                     f"{first_blank}, refill at {refill} with line {line5}")
        if blank_seen != first_blank:
            errors.append(lines[-1])
        if refill is None:
            errors.append(f"offset {offset}: no live frame after the fe reset")
            break
        for index in range(first_blank, refill):
            expected[index] = (True, 0)
        segment_lag, segment_from = refill - line5, refill
    frames = [(index, blank, word) for index, (blank, word) in sorted(expected.items())]
    mismatch = check_frames(log, frames)
    if mismatch is not None:
        errors.append(f"frames taken by u_corr: {mismatch}")

    seen = [item["index"] for item in events if item["kind"] == ingress.EV_FE_UNDERFLOW]
    want = [first_blank for _, _, first_blank, _ in resets]
    if seen != want:
        errors.append(f"FE_UNDERFLOW events at {seen}, the stated first blank frames {want}")
    model = run_chain(tb, log, firmware, frames)
    errors += model_errors(log, model, last)
    errors += compare_records(found, model.records, last)
    if not found:
        errors.append("no measurement records in the ring")
    tb.write_result("ingress_fe_reset_every_cycle.txt", "\n".join(lines) + "\n")
    assert not errors, report(errors + lines)

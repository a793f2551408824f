"""Top-level tests of bk_top at 4 slots per lane against the model."""

import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import host_port
from bk_model import chain, ingress, lane, records, regs
from chain_env import compare_records, config_words, wrap_signed
from top_env import (CORE_PS, FE_PS, FRAME_CYCLES, OKAY, SLVERR, SYNC_MARGIN, ManualAxil, Top, as_int,
                     check_frame_timing, data_frames, latency_samples, register_map, report, runs)

# fe clock 1.6 % slower and faster than FRAME_CYCLES core cycles
SLOW_FE_PS = FE_PS + 500
FAST_FE_PS = FE_PS - 500

HEADER = regs.Header()


def numbered_stream(count, gaps=()):
    valid = np.ones(count, dtype=bool)
    for start, length in gaps:
        valid[start:start + length] = False
    words = ingress.unique_words(count, seed=random.getrandbits(16))
    return valid, words


def data_region(frames, mapping):
    positions = [n for n, entry in enumerate(mapping) if entry is not None]
    return positions[0], positions[-1]


async def run_stream(tb, valid, words, tail_frames=40):
    await tb.play(valid, words)
    await tb.wait_player()
    await tb.frames(tail_frames)
    frames = tb.monitor.since(tb.player_start_time)
    mapping, unknown = data_frames(frames, valid, words)
    return frames, mapping, unknown


def check_in_order(mapping, errors):
    entries = [m for m in mapping if m is not None]
    for before, after in zip(entries, entries[1:]):
        if after <= before:
            errors.append(f"entry {after} follows entry {before}")
    return entries


def gap_count_check(frames, mapping, first, last, errors):
    """Over the data region, gap_count must rise by exactly the number of blank frames popped."""
    blanks = sum(1 for f in frames[first + 1:last + 1] if f.blank)
    rise = frames[last].gap_count - frames[first].gap_count
    if rise != blanks:
        errors.append(f"gap_count rose by {rise} over a region holding {blanks} gap frames")


async def final_counters(tb, errors):
    """The counter registers must match the u_fe count ports read around the access."""
    fe = tb.dut.dut.u_fe
    for name, port in (("UNDERFLOW_COUNT", fe.underflow_count), ("OVERFLOW_COUNT", fe.overflow_count),
                       ("GAP_COUNT", fe.gap_count)):
        before = as_int(port.value)
        value = await tb.read_ok(HEADER.value(f"BK_{name}"))
        after = as_int(port.value)
        if not before <= value <= after:
            errors.append(f"{name} reads {value}, port went from {before} to {after}")
    before = int(fe.primed.value)
    status = await tb.read_ok(HEADER.value("BK_STATUS"))
    after = int(fe.primed.value)
    primed = status & HEADER.value("BK_STATUS_PRIMED")
    if before == after and bool(primed) != bool(before):
        errors.append(f"STATUS.PRIMED reads {int(bool(primed))}, u_fe.primed is {before}")


def finish(tb, errors):
    errors.extend(tb.monitor.errors)
    if tb.dma_writes:
        errors.append(f"{tb.dma_writes} DMA bursts with no ring enabled")
    tb.finish()
    report(errors)


# Ingress


@cocotb.test()
async def fe_continuous(dut):
    """A stream with no gaps comes out frame by frame, unchanged and at one latency."""
    tb = Top(dut, "fe_continuous", 60_000)
    await tb.start()
    errors = []

    valid, words = numbered_stream(1500)
    frames, mapping, unknown = await run_stream(tb, valid, words)
    errors += [f"frame {f.index} carries {f.word:08x}, which was never sent" for f in unknown]
    first, last = data_region(frames, mapping)

    expected = list(range(len(words)))
    seen = mapping[first:last + 1]
    if seen != expected:
        head = [(f.index, int(f.blank), f"{f.word:08x}", m) for f, m in zip(frames[first - 2:first + 3],
                                                                           mapping[first - 2:first + 3])]
        errors.append(f"data frames carry entries {seen[:5]}...{seen[-5:]}, expected 0..{len(words) - 1} "
                      f"in consecutive frames; frames around the first: {head}; entry 0 is "
                      f"{int(words[0]):08x}")
    check_frame_timing(tb.monitor.frames, errors)
    if tb.monitor.frames[0].index != 0:
        errors.append(f"first frame after core reset has index {tb.monitor.frames[0].index}")

    latencies = {round(latency_samples(tb, frames[n], mapping[n]) * FRAME_CYCLES)
                 for n in range(first, last + 1) if mapping[n] is not None}
    if len(latencies) != 1:
        errors.append(f"latency varies over a continuous stream: {sorted(latencies)} core cycles")
    latency = min(latencies) / FRAME_CYCLES
    if not ingress.PRIME_LEVEL - 1 <= latency <= ingress.FIFO_DEPTH:
        errors.append(f"latency {latency} samples outside {ingress.PRIME_LEVEL - 1}..{ingress.FIFO_DEPTH}")

    if frames[last].underflow_count or frames[last].overflow_count:
        errors.append(f"underflow {frames[last].underflow_count}, overflow {frames[last].overflow_count} "
                      f"with equal clocks")
    gap_count_check(frames, mapping, first, last, errors)
    await final_counters(tb, errors)
    finish(tb, errors)


@cocotb.test()
async def fe_gaps(dut):
    """Gaps of one and of many samples become blank frames at the same points of the sequence."""
    tb = Top(dut, "fe_gaps", 80_000)
    await tb.start()
    errors = []

    gaps = ((50, 1), (120, 1), (122, 1), (200, 2), (400, 40), (700, 1), (900, 300), (1500, 5))
    valid, words = numbered_stream(1800, gaps)
    junk = np.array([random.getrandbits(32) | 0x11 for _ in range(len(words))], dtype=np.uint32)
    words_on_port = np.where(valid, words, junk)
    frames, mapping, unknown = await run_stream(tb, valid, words_on_port)
    errors += [f"frame {f.index} carries {f.word:08x}, which was never sent as valid" for f in unknown]
    first, last = data_region(frames, mapping)

    base = mapping[first]
    if base != 0:
        errors.append(f"entries 0 to {base - 1} never came out")
    region = frames[first:last + 1]
    if len(region) != len(words) - base:
        errors.append(f"data region spans {len(region)} frames for entries {base} to {len(words) - 1}")
    for offset, frame in enumerate(region[:len(words) - base]):
        entry = base + offset
        if valid[entry]:
            if frame.blank or frame.word != int(words[entry]):
                errors.append(f"frame {frame.index}: entry {entry} expected {int(words[entry]):08x}, "
                              f"seen blank={int(frame.blank)} {frame.word:08x}")
        elif not frame.blank or frame.word != 0:
            errors.append(f"frame {frame.index}: gap entry {entry} expected blank, seen "
                          f"blank={int(frame.blank)} {frame.word:08x}")

    latencies = {round(latency_samples(tb, frames[n], mapping[n]) * FRAME_CYCLES)
                 for n in range(first, last + 1) if mapping[n] is not None}
    if max(latencies) - min(latencies) > FRAME_CYCLES:
        errors.append(f"latency before and after gaps differs by more than one sample: {sorted(latencies)}")
    if frames[last].underflow_count != frames[first].underflow_count:
        errors.append("underflow counted on an fe gap")
    gap_count_check(frames, mapping, first, last, errors)
    gap_entries = int(np.sum(~valid))
    if frames[last].gap_count - frames[first].gap_count != gap_entries:
        errors.append(f"gap_count rose by {frames[last].gap_count - frames[first].gap_count}, "
                      f"{gap_entries} gap entries were sent")
    check_frame_timing(tb.monitor.frames, errors)
    await final_counters(tb, errors)
    finish(tb, errors)


def model_range(tb, valid, words, frames):
    """Underflows and drops of the timed FIFO model over a spread of synchronizer delays.

    The model sees every fe edge from the fe reset release on, blank until the
    player's first line, so its FIFO has the same history as the design's.
    """
    period = tb.fe_period
    data_start = tb.line_time(0) + period
    results = []
    for first_write in range(1, 4):
        edges = tb.fe_edges(tb.fe_release_time, frames[-1].time)[first_write:]
        entries = []
        for edge in edges:
            line = round((edge - data_start) / period)
            if 0 <= line < len(words):
                entries.append((not bool(valid[line]), int(words[line]) if valid[line] else 0))
            else:
                entries.append((True, 0))
        for read_delay in range(1, 7):
            for write_delay in range(1, 4):
                results.append(ingress.simulate_fifo(edges, entries, [f.time for f in frames],
                                                     read_delay * CORE_PS + CORE_PS // 2,
                                                     write_delay * period + period // 2))
    return results


def first_data_drop(result, words):
    lookup = {int(w): k for k, w in enumerate(words)}
    popped = [lookup[word] for blank, word, _ in result.frames if not blank and word in lookup]
    missing = sorted(set(range(popped[0], popped[-1] + 1)) - set(popped)) if popped else []
    return missing[0] if missing else None


@cocotb.test()
async def fe_underflow(dut):
    """A slow fe clock drains the FIFO: each underflow is one blank run, re-primed at 8."""
    tb = Top(dut, "fe_underflow", 120_000)
    await tb.start(fe_period=SLOW_FE_PS)
    errors = []

    valid, words = numbered_stream(3000)
    frames, mapping, unknown = await run_stream(tb, valid, words)
    errors += [f"frame {f.index} carries {f.word:08x}, which was never sent" for f in unknown]
    first, last = data_region(frames, mapping)

    entries = check_in_order(mapping, errors)
    if entries != list(range(len(words))):
        missing = sorted(set(range(len(words))) - set(entries))
        errors.append(f"entries lost with a slow fe clock: {missing[:10]}")

    blank_runs = []
    n = first
    while n <= last:
        if frames[n].blank:
            start = n
            while frames[n].blank:
                n += 1
            blank_runs.append((start, n))
        n += 1
    underflows = frames[last].underflow_count - frames[first].underflow_count
    if not blank_runs:
        errors.append("no underflow in the data region, the test did not exercise it")
    if underflows != len(blank_runs):
        errors.append(f"underflow_count rose by {underflows} over {len(blank_runs)} blank runs")
    pulses = [t for t in tb.monitor.underflow_pulses if frames[first].time < t <= frames[last].time]
    if len(pulses) != len(blank_runs):
        errors.append(f"{len(pulses)} underflow pulses for {len(blank_runs)} blank runs")
    if frames[last].gap_count != frames[first].gap_count:
        errors.append("gap_count counted underflow frames")
    if frames[last].overflow_count != frames[first].overflow_count:
        errors.append("overflow with a slow fe clock")

    # Latency after each re-priming, measured from the player's drive edge
    primed = [latency_samples(tb, frames[end], mapping[end]) for _, end in blank_runs]
    if primed and max(primed) - min(primed) > 1.0:
        errors.append(f"latency after re-priming varies from {min(primed):.2f} to {max(primed):.2f} samples")
    for value in primed:
        if not ingress.PRIME_LEVEL - 1 <= value <= ingress.PRIME_LEVEL + SYNC_MARGIN:
            errors.append(f"latency after re-priming {value:.2f} samples, priming is at {ingress.PRIME_LEVEL}")

    predictions = model_range(tb, valid, words, tb.monitor.frames)
    low = min(r.underflows for r in predictions)
    high = max(r.underflows for r in predictions)
    seen = tb.monitor.frames[-1].underflow_count
    if not low <= seen <= high:
        errors.append(f"{seen} underflows, the FIFO model gives {low} to {high}")
    check_frame_timing(tb.monitor.frames, errors)
    await final_counters(tb, errors)
    finish(tb, errors)


@cocotb.test()
async def fe_overflow(dut):
    """A fast fe clock fills the FIFO: single entries are dropped and counted, nothing else changes."""
    tb = Top(dut, "fe_overflow", 120_000)
    await tb.start(fe_period=FAST_FE_PS)
    errors = []

    valid, words = numbered_stream(3000)
    frames, mapping, unknown = await run_stream(tb, valid, words)
    errors += [f"frame {f.index} carries {f.word:08x}, which was never sent" for f in unknown]
    first, last = data_region(frames, mapping)

    entries = check_in_order(mapping, errors)
    missing = sorted(set(range(entries[0], entries[-1] + 1)) - set(entries))
    if not missing:
        errors.append("nothing dropped with a fast fe clock, the test did not exercise overflow")
    if any(length != 1 for length in runs(missing)):
        errors.append(f"runs of dropped entries longer than one: {runs(missing)[:10]}")
    if any(f.blank for f in frames[first:last + 1]):
        errors.append("blank frame inside the data region with a fast fe clock")

    quiet = [e for e in entries if all(abs(e - m) > 25 for m in missing)]
    if len(quiet) >= 2:
        position = {entry: n for n, entry in enumerate(mapping) if entry is not None}
        a, b = quiet[0], quiet[-1]
        rise = frames[position[b]].overflow_count - frames[position[a]].overflow_count
        dropped = sum(1 for m in missing if a < m < b)
        if rise != dropped:
            errors.append(f"overflow_count rose by {rise} while entries {a}..{b} lost {dropped}")
    else:
        errors.append("no drop-free stretch to measure the overflow count over")

    # With the FIFO full, latency is its depth less the read pointer still in
    # the write side's synchronizer, plus one sample from drive to sampling edge.
    steady = [latency_samples(tb, frames[n], mapping[n]) for n in range(first, last + 1)
              if mapping[n] is not None and missing and mapping[n] > missing[0]]
    if steady and not (ingress.FIFO_DEPTH - SYNC_MARGIN <= min(steady) and max(steady) <= ingress.FIFO_DEPTH + 2):
        errors.append(f"latency with a full FIFO spans {min(steady):.2f} to {max(steady):.2f} samples, "
                      f"the FIFO holds {ingress.FIFO_DEPTH}")
    if frames[last].underflow_count != frames[first].underflow_count:
        errors.append("underflow with a fast fe clock")

    predictions = model_range(tb, valid, words, tb.monitor.frames)
    first_drop = [d for d in (first_data_drop(r, words) for r in predictions) if d is not None]
    if not first_drop:
        errors.append("the FIFO model drops no data entry, so the first drop cannot be compared")
    elif missing and not min(first_drop) - 2 <= missing[0] <= max(first_drop) + 2:
        errors.append(f"first dropped entry {missing[0]}, the FIFO model gives {min(first_drop)} to "
                      f"{max(first_drop)}")
    check_frame_timing(tb.monitor.frames, errors)
    await final_counters(tb, errors)
    finish(tb, errors)


@cocotb.test()
async def fe_events(dut):
    """Every underflow queues an FE_UNDERFLOW event with the sample index of its frame."""
    tb = Top(dut, "fe_events", 120_000)
    await tb.start(fe_period=SLOW_FE_PS)
    header = HEADER
    errors = []

    await tb.frames(1500)
    count = await tb.read_ok(header.value("BK_UNDERFLOW_COUNT"))
    frames = tb.monitor.frames
    underflow_indices = [f.index for f, g in zip(frames, frames[1:])
                         if g.underflow_count > f.underflow_count]
    if count == 0:
        errors.append("no underflow, the test did not exercise the event")
    if await tb.read_ok(header.value("BK_IRQ_STATUS")) & header.value("BK_IRQ_EVENT") == 0:
        errors.append("IRQ_STATUS.EVENT not set after underflows")
    events = []
    for _ in range(count + 1):
        word0 = await tb.read_ok(header.value("BK_EVENT_WORD0"))
        if not word0 & header.value("BK_EVENT_VALID"):
            break
        word1 = await tb.read_ok(header.value("BK_EVENT_WORD1"))
        index = await tb.read_ok(header.value("BK_EVENT_WORD2"))
        index |= (await tb.read_ok(header.value("BK_EVENT_WORD3")) & 0xFFFF) << 32
        events.append((word0, word1, index))
        await tb.write_ok(header.value("BK_EVENT_POP"), 1)
    underflow_type = header.value("BK_EV_FE_UNDERFLOW")
    kinds = [word0 & header.value("BK_EVENT_TYPE_MASK") for word0, _, _ in events]
    underflow_events = [e for e, kind in zip(events, kinds) if kind == underflow_type]
    if len(underflow_events) < min(count, len(underflow_indices)):
        errors.append(f"{len(underflow_events)} FE_UNDERFLOW events for {count} underflows")
    for (word0, word1, index), expected in zip(underflow_events, underflow_indices):
        slot = (word0 & header.value("BK_EVENT_SLOT_MASK")) >> header.value("BK_EVENT_SLOT_SHIFT")
        if slot != 0 or word1 != 0:
            errors.append(f"FE_UNDERFLOW event with slot {slot}, detail 0x{word1:06x}")
        if abs(index - expected) > 2:
            errors.append(f"FE_UNDERFLOW event at sample {index}, the underflow frame was {expected}")
    finish(tb, errors)


@cocotb.test()
async def fe_reset_alone(dut):
    """An fe reset in mid-stream empties the FIFO; the core keeps time and counts one underflow."""
    tb = Top(dut, "fe_reset_alone", 80_000)
    await tb.start()
    errors = []

    valid, words = numbered_stream(2000)
    await tb.play(valid, words)
    await tb.wait_lines(800)
    assert_time, release_time = await tb.fe_reset(10)
    await tb.wait_player()
    await tb.frames(40)
    frames = tb.monitor.since(tb.player_start_time)
    mapping, unknown = data_frames(frames, valid, words)
    errors += [f"frame {f.index} carries {f.word:08x}, which was never sent" for f in unknown]

    entries = check_in_order(mapping, errors)
    last_before = max(k for k in range(len(words)) if tb.line_time(k) + FE_PS < assert_time)
    first_after = min(k for k in range(len(words)) if tb.line_time(k) + FE_PS > release_time)
    before = [e for e in entries if e <= last_before]
    after = [e for e in entries if e > last_before]
    if before != list(range(len(before))):
        errors.append("entries before the fe reset are not a contiguous run from 0")
    if not after:
        errors.append("no data after the fe reset")
    else:
        if after != list(range(after[0], len(words))):
            errors.append(f"entries after the fe reset are not a contiguous run to the end (from {after[0]})")
        if not first_after <= after[0] <= first_after + SYNC_MARGIN:
            errors.append(f"data resumes with entry {after[0]}, first entry sampled after the release is "
                          f"{first_after}")
    if any(last_before < e < first_after for e in entries):
        errors.append("an entry presented during the fe reset came through")

    position = {entry: n for n, entry in enumerate(mapping) if entry is not None}
    if before and after:
        a, b = position[before[-1]], position[after[0]]
        underflows = frames[b].underflow_count - frames[a].underflow_count
        if underflows != 1:
            errors.append(f"underflow_count rose by {underflows} over the fe reset, expected once")
        if frames[b].overflow_count != frames[a].overflow_count:
            errors.append("overflow counted over the fe reset")
        if frames[b].gap_count != frames[a].gap_count:
            errors.append("gap_count rose over the fe reset with no fe gap")
        if frames[b].underflow_count < frames[a].underflow_count:
            errors.append("fe reset cleared a core counter")
        reference = latency_samples(tb, frames[position[0]], 0)
        resumed = latency_samples(tb, frames[b], after[0])
        if abs(resumed - reference) > 1.0:
            errors.append(f"latency after the fe reset {resumed:.2f} samples, before {reference:.2f}")
    check_frame_timing(tb.monitor.frames, errors)
    finish(tb, errors)


@cocotb.test()
async def core_reset_alone(dut):
    """A core reset in mid-stream restarts the sample index, clears counters and registers."""
    tb = Top(dut, "core_reset_alone", 80_000)
    await tb.start()
    errors = []
    scratch = HEADER.value("BK_SCRATCH")
    ingress_ctrl = HEADER.value("BK_INGRESS_CTRL")
    await tb.write_ok(scratch, 0x5A5AA5A5)
    await tb.write_ok(ingress_ctrl, 0)

    valid, words = numbered_stream(2000)
    await tb.play(valid, words)
    await tb.wait_lines(700)
    frames_before = len(tb.monitor.frames)
    release = await tb.core_reset(20)
    await tb.wait_player()
    await tb.frames(40)

    after_reset = tb.monitor.frames[frames_before:]
    after_reset = [f for f in after_reset if f.time > release]
    if not after_reset:
        errors.append("no frame after core reset")
    else:
        head = after_reset[0]
        if head.index != 0:
            errors.append(f"first frame after core reset has index {head.index}")
        if (head.underflow_count, head.overflow_count, head.gap_count) != (0, 0, 0):
            errors.append(f"counters after core reset: {head.underflow_count}, {head.overflow_count}, "
                          f"{head.gap_count}")
        if not head.blank:
            errors.append("first frame after core reset is not blank (FIFO must start empty)")
        check_frame_timing(after_reset, errors)

    mapping, unknown = data_frames(after_reset, valid, words)
    errors += [f"frame {f.index} carries {f.word:08x}, which was never sent" for f in unknown]
    entries = check_in_order(mapping, errors)
    first_after = min(k for k in range(len(words)) if tb.line_time(k) + FE_PS > release)
    if not entries:
        errors.append("no data after core reset")
    else:
        if entries != list(range(entries[0], len(words))):
            errors.append("entries after core reset are not a contiguous run to the end")
        if not first_after <= entries[0] <= first_after + SYNC_MARGIN:
            errors.append(f"data resumes with entry {entries[0]}, first entry presented after the "
                          f"release is {first_after}")
        start = mapping.index(entries[0])
        latency = latency_samples(tb, after_reset[start], entries[0])
        if not ingress.PRIME_LEVEL - 1 <= latency <= ingress.FIFO_DEPTH:
            errors.append(f"latency after core reset {latency:.2f} samples")
        if any(f.underflow_count for f in after_reset[:start]):
            errors.append("underflow counted before the FIFO primed after core reset")

    for address, name in ((scratch, "SCRATCH"), (ingress_ctrl, "INGRESS_CTRL")):
        value = await tb.read_ok(address)
        if value != 0:
            errors.append(f"{name} reads 0x{value:08x} after core reset")
    finish(tb, errors)


# Host interface around resets


async def check_held_in_reset(dut, cycles, errors, label):
    """Every cycle of a reset: no slave ready, no response, no master request, irq low."""
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                     "s_axil_rvalid", "m_axi_awvalid", "m_axi_wvalid", "irq"):
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                errors.append(f"{label}: {name} is {value} while rst_n is low")
        await FallingEdge(dut.clk)


@cocotb.test()
async def axil_after_reset(dut):
    """Requests held through a reset are refused during it and accepted right after, with correct data."""
    tb = Top(dut, "axil_after_reset", 40_000)
    await tb.start(axil=False)
    port = ManualAxil(dut)
    header = HEADER
    scratch = header.value("BK_SCRATCH")
    errors = []

    resp = await port.write(scratch, 0x13579BDF)
    value, rresp = await port.read(scratch)
    if (resp, rresp, value) != (OKAY, OKAY, 0x13579BDF):
        errors.append(f"SCRATCH before reset: bresp {resp}, rresp {rresp}, 0x{value:08x}")
    resp = await port.write(scratch | 0x2, 0x0BADCAFE)
    value, rresp = await port.read(scratch | 0x1)
    if (resp, rresp, value) != (OKAY, OKAY, 0x0BADCAFE):
        errors.append(f"address bits [1:0] not ignored: bresp {resp}, rresp {rresp}, 0x{value:08x}")

    # Core reset with a read and a write of one register waiting through it
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    port.present_write(scratch, 0x2468ACE0)
    port.present_read(scratch)
    await check_held_in_reset(dut, 12, errors, "core reset")
    dut.rst_n.value = 1
    result = await port.complete(read=True, write=True, limit=100)
    for key in ("ar_cycle", "aw_cycle", "w_cycle"):
        if result[key] > 5:
            errors.append(f"{key[:2]} accepted {result[key]} cycles after reset, at most 4 cycles of "
                          f"ready low are allowed")
    if result["bresp"] != OKAY or result["rresp"] != OKAY:
        errors.append(f"responses after reset: bresp {result['bresp']}, rresp {result['rresp']}")
    if result["rdata"] != 0x2468ACE0:
        errors.append(f"read waiting with a write returned 0x{result['rdata']:08x}, the write comes first")

    # Read of a reset value presented in the first cycle after a second reset
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await check_held_in_reset(dut, 6, errors, "second core reset")
    dut.rst_n.value = 1
    port.present_read(header.value("BK_ID"))
    result = await port.complete(read=True, limit=100)
    if result["ar_cycle"] > 5 or result["rdata"] != header.value("BK_ID_VALUE") or result["rresp"] != OKAY:
        errors.append(f"ID read in the first cycle after reset: {result}")
    value, rresp = await port.read(scratch)
    if value != 0:
        errors.append(f"SCRATCH reads 0x{value:08x} after core reset")

    # A read in flight when rst_n falls is lost: no response during or after the reset
    await FallingEdge(dut.clk)
    port.present_read(header.value("BK_ID"))
    while True:
        await ReadOnly()
        accepted = int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value)
        await RisingEdge(dut.clk)
        if accepted:
            break
        await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    await Timer(CORE_PS // 4, unit="ps")
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await check_held_in_reset(dut, 5, errors, "reset with a read in flight")
    dut.rst_n.value = 1
    for _ in range(30):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            errors.append("a read accepted before the reset was answered after it")
            break
    await FallingEdge(dut.clk)
    dut.s_axil_rready.value = 0

    # fe reset alone leaves the host port untouched
    await FallingEdge(dut.fe_clk)
    dut.fe_rst_n.value = 0
    resp = await port.write(scratch, 0x0F0F0F0F)
    if resp != OKAY:
        errors.append(f"write during fe reset: bresp {resp}")
    await FallingEdge(dut.fe_clk)
    dut.fe_rst_n.value = 1
    await FallingEdge(dut.clk)
    port.present_write(scratch, 0x7E57AB1E)
    port.present_read(scratch)
    result = await port.complete(read=True, write=True, limit=100)
    if result["rdata"] != 0x7E57AB1E or result["bresp"] != OKAY or result["rresp"] != OKAY:
        errors.append(f"access in the first cycle after fe reset: {result}")
    if max(result["ar_cycle"], result["aw_cycle"], result["w_cycle"]) > 4:
        errors.append(f"access after fe reset accepted late: {result}")
    finish(tb, errors)


# Registers


def static_registers():
    return [r for r in register_map() if r.name not in ("SAMPLE_LO",)]


@cocotb.test()
async def reg_reset_values(dut):
    """Every register of the map reads its reset value (fe side held in reset so nothing moves)."""
    tb = Top(dut, "reg_reset_values", 200_000)
    await tb.start(hold_fe_reset=True)
    errors = []
    for register in static_registers():
        value, resp = await tb.read(register.address)
        if resp != OKAY:
            errors.append(f"{register.name} (0x{register.address:05x}): response {resp}")
        elif value != register.reset:
            errors.append(f"{register.name} (0x{register.address:05x}): 0x{value:08x}, reset value "
                          f"0x{register.reset:08x}")
    if int(dut.irq.value) != 0:
        errors.append("irq high after reset")
    finish(tb, errors)


def write_patterns(register):
    if register.name == "SLOT_STATUS_INDEX":
        return [0x0000000F, 0x0000000A, 0x00000005]
    if register.name.endswith("RING_SIZE"):
        return [0xA5A5A5A5, 0x5A5A5A5A, 0xFFFFFFFF]
    return [0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A]


@cocotb.test()
async def reg_access_types(dut):
    """RW read back, RO and reserved ignore writes, W1C clears, WO reads 0, unmapped gets SLVERR."""
    tb = Top(dut, "reg_access_types", 400_000)
    await tb.start(hold_fe_reset=True)
    header = HEADER
    registers = register_map()
    named = {r.name: r for r in registers}
    errors = []

    async def expect(address, value, label):
        seen, resp = await tb.read(address)
        if resp != OKAY or seen != value:
            errors.append(f"{label}: read 0x{seen:08x} resp {resp}, expected 0x{value:08x}")

    # Ring registers: size first so read indices below it are accepted; enables last
    ordered = sorted((r for r in registers if r.access == "RW"),
                     key=lambda r: (r.name.endswith("RING_CTRL"), not r.name.endswith("RING_SIZE")))
    for register in ordered:
        for pattern in write_patterns(register):
            value = pattern
            if register.name.endswith("RING_READ_INDEX"):
                value = pattern & 0xFFFE
            resp = await tb.write(register.address, value)
            if resp != OKAY:
                errors.append(f"{register.name}: write 0x{value:08x} got response {resp}")
                continue
            await expect(register.address, value & register.writable, f"{register.name} after 0x{value:08x}")
        if register.name.endswith("RING_SIZE"):
            continue
        await tb.write(register.address, register.reset)
    for ring in range(3):
        await tb.write(header.value("BK_RING_CTRL", ring), 0)
        await tb.write(header.value("BK_RING_SIZE", ring), 0)
        await tb.write(header.value("BK_RING_READ_INDEX", ring), 0)

    # Writes refused by their own rule keep the old value
    period = header.value("BK_EPOCH_PERIOD")
    if await tb.write(period, header.value("BK_EPOCH_PERIOD_MIN") - 1) != SLVERR:
        errors.append("EPOCH_PERIOD below 1,024 not refused")
    await expect(period, named["EPOCH_PERIOD"].reset, "EPOCH_PERIOD after a refused write")
    index = header.value("BK_SLOT_STATUS_INDEX")
    await tb.write_ok(index, 3)
    if await tb.write(index, 16) != SLVERR:
        errors.append("SLOT_STATUS_INDEX of 16 not refused at test size")
    await expect(index, 3, "SLOT_STATUS_INDEX after a refused write")
    await tb.write_ok(index, 0)

    # RO, RL and WO registers
    for register in registers:
        if register.access not in ("RO", "RL", "mix"):
            continue
        if register.name == "SAMPLE_LO":
            continue
        resp = await tb.write(register.address, 0xFFFFFFFF)
        if resp != OKAY:
            errors.append(f"{register.name}: write to a read-only register got response {resp}")
        await expect(register.address, register.reset, f"{register.name} after a write")
    for name in ("EVENT_POP", "COMMIT", "JOB_PUSH"):
        await expect(named[name].address, 0, f"{name} read")
    if await tb.write(named["EVENT_POP"].address, 1) != OKAY:
        errors.append("EVENT_POP on an empty queue not OKAY")
    await expect(named["EVENT_WORD0"].address, 0, "EVENT_WORD0 after popping an empty queue")

    # Reserved addresses read 0 and ignore writes
    reserved = [header.value("BK_CFG_FIRST", 7), header.value("BK_CFG_SECOND", 7),
                header.value("BK_SEC_CHIPS", 0, 4) + 4, header.value("BK_SEC_CHIPS", 7, 4) + 12,
                header.value("BK_HISTOGRAM_BASE"), header.value("BK_HISTOGRAM_BASE") + 0x1FC]
    for address in reserved:
        if await tb.write(address, 0xFFFFFFFF) != OKAY:
            errors.append(f"reserved 0x{address:05x}: write not OKAY")
        await expect(address, 0, f"reserved 0x{address:05x}")

    # W1C through a refused commit, and irq from IRQ_STATUS & IRQ_ENABLE
    scratch = header.value("BK_SCRATCH")
    irq_status = header.value("BK_IRQ_STATUS")
    irq_enable = header.value("BK_IRQ_ENABLE")
    commit_status = header.value("BK_COMMIT_STATUS")
    commit_error = header.value("BK_IRQ_COMMIT_ERROR")
    await tb.write_ok(irq_status, 0xFFFFFFFF)
    await expect(irq_status, 0, "IRQ_STATUS after writing ones with nothing set")
    if await tb.write(header.value("BK_COMMIT"), 0x7F) != SLVERR:
        errors.append("commit to slot 127 not refused")
    reason = header.value("BK_COMMIT_REASON_SLOT") << header.value("BK_COMMIT_REASON_SHIFT")
    await expect(commit_status, header.value("BK_COMMIT_STATUS_ERROR") | reason, "COMMIT_STATUS after refusal")
    await expect(irq_status, commit_error, "IRQ_STATUS after a refused commit")
    await expect(header.value("BK_COMMIT_REJECT_COUNT"), 1, "COMMIT_REJECT_COUNT")
    await expect(header.value("BK_IRQ_PENDING"), 0, "IRQ_PENDING with nothing enabled")
    if int(dut.irq.value):
        errors.append("irq high with IRQ_ENABLE 0")
    await tb.write_ok(irq_enable, commit_error)
    await expect(header.value("BK_IRQ_PENDING"), commit_error, "IRQ_PENDING once enabled")
    await ClockCycles(dut.clk, 2)
    if int(dut.irq.value) != 1:
        errors.append("irq low with COMMIT_ERROR set and enabled")
    await tb.write_ok(irq_status, ~commit_error & 0xFFFFFFFF)
    await expect(irq_status, commit_error, "IRQ_STATUS after writing zero to its set bit")
    await tb.write_ok(irq_status, commit_error)
    await expect(irq_status, 0, "IRQ_STATUS after W1C")
    await ClockCycles(dut.clk, 2)
    if int(dut.irq.value) != 0:
        errors.append("irq still high after clearing IRQ_STATUS")
    await tb.write_ok(commit_status, 0)
    value, _ = await tb.read(commit_status)
    if not value & header.value("BK_COMMIT_STATUS_ERROR"):
        errors.append("COMMIT_STATUS.ERROR cleared by writing 0")
    await tb.write_ok(commit_status, header.value("BK_COMMIT_STATUS_ERROR"))
    value, _ = await tb.read(commit_status)
    if value & header.value("BK_COMMIT_STATUS_ERROR"):
        errors.append("COMMIT_STATUS.ERROR not cleared by writing 1")
    await tb.write_ok(irq_enable, 0)

    # Out-of-map accesses, partial strobes and address bits [1:0]
    await tb.write_ok(scratch, 0x600DF00D)
    unmapped = [0x00600, 0x007FC, 0x02400, 0x0F000, 0x18000, 0x80000 | scratch, 0xFFFFC,
                header.value("BK_CODE_WORD", 0, header.value("BK_CODE_WORDS_PER_LANE")),
                header.value("BK_CODE_WORD", 3, 0) + 0x1FFC]
    for address in unmapped:
        value, resp = await tb.read(address)
        if resp != SLVERR or value != 0:
            errors.append(f"unmapped read 0x{address:05x}: 0x{value:08x} resp {resp}, expected 0 SLVERR")
        resp = await tb.write(address, 0xDEADBEEF)
        if resp != SLVERR:
            errors.append(f"unmapped write 0x{address:05x}: resp {resp}, expected SLVERR")
    await expect(scratch, 0x600DF00D, "SCRATCH after unmapped writes")
    response = await tb.axil.write(scratch, b"\x11\x22")
    if int(response.resp) != SLVERR:
        errors.append(f"write with strobes 0011: resp {int(response.resp)}, expected SLVERR")
    await expect(scratch, 0x600DF00D, "SCRATCH after a partial-strobe write")

    # Code RAM words read back
    for lane, word in ((0, 0), (1, 517), (3, header.value("BK_CODE_WORDS_PER_LANE") - 1)):
        address = header.value("BK_CODE_WORD", lane, word)
        pattern = (0x9E3779B9 * (lane * 2048 + word + 1)) & 0xFFFFFFFF
        await tb.write_ok(address, pattern)
        await expect(address, pattern, f"code RAM lane {lane} word {word}")
    finish(tb, errors)


@cocotb.test()
async def sample_index(dut):
    """SAMPLE_LO returns the frame index of its cycle and latches SAMPLE_HI."""
    tb = Top(dut, "sample_index", 60_000)
    await tb.start()
    header = HEADER
    fe = dut.dut.u_fe
    errors = []

    def frame_index():
        return (as_int(fe.frame.value) >> 34) & ((1 << 48) - 1)

    await expect_value(tb, header.value("BK_SAMPLE_HI"), 0, errors, "SAMPLE_HI after reset")
    previous = -1
    for _ in range(20):
        await ClockCycles(dut.clk, random.randrange(1, 200))
        before = frame_index()
        value = await tb.read_ok(header.value("BK_SAMPLE_LO"))
        after = frame_index()
        if not before <= value <= after:
            errors.append(f"SAMPLE_LO {value} outside the frame indices {before}..{after} of the access")
        if value < previous:
            errors.append(f"SAMPLE_LO went back from {previous} to {value}")
        previous = value
        await expect_value(tb, header.value("BK_SAMPLE_HI"), 0, errors, "SAMPLE_HI after SAMPLE_LO")

    release = await tb.core_reset(10)
    await ClockCycles(dut.clk, 8)
    value = await tb.read_ok(header.value("BK_SAMPLE_LO"))
    elapsed = (get_sim_time("ps") - release) // (FRAME_CYCLES * CORE_PS) + 1
    if value > elapsed:
        errors.append(f"SAMPLE_LO {value} after core reset, only {elapsed} frames have started")
    finish(tb, errors)


async def expect_value(tb, address, expected, errors, label):
    value, resp = await tb.read(address)
    if resp != OKAY or value != expected:
        errors.append(f"{label}: 0x{value:08x} resp {resp}, expected 0x{expected:08x}")


@cocotb.test()
async def dc_removal(dut):
    """DC removal with non-zero shifts, across gaps and shift changes, matches the model bit for bit."""
    tb = Top(dut, "dc_removal", 200_000)
    await tb.start()
    header = HEADER
    control = header.value("BK_INGRESS_CTRL")
    errors = []
    rng = np.random.default_rng(random.getrandbits(32))
    offsets = np.array([[1.5, -2.0], [0.7, -0.3], [-3.2, 2.6], [0.0, 4.1]])
    model = ingress.DcRemoval()

    for shift, count, gaps in ((4, 1200, ((300, 1), (500, 30))), (2, 600, ((100, 3),)),
                               (0, 300, ()), (7, 900, ((10, 1),))):
        await tb.write_ok(control, shift)
        noise = rng.normal(0.0, 2.0, size=(4, count, 2)) + offsets[:, None, :]
        iq = np.clip(np.rint(noise), -8, 7).astype(np.int8)
        valid = np.ones(count, dtype=bool)
        for start, length in gaps:
            valid[start:start + length] = False
        valid[0] = True
        words = ingress.pack_streams(iq)
        model.shift = shift
        expected = [model.step_word(not v, int(w)) for v, w in zip(valid, words)]
        expected_blank = [not v for v in valid]

        await tb.play(valid, words)
        await tb.wait_player()
        await tb.frames(30)
        frames = tb.monitor.since(tb.player_start_time)
        data = [n for n, f in enumerate(frames) if not f.blank]
        if not data:
            errors.append(f"shift {shift}: no data frames")
            continue
        region = frames[data[0]:data[0] + count]
        mismatches = 0
        for offset, frame in enumerate(region):
            if frame.blank != expected_blank[offset] or frame.word != expected[offset]:
                mismatches += 1
                if mismatches <= 5:
                    errors.append(f"shift {shift}, sample {offset}: expected blank={int(expected_blank[offset])} "
                                  f"{expected[offset]:08x}, seen blank={int(frame.blank)} {frame.word:08x}")
        if len(region) != count:
            errors.append(f"shift {shift}: {len(region)} frames for {count} samples")
        if mismatches > 5:
            errors.append(f"shift {shift}: {mismatches} mismatching frames in all")
    finish(tb, errors)


@cocotb.test()
async def random_init(dut):
    """From random initial state the design leaves reset clean: no X, index 0, counters 0, registers reset."""
    tb = Top(dut, "random_init", 60_000)
    errors = []
    if "verilator+rand+reset+2" not in cocotb.plusargs:
        errors.append("simulation not started with +verilator+rand+reset+2, so the state was not random")

    await tb.start(during_reset=lambda: check_held_in_reset(dut, 20, errors, "reset from random state"))
    valid, words = numbered_stream(400)
    frames, mapping, unknown = await run_stream(tb, valid, words)
    head = tb.monitor.frames[0]
    if head.index != 0:
        errors.append(f"first frame index {head.index}")
    if (head.underflow_count, head.overflow_count, head.gap_count) != (0, 0, 0):
        errors.append("counters not 0 in the first frame")
    entries = [m for m in mapping if m is not None]
    if entries != list(range(len(words))):
        errors.append("stream after a reset from random state did not come through intact")
    errors += [f"frame {f.index} carries {f.word:08x}, which was never sent" for f in unknown]
    check_frame_timing(tb.monitor.frames, errors)

    named = {r.name: r for r in register_map()}
    for name in ("ID", "VERSION", "BUILD_CONFIG", "CONTROL", "INGRESS_CTRL", "IRQ_ENABLE",
                 "UNDERFLOW_COUNT", "OVERFLOW_COUNT", "EPOCH_PERIOD", "DMA_CTRL", "COMMIT_STATUS"):
        await expect_value(tb, named[name].address, named[name].reset, errors, name)
    # Gap entries popped after the stream set FE_GAP and queue an FE_GAP event, which sets EVENT
    gaps, _ = await tb.read(HEADER.value("BK_GAP_COUNT"))
    gap_bits = HEADER.value("BK_IRQ_FE_GAP") | HEADER.value("BK_IRQ_EVENT") if gaps else 0
    await expect_value(tb, named["IRQ_STATUS"].address, named["IRQ_STATUS"].reset | gap_bits, errors,
                       "IRQ_STATUS")
    if int(dut.irq.value) != 0:
        errors.append("irq high after reset")
    finish(tb, errors)


# Slot status


def core_cycle():
    return int(get_sim_time("ps")) // CORE_PS


class DumpWatch:
    """Core cycles in which u_corr raises dump_valid and in which a dump is taken."""

    def __init__(self, dut):
        self.corr = dut.dut.u_corr
        self.rises = []
        self.taken = []
        self.task = cocotb.start_soon(self._run(dut.clk))

    async def _run(self, clock):
        before = False
        while True:
            await RisingEdge(clock)
            await ReadOnly()
            valid, ready = self.corr.dump_valid.value, self.corr.dump_ready.value
            if not (valid.is_resolvable and ready.is_resolvable):
                before = False
                continue
            now = bool(int(valid))
            if now and not before:
                self.rises.append(core_cycle())
            if now and int(ready):
                self.taken.append(core_cycle())
            before = now and not int(ready)

    async def next_taken(self, clock, after, limit_cycles):
        for _ in range(limit_cycles):
            found = [cycle for cycle in self.taken if cycle > after]
            if found:
                return found[0]
            await RisingEdge(clock)
        return None

    def stop(self):
        self.task.cancel()


def expected_status(role, generation, config_pending=False, restart_pending=False):
    return ((role << HEADER.value("BK_SLOT_ROLE_SHIFT")) | (generation << HEADER.value("BK_SLOT_GENERATION_SHIFT"))
            | (HEADER.value("BK_SLOT_CONFIG_PENDING") if config_pending else 0)
            | (HEADER.value("BK_SLOT_RESTART_PENDING") if restart_pending else 0))


@cocotb.test()
async def slot_status_pending(dut):
    """RESTART_PENDING holds until the apply sample, CONFIG_PENDING of a running slot until its dump."""
    tb = Top(dut, "slot_status_pending", 150_000)
    await tb.start(hold_fe_reset=True)
    header = HEADER
    errors = []
    slot = 5
    single = header.value("BK_ROLE_SINGLE")
    off = header.value("BK_ROLE_OFF")
    state_word = header.value("BK_SLOT_STATUS_STATE")
    sample_lo = header.value("BK_SAMPLE_LO")
    config_pending = header.value("BK_SLOT_CONFIG_PENDING")
    restart_pending = header.value("BK_SLOT_RESTART_PENDING")
    shown = (header.value("BK_SLOT_ROLE_MASK") | header.value("BK_SLOT_GENERATION_MASK") | config_pending
             | restart_pending)
    dumps = DumpWatch(dut)

    async def status(label, expected, mask=0xFFFFFFFF):
        value = await tb.read_ok(state_word)
        if value & mask != expected & mask:
            errors.append(f"{label}: SLOT_STATUS_STATE 0x{value:08x}, expected 0x{expected & mask:08x} "
                          f"under mask 0x{mask:08x}")
        return value

    async def bracketed():
        before = await tb.read_ok(sample_lo)
        value = await tb.read_ok(state_word)
        after = await tb.read_ok(sample_lo)
        return before, value, after

    async def commit(apply_index, start):
        await tb.write_ok(header.value("BK_APPLY_INDEX_LO"), apply_index & 0xFFFFFFFF)
        await tb.write_ok(header.value("BK_APPLY_INDEX_HI"), apply_index >> 32)
        command = slot | (header.value("BK_COMMIT_START") if start else 0)
        await tb.write_ok(header.value("BK_COMMIT"), command)
        return core_cycle()

    await tb.write_ok(header.value("BK_SLOT_STATUS_INDEX"), slot)
    await status("after reset", 0)

    # A single on a 300-chip Gold code at half a chip per sample, which dumps every 600 samples
    mode = ((single << header.value("BK_MODE_ROLE_SHIFT")) | header.value("BK_MODE_CODE_SRC_GOLD")
            | (300 << header.value("BK_MODE_CODE_LENGTH_SHIFT")))
    words = {
        "BK_CFG_MODE": mode,
        "BK_CFG_LFSR": (1 << header.value("BK_LFSR_INIT1_SHIFT")) | (1 << header.value("BK_LFSR_INIT2_SHIFT")),
        "BK_CFG_TRACK": (1 << header.value("BK_TRACK_PERIODS_SHIFT")) | (8 << header.value("BK_TRACK_SPACING_SHIFT")),
        "BK_CFG_LOOP": 0,
        "BK_CFG_CARR_FREQ": 0x0123_4567,
        "BK_CFG_CODE_RATE": 0x8000_0000,
        "BK_CFG_REL_FREQ": 0,
    }
    for name, value in words.items():
        await tb.write_ok(header.value("BK_CFG_FIRST", header.value(name)), value)

    # The slot takes its config at once and waits idle for a restart far ahead
    now = await tb.read_ok(sample_lo)
    first_apply = now + 300
    await commit(first_apply, start=True)
    await status("just after the first START commit", expected_status(single, 1, restart_pending=True),
                 header.value("BK_SLOT_GENERATION_MASK") | restart_pending)
    await tb.frames(2)
    await status("idle slot with a restart waiting", expected_status(single, 1, restart_pending=True))

    # A second START commit replaces the waiting restart and keeps its generation
    await tb.write_ok(header.value("BK_CFG_FIRST", header.value("BK_CFG_CARR_FREQ")), 0x0765_4321)
    now = await tb.read_ok(sample_lo)
    second_apply = now + 500
    await commit(second_apply, start=True)
    await tb.frames(2)
    await status("after the replacing START commit", expected_status(single, 1, restart_pending=True))

    between = after_apply = 0
    for _ in range(3000):
        before, value, after = await bracketed()
        if after < second_apply:
            if value != expected_status(single, 1, restart_pending=True):
                errors.append(f"samples {before}..{after}, restart due at {second_apply}: "
                              f"SLOT_STATUS_STATE 0x{value:08x}")
            if before > first_apply:
                between += 1
        elif before > second_apply:
            if value & shown != expected_status(single, 1):
                errors.append(f"samples {before}..{after}, restart due at {second_apply}: "
                              f"SLOT_STATUS_STATE 0x{value:08x}")
            after_apply += 1
            if after_apply == 3:
                break
        await tb.frames(5)
    if not between:
        errors.append("no status read fell between the replaced and the standing apply sample")
    if after_apply < 3:
        errors.append(f"only {after_apply} status reads after the apply sample {second_apply}")

    # A running slot takes a commit without START at its next dump, after the dump
    previous = await dumps.next_taken(dut.clk, core_cycle() - 1, 800 * FRAME_CYCLES)
    if previous is None:
        errors.append("the running slot did not dump within 800 samples")
        dumps.stop()
        finish(tb, errors)
        return
    await tb.write_ok(header.value("BK_CFG_FIRST", header.value("BK_CFG_MODE")), off)
    committed = await commit(0, start=False)
    reads = []
    while True:
        start = core_cycle()
        value = await tb.read_ok(state_word)
        reads.append((start, core_cycle(), value))
        applied = [cycle for cycle in dumps.taken if cycle > committed]
        if applied and len([read for read in reads if read[0] > applied[0]]) >= 2:
            break
        if core_cycle() - committed > 800 * FRAME_CYCLES:
            errors.append("no dump within 800 samples of the commit to the running slot")
            break
        await ClockCycles(dut.clk, 100)
    rises = [cycle for cycle in dumps.rises if cycle > committed]
    applied = [cycle for cycle in dumps.taken if cycle > committed]
    if rises and applied:
        # The visit's flag update lands 6 cycles before dump_valid rises, so only reads that end
        # 8 cycles before the rise are sure to see the commit still waiting.
        waiting = [value for _, end, value in reads if end < rises[0] - 8]
        done = [value for start, _, value in reads if start > applied[0]]
        dut._log.info(f"{between} reads between the apply samples, {len(waiting)} before the dump that "
                      f"applies the commit and {len(done)} after it")
        if len(waiting) < 3:
            errors.append(f"only {len(waiting)} status reads before the dump that applies the commit")
        for value in waiting:
            if value & shown != expected_status(single, 1, config_pending=True):
                errors.append(f"commit waiting for the dump at cycle {rises[0]}: SLOT_STATUS_STATE 0x{value:08x}")
        for value in done:
            if value != expected_status(off, 1):
                errors.append(f"after the dump at cycle {applied[0]}: SLOT_STATUS_STATE 0x{value:08x}")

        # Turned OFF at that dump, so it never dumps again
        await tb.frames(700)
        later = [cycle for cycle in dumps.taken if cycle > applied[0]]
        if later:
            errors.append(f"{len(later)} dumps after the slot was committed OFF")
    dumps.stop()
    finish(tb, errors)


# Host port at the pins

SLOTS = 16


def host_rules():
    return host_port.RegisterRules(SLOTS)


def global_registers():
    return [HEADER.value(f"BK_{name}") for name in
            ("CONTROL", "SCRATCH", "INGRESS_CTRL", "BLANK_CTRL", "INGRESS_WINDOW", "BLANK_HOLD", "IRQ_ENABLE",
             "EPOCH_NEXT_LO", "EPOCH_NEXT_HI", "EPOCH_PERIOD", "EPOCH_CTRL")]


def other_writable():
    return [HEADER.value("BK_DMA_CTRL"), HEADER.value("BK_RING_BASE_LO", 1), HEADER.value("BK_RING_SIZE", 2),
            HEADER.value("BK_CFG_FIRST", 0), HEADER.value("BK_CFG_SECOND", 5), HEADER.value("BK_APPLY_INDEX_HI"),
            HEADER.value("BK_JOB_HYP"), HEADER.value("BK_REACQ_BINS"), HEADER.value("BK_SLOT_STATUS_INDEX"),
            HEADER.value("BK_TAP_LENGTH", 9), HEADER.value("BK_SEC_LENGTH", 3), HEADER.value("BK_COEF", 7, 15),
            HEADER.value("BK_PARTNER", 55), HEADER.value("BK_CODE_WORD", 2, 1791)]


def value_for(rng, address):
    """Random data, with refused values of EPOCH_PERIOD and SLOT_STATUS_INDEX about half the time."""
    if address == HEADER.value("BK_EPOCH_PERIOD"):
        return rng.randrange(0, 2048) if rng.random() < 0.5 else rng.getrandbits(32)
    if address == HEADER.value("BK_SLOT_STATUS_INDEX"):
        return rng.getrandbits(25) << 7 | rng.randrange(0, 2 * SLOTS)
    return rng.getrandbits(32)


@cocotb.test()
async def axil_write_read_same_cycle(dut):
    """A write and a read of one register waiting in the same cycle: the read returns the written value."""
    tb = Top(dut, "axil_write_read_same_cycle", 60_000)
    await tb.start(axil=False, hold_fe_reset=True)
    port = host_port.HostPort(dut)
    port.idle()
    rules = host_rules()
    rng = random.Random(random.getrandbits(32))
    stored = {}
    errors = []
    code_word = HEADER.value("BK_CODE_WORD", 2, 1791)
    await port.write(code_word, 0)
    stored[code_word] = 0

    # AW, W and AR offsets from the cycle in which all three are first up, and the bready pattern
    variants = [((0, 0, 0), None), ((-1, 0, 0), None), ((-4, 0, 0), None), ((0, -1, 0), None),
                ((0, -4, 0), None), ((-3, -1, 0), None), ((0, 0, 1), None), ((0, 0, 3), None),
                ((0, 0, 0), 40)]
    checked = 0
    for address in global_registers() + other_writable():
        for (aw_offset, w_offset, ar_offset), hold in variants:
            base = port.cycle + 8
            write = host_port.Write(address, value_for(rng, address), aw_at=base + aw_offset, w_at=base + w_offset)
            read = host_port.Read(address, ar_at=base + ar_offset)
            bready = host_port.always if hold is None else (lambda cycle, until=base + hold: cycle > until)
            log = await port.run([write], [read], bready=bready)
            errors += log.errors
            host_port.check_order_rules([write], [read], rules, stored, errors, strict=True)
            checked += 1

    # A write refused for its strobes, with a read in its cycle
    scratch = HEADER.value("BK_SCRATCH")
    for strobe in (0x0, 0x1, 0x7, 0xE):
        base = port.cycle + 8
        write = host_port.Write(scratch, rng.getrandbits(32), strobe, base, base)
        read = host_port.Read(scratch, base)
        errors += (await port.run([write], [read])).errors
        host_port.check_order_rules([write], [read], rules, stored, errors, strict=True)
        checked += 1

    dut._log.info(f"{checked} same-cycle write and read pairs")
    finish(tb, errors)


@cocotb.test()
async def axil_random_traffic(dut):
    """Overlapping reads and writes with random gaps on every channel and long-held responses."""
    tb = Top(dut, "axil_random_traffic", 400_000)
    await tb.start(axil=False, hold_fe_reset=True)
    port = host_port.HostPort(dut)
    port.idle()
    rules = host_rules()
    rng = random.Random(random.getrandbits(32))
    stored = {}
    errors = []

    # Read-only, reserved and unmapped words beside the writable ones
    writable = global_registers() + other_writable()
    fixed = [HEADER.value("BK_ID"), HEADER.value("BK_BUILD_CONFIG"), HEADER.value("BK_CFG_FIRST", 7),
             HEADER.value("BK_PARTNER", 60), 0x00018, 0x00468, 0x02400, 0x11C00]
    for address in writable:
        if rules.rule(address).kind == "code":
            await port.write(address, 0x5A5A0F0F)
            stored[address] = 0x5A5A0F0F

    reads_done = writes_done = overlaps = 0
    for batch in range(24):
        chosen = rng.sample(writable, 4) + rng.sample(fixed, 2)
        back_to_back = batch % 4 == 3
        writes, reads = [], []
        time = port.cycle + 4
        for _ in range(rng.randint(20, 40)):
            time += 0 if back_to_back or rng.random() < 0.3 else rng.randint(1, 12)
            address = rng.choice(chosen) | rng.randrange(4)
            strobe = rng.choice((0x1, 0x3, 0xC, 0x0)) if rng.random() < 0.08 else 0xF
            spread = 0 if back_to_back else 4
            writes.append(host_port.Write(address, value_for(rng, address & ~3), strobe,
                                          time + rng.randint(0, spread), time + rng.randint(0, spread)))
        time = port.cycle + 4
        for _ in range(rng.randint(20, 40)):
            time += 0 if back_to_back or rng.random() < 0.3 else rng.randint(1, 12)
            reads.append(host_port.Read(rng.choice(chosen) | rng.randrange(4), time))
        if back_to_back:
            bready = rready = host_port.always
        else:
            bready = host_port.ReadyPattern(rng)
            rready = host_port.ReadyPattern(rng)
        log = await port.run(writes, reads, bready=bready, rready=rready, limit=20_000)
        errors += [f"batch {batch}: {text}" for text in log.errors]
        before = len(errors)
        host_port.check_order_rules(writes, reads, rules, stored, errors, strict=True)
        errors[before:] = [f"batch {batch}: {text}" for text in errors[before:]]
        reads_done += len(reads)
        writes_done += len(writes)
        if log.errors:
            break
        overlaps += sum(1 for read in reads for write in writes
                        if write.address & ~3 == read.address & ~3 and write.present <= read.r_first
                        and write.b_first >= read.ar_offer)

    # Final values, one read at a time
    for address in writable + fixed:
        value, resp = await port.read(address)
        want = stored.get(address, rules.initial(address))
        if value != want or resp != rules.read_response(address):
            errors.append(f"final read 0x{address:05x}: 0x{value:08x} resp {resp}, expected 0x{want:08x} resp "
                          f"{rules.read_response(address)}")
    dut._log.info(f"{writes_done} writes and {reads_done} reads, {overlaps} reads overlapping a write of their "
                  f"address")
    if overlaps < 50:
        errors.append(f"only {overlaps} reads overlapped a write of their address, too few to test the order")
    finish(tb, errors)


def decode_addresses():
    """Every word of the register windows, the edges of each code RAM, and a sample of the gaps."""
    register_words = list(range(0x00000, 0x02400, 4))
    gaps = sorted(set(range(0x02400, 0x10000, 0x100)) | {0x02404, 0x0FFFC} | set(range(0x18000, 0x100000, 0x4000))
                  | {0x18004, 0xFFFFC})
    code = []
    for lane_number in range(4):
        words = HEADER.value("BK_CODE_WORDS_PER_LANE")
        code += [HEADER.value("BK_CODE_WORD", lane_number, word) for word in (0, 1, words - 2, words - 1)]
        spare = sorted({words, words + 1, 2046, 2047} | set(range(words, 2048, 16)))
        code += [HEADER.value("BK_CODE_WORD", lane_number, word) for word in spare]
    return register_words, code, gaps


@cocotb.test()
async def axil_address_decode(dut):
    """Every word of the register windows answers as the map says, and writes outside it change nothing."""
    tb = Top(dut, "axil_address_decode", 200_000)
    await tb.start(axil=False, hold_fe_reset=True)
    port = host_port.HostPort(dut)
    port.idle()
    rules = host_rules()
    errors = []
    register_words, code, gaps = decode_addresses()
    moving = {HEADER.value("BK_SAMPLE_LO")}
    stored = {}

    async def sweep(addresses, label):
        reads = [host_port.Read(address, 0) for address in addresses if address not in moving]
        log = await port.run([], reads)
        errors.extend(f"{label}: {text}" for text in log.errors)
        before = len(errors)
        host_port.check_order_rules([], reads, rules, stored, errors)
        errors[before:] = [f"{label}: {text}" for text in errors[before:]]

    async def write_all(addresses, label):
        writes = [host_port.Write(address, data, aw_at=0, w_at=0) for address, data in addresses]
        log = await port.run(writes, [])
        errors.extend(f"{label}: {text}" for text in log.errors)
        before = len(errors)
        host_port.check_order_rules(writes, [], rules, stored, errors)
        errors[before:] = [f"{label}: {text}" for text in errors[before:]]

    # Code RAM words at each end of each lane get known contents first
    edges = [address for address in code if rules.rule(address).kind == "code"]
    await write_all([(address, 0x0F1E2D3C ^ address) for address in edges], "code RAM edges")

    await sweep(register_words + code + gaps, "first sweep")
    outside = [address for address in register_words + code + gaps
               if rules.rule(address).kind in ("unmapped", "reserved")]
    await write_all([(address, 0xFFFFFFFF) for address in outside], "writes outside the map")
    await sweep(register_words + code + gaps, "sweep after the writes")
    dut._log.info(f"{len(register_words) + len(code) + len(gaps)} addresses read twice, {len(outside)} written "
                  f"outside the map")
    finish(tb, errors)


# DMA master at the pins

RING_BASE = 0x4_0000
RING_SIZE = 128
EPOCH_PERIOD = 1024


def single_config(rng, slot):
    return lane.SlotConfig(role=lane.ROLE_SINGLE, code_src=lane.CODE_SRC_GOLD, code_index=0,
                           code_length=rng.randrange(100, 1024), lfsr1_init=rng.randrange(1, 1024),
                           lfsr2_init=rng.randrange(1, 1024), periods=rng.randrange(1, 4), spacing=8,
                           carr_freq=wrap_signed(rng.getrandbits(32) >> 4, 32),
                           code_rate=rng.randrange(0x1000_0000, 0x8000_0000))


@cocotb.test()
async def dma_records_backpressure(dut):
    """Measurement records of 16 running singles through random and long pauses on AW, W and B."""
    tb = Top(dut, "dma_records_backpressure", 200_000)
    await tb.start(hold_fe_reset=True)
    rng = random.Random(random.getrandbits(32))
    errors = []
    monitor = host_port.DmaMonitor(dut, CORE_PS)

    def cycle_now():
        return int(get_sim_time("ps")) // CORE_PS

    def frame_cycle(index):
        # Frame 0 starts at the third clk edge after rst_n rises
        return (tb.release_time + CORE_PS // 2 + (2 + FRAME_CYCLES * index) * CORE_PS) // CORE_PS

    # Tables, DMA attributes and ring 0
    model = chain.ChainModel(4, FRAME_CYCLES)
    await tb.write_ok(HEADER.value("BK_TAP_LENGTH", 0), 10)
    await tb.write_ok(HEADER.value("BK_TAP_TAPS1", 0), 0x204)
    await tb.write_ok(HEADER.value("BK_TAP_TAPS2", 0), 0x3A6)
    model.set_tap(0, 10, 0x204, 0x3A6)
    cache, prot = 0xA, 0x5
    await tb.write_ok(HEADER.value("BK_DMA_CTRL"), cache | prot << 4)
    await tb.write_ok(HEADER.value("BK_RING_BASE_LO", 0), RING_BASE & 0xFFFF_FFC0)
    await tb.write_ok(HEADER.value("BK_RING_BASE_HI", 0), RING_BASE >> 32)
    await tb.write_ok(HEADER.value("BK_RING_SIZE", 0), RING_SIZE)
    await tb.write_ok(HEADER.value("BK_RING_CTRL", 0), HEADER.value("BK_RING_CTRL_ENABLE"))

    # Sixteen singles started well ahead, so the cycle each commit is taken does not matter to the model
    now = await tb.read_ok(HEADER.value("BK_SAMPLE_LO"))
    apply_index = now + 1200
    for slot in range(SLOTS):
        config = single_config(rng, slot)
        for word, value in enumerate(config_words(config)):
            await tb.write_ok(HEADER.value("BK_CFG_FIRST", word), value)
        await tb.write_ok(HEADER.value("BK_APPLY_INDEX_LO"), apply_index + slot)
        await tb.write_ok(HEADER.value("BK_APPLY_INDEX_HI"), 0)
        await tb.write_ok(HEADER.value("BK_COMMIT"), slot | HEADER.value("BK_COMMIT_START"))
        model.commit(cycle_now(), slot, 0, 1, apply_index + slot, config)

    epochs = 5
    first_epoch = apply_index + 700
    await tb.write_ok(HEADER.value("BK_EPOCH_NEXT_LO"), first_epoch)
    await tb.write_ok(HEADER.value("BK_EPOCH_NEXT_HI"), 0)
    await tb.write_ok(HEADER.value("BK_EPOCH_PERIOD"), EPOCH_PERIOD)
    await tb.write_ok(HEADER.value("BK_EPOCH_CTRL"), HEADER.value("BK_EPOCH_CTRL_ENABLE"))
    last_epoch = first_epoch + (epochs - 1) * EPOCH_PERIOD
    model.plan_epochs(first_epoch, EPOCH_PERIOD, last_epoch)

    # Pauses on every channel, with long holds of AWREADY so beats must go out while their address waits
    tb.ram.aw_channel.set_pause_generator(host_port.pause_pattern(rng, 0.5, 0.02, (20, 60)))
    tb.ram.w_channel.set_pause_generator(host_port.pause_pattern(rng, 0.5, 0.01, (20, 60)))
    tb.ram.b_channel.set_pause_generator(host_port.pause_pattern(rng, 0.5, 0.02, (20, 90)))

    # The write index seen during traffic lies between the responses before and after the read
    index_reads = 0
    while True:
        now = await tb.read_ok(HEADER.value("BK_SAMPLE_LO"))
        if now > last_epoch + 400 and len(monitor.responses) >= len(monitor.bursts):
            break
        await ClockCycles(dut.clk, rng.randrange(20, 200))
        start = cycle_now()
        index = await tb.read_ok(HEADER.value("BK_RING_WRITE_INDEX", 0))
        outstanding = await tb.read_ok(HEADER.value("BK_DMA_STATUS"))
        low = sum(1 for cycle in monitor.responses if cycle < start - 2)
        high = len(monitor.responses)
        if not low <= index <= high:
            errors.append(f"RING_WRITE_INDEX {index} read over cycles {start} to {cycle_now()}, with {low} to "
                          f"{high} write responses taken")
        if outstanding > host_port.DmaMonitor.LIMIT:
            errors.append(f"DMA_STATUS {outstanding}")
        index_reads += 1
    monitor.stop()

    # Model over the same frames, all blank because the fe side is held in reset
    for index in range(now + 1):
        model.frame(index, frame_cycle(index), ((0, 0),) * 4, True)
    expected = [record for record in model.records if record.index <= last_epoch]

    errors += monitor.errors
    found = [records.bytes_to_words(tb.ram.read(RING_BASE + 64 * n, 64)) for n in range(len(monitor.bursts))]
    errors += compare_records(found, expected, now)
    if len(monitor.bursts) != len(expected):
        errors.append(f"{len(monitor.bursts)} bursts for {len(expected)} records")
    for number, burst in enumerate(monitor.bursts):
        want = {"awid": 0, "awaddr": RING_BASE + 64 * (number % RING_SIZE), "awlen": 7, "awsize": 3,
                "awburst": 1, "awlock": 0, "awcache": cache, "awprot": prot}
        if burst.fields != want:
            errors.append(f"burst {number}: {burst.fields}, expected {want}")
    for name, want in (("RING_WRITE_INDEX", len(expected) % RING_SIZE), ("RING_DROP_COUNT", 0),
                       ("RING_STATUS", 0)):
        value = await tb.read_ok(HEADER.value(f"BK_{name}", 0))
        if value != want:
            errors.append(f"{name} reads {value}, expected {want}")
    for name in ("DMA_STATUS", "EPOCH_SKIP_COUNT"):
        value = await tb.read_ok(HEADER.value(f"BK_{name}"))
        if value:
            errors.append(f"{name} reads {value}, expected 0")

    # Disabling keeps the write index, and enabling again clears both indices
    await tb.write_ok(HEADER.value("BK_RING_READ_INDEX", 0), len(expected) // 2)
    await tb.write_ok(HEADER.value("BK_RING_CTRL", 0), 0)
    for name, want in (("RING_WRITE_INDEX", len(expected) % RING_SIZE), ("RING_READ_INDEX", len(expected) // 2)):
        value = await tb.read_ok(HEADER.value(f"BK_{name}", 0))
        if value != want:
            errors.append(f"{name} reads {value} after the disable, expected {want}")
    await tb.write_ok(HEADER.value("BK_RING_CTRL", 0), HEADER.value("BK_RING_CTRL_ENABLE"))
    for name in ("RING_WRITE_INDEX", "RING_READ_INDEX"):
        value = await tb.read_ok(HEADER.value(f"BK_{name}", 0))
        if value:
            errors.append(f"{name} reads {value} after the ring was enabled again, expected 0")

    # The pauses must have reached the cases the rules are about
    dut._log.info(f"{len(monitor.bursts)} bursts, at most {monitor.most_outstanding} outstanding, "
                  f"{monitor.aw_waits} cycles of AW waiting, {monitor.beats_while_aw_waits} beats taken while "
                  f"their address waited, {index_reads} write index reads")
    if monitor.most_outstanding < host_port.DmaMonitor.LIMIT:
        errors.append(f"at most {monitor.most_outstanding} bursts were outstanding, the limit was not reached")
    if monitor.beats_while_aw_waits < 8:
        errors.append("too few beats went out while their address waited")
    tb.dma_writes = 0
    finish(tb, errors)


@cocotb.test()
async def ring_registers_enabled(dut):
    """An enabled ring refuses base and size writes, enabling clears both indices, and FULL follows them."""
    tb = Top(dut, "ring_registers_enabled", 60_000)
    await tb.start(hold_fe_reset=True)
    rng = random.Random(random.getrandbits(32))
    errors = []
    full = HEADER.value("BK_RING_STATUS_FULL")
    enable = HEADER.value("BK_RING_CTRL_ENABLE")

    def ring_reg(name, ring):
        return HEADER.value(f"BK_RING_{name}", ring)

    async def expect(address, value, label):
        seen, resp = await tb.read(address)
        if (seen, resp) != (value, OKAY):
            errors.append(f"{label}: 0x{seen:08x} resp {resp}, expected 0x{value:08x}")

    async def expect_write(address, value, response, label):
        resp = await tb.write(address, value)
        if resp != response:
            errors.append(f"{label}: write 0x{value:08x} answered {resp}, expected {response}")

    async def expect_full(ring, size, read_index, label):
        # FULL comes from the registers alone, and no burst is in flight here
        want = size < 2 or (0 + 1) % size == read_index
        status, _ = await tb.read(ring_reg("STATUS", ring))
        if bool(status & full) != want:
            errors.append(f"ring {ring} {label}: RING_STATUS 0x{status:08x} with size {size}, read index "
                          f"{read_index}")

    for ring in range(3):
        other = (ring + 1) % 3
        base_lo = rng.getrandbits(32) & HEADER.value("BK_RING_BASE_LO_MASK")
        base_hi = rng.getrandbits(8)
        size = rng.randrange(20, 1000)

        # Set up while disabled
        await expect_write(ring_reg("BASE_LO", ring), base_lo | 0x3F, OKAY, f"ring {ring} BASE_LO")
        await expect(ring_reg("BASE_LO", ring), base_lo, f"ring {ring} BASE_LO")
        await expect_write(ring_reg("BASE_HI", ring), 0xFFFF_FF00 | base_hi, OKAY, f"ring {ring} BASE_HI")
        await expect(ring_reg("BASE_HI", ring), base_hi, f"ring {ring} BASE_HI")
        await expect_write(ring_reg("SIZE", ring), size, OKAY, f"ring {ring} SIZE")
        for read_index in (0, 1, 2, size - 1):
            await expect_write(ring_reg("READ_INDEX", ring), read_index, OKAY, f"ring {ring} READ_INDEX")
            await expect_full(ring, size, read_index, "disabled")

        # Enabling clears the read index, and the write index stays 0 with no records
        await expect_write(ring_reg("CTRL", ring), enable, OKAY, f"ring {ring} CTRL")
        await expect(ring_reg("READ_INDEX", ring), 0, f"ring {ring} READ_INDEX after the enable")
        await expect(ring_reg("WRITE_INDEX", ring), 0, f"ring {ring} WRITE_INDEX after the enable")
        await expect_full(ring, size, 0, "enabled")

        # Base and size refused while enabled, even with the values they hold
        for name, value, held in (("BASE_LO", base_lo ^ 0x40, base_lo), ("BASE_LO", base_lo, base_lo),
                                  ("BASE_HI", base_hi ^ 1, base_hi), ("SIZE", size + 1, size),
                                  ("SIZE", size, size), ("SIZE", 1, size)):
            await expect_write(ring_reg(name, ring), value, SLVERR, f"ring {ring} {name} while enabled")
            await expect(ring_reg(name, ring), held, f"ring {ring} {name} after a refused write")

        # The read index and the other rings stay writable
        for value in (size - 1, size, 0xFFFF_0000 | 1, size + 7):
            outcome = regs.ring_read_index_write(value, size)
            await expect_write(ring_reg("READ_INDEX", ring), value, OKAY if outcome.accepted else SLVERR,
                               f"ring {ring} READ_INDEX while enabled")
            if outcome.accepted:
                held_index = outcome.stored
            await expect(ring_reg("READ_INDEX", ring), held_index, f"ring {ring} READ_INDEX")
            await expect_full(ring, size, held_index, "enabled")
        other_base = rng.getrandbits(32) & HEADER.value("BK_RING_BASE_LO_MASK")
        await expect_write(ring_reg("BASE_LO", other), other_base, OKAY, f"ring {other} BASE_LO beside ring {ring}")
        await expect(ring_reg("BASE_LO", other), other_base, f"ring {other} BASE_LO")

        # Disabling keeps the indices and lets base and size be written again
        await expect_write(ring_reg("CTRL", ring), 0, OKAY, f"ring {ring} CTRL")
        await expect(ring_reg("READ_INDEX", ring), held_index, f"ring {ring} READ_INDEX after the disable")
        await expect_write(ring_reg("SIZE", ring), 1, OKAY, f"ring {ring} SIZE after the disable")
        await expect_full(ring, 1, held_index, "size 1")
        await expect_write(ring_reg("SIZE", ring), 0, OKAY, f"ring {ring} SIZE after the disable")
        await expect_full(ring, 0, held_index, "size 0")
        await expect_write(ring_reg("BASE_LO", ring), 0, OKAY, f"ring {ring} BASE_LO after the disable")
        await expect(ring_reg("BASE_LO", ring), 0, f"ring {ring} BASE_LO after the disable")
    finish(tb, errors)

"""Cycle-placed register writes, noise streams and model runs for the top-level event tests."""

from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from bk_model import chain, ingress, lane, records
from bk_model.signal import GOLD_PAIRS
from chain_env import (CORE_PS, INDEX_MASK, REPO, ChainBench, Commit, LoopPlan, RamArray, Scenario, check_frames,
                       coefficient_words, compare_dumps, compare_records, compare_updates, config_words,
                       cycle_watchdog, hz_word, model_frames, pair_setup, record_invariants, reg,
                       short_code_thresholds, word_streams)

BENCH = "top_events"
SLOTS_PER_LANE = 4
FRAME_CYCLES = 16
SLOTS = 4 * SLOTS_PER_LANE

# A Gold code of 127 chips at exactly 1/8 chip per sample, so every integration is 1,016 samples
GOLD_LENGTH = 127
GOLD_ENTRY = 1
EIGHTH_CHIP = 1 << 29
CODE_PERIOD = GOLD_LENGTH * 8


def gold_config(role=lane.ROLE_SINGLE, antenna=0, band=0, spacing=16, carrier_hz=1.25e6, **changes):
    config = lane.SlotConfig(role=role, antenna=antenna, band=band, code_src=lane.CODE_SRC_GOLD,
                             code_index=GOLD_ENTRY, code_length=GOLD_LENGTH, lfsr1_init=0x7F, lfsr2_init=0x2D,
                             periods=1, spacing=spacing, pull_in_set=0, track_set=1,
                             carr_freq=hz_word(carrier_hz), code_rate=EIGHTH_CHIP)
    return replace(config, **changes)


def fixed_code_coefficients():
    """Pull-in and tracking sets with the code loop and its aiding off, so every code rate stays put."""
    plan = LoopPlan(integration=CODE_PERIOD / 20.46e6, pll=100.0, fll=50.0, dll=10.0, rel=50.0, spacing=1.0,
                    chip_rate=20.46e6 / 8, carrier=1575.42e6)
    pull_in = coefficient_words(plan, True)
    track = coefficient_words(plan, False)
    for words in (pull_in, track):
        words[5] = words[6] = words[7] = 0
    return pull_in, track


def build_parity_model(bench, log, firmware, flips=()):
    """The chain model loaded as build_model does, with the testbench's bit flips at their cycles."""
    model = chain.ChainModel(bench.slots_per_lane, bench.frame_cycles)
    for entry, values in firmware.taps.items():
        model.set_tap(entry, *values)
    for (lane_number, address), word in firmware.code_words.items():
        model.write_code(lane_number, address, word)
    for number, words in firmware.coefs.items():
        model.set_coef(number, words)
    for entry, (length, chips) in firmware.secs.items():
        model.set_sec(entry, length, chips)
    model.set_thresholds(firmware.thresholds)
    if len(log.commits) != len(firmware.commits):
        raise AssertionError(f"{len(firmware.commits)} commits written, {len(log.commits)} taken by u_corr")
    for taken, written in zip(log.commits, firmware.commits):
        if (taken["slot"], taken["pair"], taken["start"], taken["apply_index"]) != \
                (written.slot, written.pair, written.start, written.apply_index):
            raise AssertionError(f"u_corr took commit {taken}, firmware wrote {written}")
        model.commit(taken["cycle"], written.slot, written.pair, written.start, written.apply_index,
                     written.first, written.second)
    if firmware.epoch is not None:
        model.plan_epochs(firmware.epoch[0], firmware.epoch[1])
    for cycle, slot, table in flips:
        model.corr.flip(cycle, slot, table)
    return model


class EventsBench(ChainBench):
    """The chain bench with register writes placed on a chosen cycle and noise streams."""

    def __init__(self, dut, bench=BENCH):
        super().__init__(dut, bench, SLOTS_PER_LANE, FRAME_CYCLES)
        self.words = None
        self.valid = None

    def cycle(self):
        return int(self.dut.cycle.value)

    def noise_stream(self, samples, seed, sigma=2.0, gaps=()):
        """Gaussian noise on all four streams; gaps are (start line, length) with fe_valid low."""
        rng = np.random.default_rng(seed)
        iq = np.clip(np.rint(rng.standard_normal((4, samples, 2)) * sigma), -8, 7).astype(np.int8)
        self.words = ingress.pack_streams(iq)
        self.valid = np.ones(samples, dtype=bool)
        for start, length in gaps:
            self.valid[start:start + length] = False
            self.words[start:start + length] = 0
        self.write_stream(self.valid, self.words)

    async def wait_cycle(self, cycle):
        """Returns at the falling edge just before rising edge `cycle` (numbered as in the port log)."""
        now = self.cycle()
        if cycle - now > 8:
            await Timer((cycle - now - 4) * CORE_PS, unit="ps")
        while True:
            await FallingEdge(self.dut.clk)
            now = self.cycle()
            if now >= cycle:
                break
        if now != cycle:
            raise AssertionError(f"asked for cycle {cycle}, already at {now}")

    async def write_at(self, address, value, cycle=None):
        """One AXI4-Lite write with AW and W first offered at rising edge `cycle`; returns (bresp, first edge)."""
        dut = self.dut
        if cycle is None:
            await FallingEdge(dut.clk)
            cycle = self.cycle()
        else:
            await self.wait_cycle(cycle)
        dut.s_axil_awaddr.value = address
        dut.s_axil_awprot.value = 0
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value & 0xFFFF_FFFF
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        address_done = data_done = False
        response = None
        for _ in range(2000):
            await RisingEdge(dut.clk)
            ready_sampled = (bool(dut.s_axil_awready.value), bool(dut.s_axil_wready.value))
            response_sampled = bool(dut.s_axil_bvalid.value) and bool(dut.s_axil_bready.value)
            if response_sampled:
                response = int(dut.s_axil_bresp.value)
            address_done = address_done or ready_sampled[0]
            data_done = data_done or ready_sampled[1]
            await FallingEdge(dut.clk)
            if address_done:
                dut.s_axil_awvalid.value = 0
            if data_done:
                dut.s_axil_wvalid.value = 0
            if response is not None:
                break
            dut.s_axil_bready.value = int(address_done and data_done)
        dut.s_axil_bready.value = 0
        self.axil.write_if.b_channel.clear()
        if response is None:
            raise AssertionError(f"no write response for 0x{address:05x} in 2,000 cycles")
        return response, cycle

    async def start_noise_run(self, samples, seed, gaps=()):
        """Tap entry, fixed-code loop sets, thresholds, enable and the stream; returns (lag, first live)."""
        self.noise_stream(samples, seed, gaps=gaps)
        await self.load_tables()
        await self.play()
        return await self.find_lag(self.words)

    async def load_tables(self):
        """Tap entry, fixed-code loop sets and thresholds, then CONTROL.ENABLE."""
        firmware = self.firmware
        taps1, taps2 = GOLD_PAIRS[7]
        await firmware.load_tap(GOLD_ENTRY, 7, taps1, taps2, 0)
        pull_in, track = fixed_code_coefficients()
        await firmware.load_coefficients(0, pull_in)
        await firmware.load_coefficients(1, track)
        await firmware.load_thresholds(short_code_thresholds(10.0).words())
        await firmware.write("INGRESS_CTRL", 0)
        await firmware.write("CONTROL", reg("CONTROL_ENABLE"))

    async def commit_at(self, slot, first, second, start, apply_index, cycle):
        """Staging words through the master, then COMMIT offered at rising edge `cycle`."""
        firmware = self.firmware
        pair = second is not None
        for word, value in enumerate(config_words(first)):
            await firmware.write("CFG_FIRST", value, word)
        if pair:
            for word, value in enumerate(config_words(second)):
                await firmware.write("CFG_SECOND", value, word)
        await firmware.write("APPLY_INDEX_LO", apply_index & 0xFFFF_FFFF)
        await firmware.write("APPLY_INDEX_HI", (apply_index >> 32) & 0xFFFF)
        command = slot | (reg("COMMIT_PAIR") if pair else 0) | (reg("COMMIT_START") if start else 0)
        response, offered = await self.write_at(reg("COMMIT"), command, cycle)
        if response != 0:
            raise AssertionError(f"commit to slot {slot} refused with response {response}")
        firmware.commits.append(Commit(slot, int(pair), int(start), apply_index & INDEX_MASK, replace(first),
                                       replace(second) if pair else lane.SlotConfig()))
        return offered

    def frames(self, log, lag, live):
        first, last = min(log.frames), max(log.frames)
        return list(model_frames(self.words, lag, live, first, last)), first, last


def gap_frames(words, valid, lag, live_from, first, last):
    """model_frames with the stream's gap lines blank, as the ingress FIFO passes them."""
    for index, blank, word in model_frames(words, lag, live_from, first, last):
        line = index - lag
        if not blank and not valid[line]:
            yield index, True, 0
        else:
            yield index, blank, word


def run_frames(tb, model, log, frames, watch=None):
    """Feeds the frames to the model; watch(model, index) runs after each frame."""
    for index, blank, word in frames:
        streams = ((0, 0),) * 4 if blank else word_streams(word)
        model.frame(index, log.frame_cycle(index, tb.frame_cycles), streams, blank)
        if watch is not None:
            watch(model, index)
    return model


def model_errors(log, model, last):
    return compare_dumps(log, model, last - 2) + compare_updates(log, model, last - 64 + 256)


async def start_bench(dut, samples, what, bench=BENCH):
    cocotb.start_soon(cycle_watchdog(samples * FRAME_CYCLES, what))
    tb = EventsBench(dut, bench)
    await tb.start()
    return tb


MEAS_BASE = 0x10_0000
EPOCH_PERIOD = 1024


# Interrupts, rings and traffic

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


async def ring_contents(tb, ring, base):
    count = await tb.firmware.read("RING_WRITE_INDEX", ring)
    return [tb.read_raw_record(base, index) for index in range(count)]


async def start_traffic(tb, base=MEAS_BASE):
    """A pair and three singles over all four streams, ring 0 and epochs; returns the first epoch."""
    firmware = tb.firmware
    start = int(tb.dut.frame_index.value) + 600
    await firmware.commit(PAIR_MASTER, gold_config(role=lane.ROLE_MASTER),
                          lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1, band=0), True, start)
    await firmware.commit(0, gold_config(), None, True, start)
    await firmware.commit(5, gold_config(antenna=1, band=1, carrier_hz=-2.5e6), None, True, start + 7)
    await firmware.commit(9, gold_config(band=1, spacing=8), None, True, start + 300)
    await firmware.setup_ring(records.RING_MEAS, base, 64)
    first_epoch = int(tb.dut.frame_index.value) + 1100
    await firmware.start_epochs(first_epoch, EPOCH_PERIOD)
    return first_epoch


# A tracked pair from a scenario

CN0 = 65.0
PAIR_MASTER = 2
PAIR_SLAVE = 3
MEMORY_CODE = 3
PAIR_SCENARIO_SEED = 7


class PairRun:
    def __init__(self, scenario, setup, lag, live, first_epoch):
        self.scenario = scenario
        self.setup = setup
        self.lag = lag
        self.live = live
        self.first_epoch = first_epoch


def scenario_for(name, seconds, seed=PAIR_SCENARIO_SEED, **options):
    """A short-code scenario without data bits or secondary code, so the pair reaches TRACK within about
    20,000 samples of its start."""
    folder = REPO / "build" / BENCH / "scenarios" / f"{name}_{seed}"
    return Scenario.make(folder, short=True, cn0=CN0, seconds=seconds, seed=seed, no_data=True, no_secondary=True,
                         **options)


async def start_scenario_pair(tb, scenario, ring_base, ring_size, epoch_period, lead=1500, bit_periods=None):
    """Master 2 and slave 3 on band 1 from the scenario's truth, ring 0 and epochs, as firmware brings them up.

    bit_periods replaces that threshold field; 1 makes every dump a symbol once the master has phase lock.
    """
    firmware = tb.firmware
    tb.words = scenario.words
    tb.valid = scenario.valid
    tb.link_stream(scenario.folder / "fe.hex")
    await firmware.load_memory_code(0, MEMORY_CODE, scenario.chips(1))
    await firmware.write("INGRESS_CTRL", 0)
    await firmware.write("CONTROL", reg("CONTROL_ENABLE"))
    await firmware.setup_ring(records.RING_MEAS, ring_base, ring_size)
    await tb.play()
    lag, live = await tb.find_lag(scenario.words)

    now = int(tb.dut.frame_index.value)
    setup = pair_setup(scenario, now + lead, lag, CN0)
    thresholds = list(setup.thresholds)
    if bit_periods is not None:
        thresholds[4] = (thresholds[4] & ~0xFF) | bit_periods
    await firmware.load_coefficients(0, setup.pull_in)
    await firmware.load_coefficients(1, setup.track)
    await firmware.load_thresholds(thresholds)
    now = int(tb.dut.frame_index.value)
    assert setup.apply_index > now + 256, f"the start at {setup.apply_index} is too close to sample {now}"
    await firmware.commit(PAIR_MASTER, setup.master, setup.slave, True, setup.apply_index)
    first_epoch = setup.apply_index + lead
    await firmware.start_epochs(first_epoch, epoch_period)
    return PairRun(scenario, setup, lag, live, first_epoch)


async def wait_valid(tb, slot, limit_samples, step=512, valid=True):
    """Polls SLOT_STATUS until the slot's VALID reads `valid`; returns the sample index or None."""
    firmware = tb.firmware
    await firmware.write("SLOT_STATUS_INDEX", slot)
    waited = 0
    while waited < limit_samples:
        state = await firmware.read("SLOT_STATUS_STATE")
        if bool(state & reg("SLOT_VALID")) == valid:
            return int(tb.dut.frame_index.value)
        await tb.wait_samples(step)
        waited += step
    return None


def code_ram(dut, lane_number):
    return RamArray(dut.dut.u_corr.u_code.g_lane[lane_number].u_ram)


def model_events(model):
    """The correlator's events in the order they reach the queue, then the chain tail's."""
    early = sorted(model.corr.events, key=lambda item: item.cycle)
    return [event_key(item) for item in early] + [event_key(item) for item in model.events]


def event_key(item):
    if isinstance(item, dict):
        return (item["kind"], item["slot"], item["detail"], item["index"])
    return (item.kind, item.slot, item.detail, item.index)


def startup_gap(item, live):
    """The FE_GAP event of the gap entries written before the player started, which no model here makes."""
    return item["kind"] == ingress.EV_FE_GAP and item["index"] < live


def check_event_prefixes(seen, expected, kinds):
    """Per kind, the events read from the queue must be the model's events of that kind from the first on.

    Arrival order across sources depends on chain timing that the model does not keep, so only the
    order within one kind is compared.
    """
    errors = []
    for kind in kinds:
        got = [key for key in seen if key[0] == kind]
        want = [key for key in expected if key[0] == kind]
        if got != want[:len(got)]:
            errors.append(f"events of type {kind} (seen, model): {got[:8]} {want[:8]}")
    return errors


# Secondary codes

async def load_secondary(firmware, entry, length, chips):
    for word in range(4):
        await firmware.write("SEC_CHIPS", (chips >> (32 * word)) & 0xFFFF_FFFF, entry, word)
    await firmware.write("SEC_LENGTH", length, entry)
    firmware.secs[entry] = (length, chips)


# Accumulated carrier phase from the increments seen at the correlator's ports

def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def phase_from_ports(log, firmware, slot, epoch_index):
    """Carrier phase of a single or master right after epoch_index, summed from the frequency words that the
    correlator's ports show: restarts (commits with START) and loop updates, each from its apply sample.

    The slot left OFF at its first restart, so the phase starts at zero there. A restart counts from the
    sample at which it applied, which is its apply index or, when it reached the correlator too late for
    that sample's visit, the next visit. A loop update counts only if its generation is the slot's current
    one when it falls due; every restart written bumps the generation. The first dump's generation anchors
    the count.
    """
    def applied_at(cycle, apply_index):
        # A restart taken less than two cycles before the read cycle of its apply sample's visit, or after
        # it, applies at the slot's next visit
        index = apply_index
        while log.frame_cycle(index, FRAME_CYCLES) + slot % SLOTS_PER_LANE < cycle + 2:
            index += 1
        return index

    restarts = []
    for taken, written in zip(log.commits, firmware.commits):
        if written.slot == slot and written.start:
            restarts.append((taken["cycle"] + 1, applied_at(taken["cycle"], written.apply_index),
                             written.first.carr_freq))
    for restart in log.restarts:
        if restart["slot"] == slot:
            restarts.append((restart["cycle"] + 1, applied_at(restart["cycle"], restart["apply_index"]),
                             restart["carr_freq"]))
    restarts.sort()
    if not restarts:
        return None
    dumps = [dump for dump in log.dumps if dump["slot"] == slot]
    if not dumps:
        return None
    first_generation = dumps[0]["generation"]

    def generation_at(cycle):
        written = sum(1 for written_cycle, _, _ in restarts if written_cycle < cycle)
        return (first_generation + written - 1) & 0xF

    changes = [(apply_index, 0, freq) for _, apply_index, freq in restarts]
    for update in log.updates:
        if update["slot"] != slot:
            continue
        due_cycle = log.frame_cycle(update["apply_index"], FRAME_CYCLES)
        if update["generation"] == generation_at(due_cycle):
            changes.append((update["apply_index"], 1, update["carr_freq"]))
    changes.sort()
    start = changes[0][0]
    phase = 0
    for number, (index, _, freq) in enumerate(changes):
        if index > epoch_index:
            break
        following = [item[0] for item in changes[number + 1:] if item[0] > index]
        end = min(following[0] if following else epoch_index + 1, epoch_index + 1)
        phase += sext(freq, 32) * (end - index)
    return phase & ((1 << 64) - 1) if start <= epoch_index else None


def carrier_phase_invariants(log, firmware, decoded):
    """Every single and master record against the port sum, and every slave record against its master's
    phase plus its own relative phase."""
    errors = []
    by_epoch = {}
    for record in decoded:
        by_epoch.setdefault(record.index, {})[record.slot] = record
    checked = 0
    for index, group in sorted(by_epoch.items()):
        for slot, record in group.items():
            if record.role in (lane.ROLE_SINGLE, lane.ROLE_MASTER):
                expected = phase_from_ports(log, firmware, slot, index)
                if expected is not None and record.carr_phase != expected:
                    errors.append(f"epoch {index} slot {slot}: carrier phase {record.carr_phase:#x}, the sum of "
                                  f"applied increments {expected:#x}")
                checked += expected is not None
            elif record.role == lane.ROLE_SLAVE and slot - 1 in group:
                master = group[slot - 1]
                expected = (master.carr_phase + sext(record.rel_phase, 48)) & ((1 << 64) - 1)
                if record.carr_phase != expected:
                    errors.append(f"epoch {index} slave {slot}: carrier phase {record.carr_phase:#x}, master's plus "
                                  f"relative {expected:#x}")
                checked += 1
    return errors, checked


# Event sources and their order in the queue

# Event sources as the queue sees them. The ingress conditions hold their events apart, and pulse events
# are made per stream, so each of these is a source of its own. Type 7 comes from both bk_corr and the
# chain tail and is left out, as no test here makes it.
SOURCE_OF_KIND = {0: "fe_underflow", 1: "fe_overflow", 2: "fe_window", 14: "fe_gap", 3: "corr", 4: "corr",
                  8: "corr", 5: "tail", 6: "tail", 9: "acq", 10: "acq", 11: "acq", 12: "meas", 13: "dma"}


def event_source(key):
    """The source of an event (kind, slot, detail, index)."""
    if key[0] == ingress.EV_FE_BLANK:
        return f"fe_blank{key[2] & 3}"
    return SOURCE_OF_KIND.get(key[0], "unknown")


def every_stream(value):
    return sum((value & 0xFF) << (8 * stream) for stream in range(4))


def ingress_lane_frames(core, words, valid, lag, live, first, last, window_start=None, window=None):
    """Runs the ingress model over the frames of a run without underflow; returns the frames as the lanes
    see them. Every frame from `live` on is a popped entry, a gap line a popped gap entry."""
    out = []
    for index, blank, word in gap_frames(words, valid, lag, live, first, last):
        if index == window_start:
            core.restart_window(window)
        popped = 0 if index >= live and 0 <= index - lag < len(words) else None
        _, _, out_word, all_blanked = core.step_entry(index, (blank, word, popped))
        out.append((index, bool(blank or all_blanked), int(out_word)))
    return out


def cross_source_inversions(seen):
    """Pairs of events of different sources that were taken against the order of their sample indices.

    The interface leaves the order across sources free, so these are reported and never failed.
    """
    return [(earlier, later) for position, later in enumerate(seen) for earlier in seen[:position]
            if event_source(earlier) != event_source(later) and earlier[3] > later[3]]


async def start_records(tb, lead=1100, size=256):
    """Measurement ring 0 and epochs from `lead` samples ahead; returns the first epoch."""
    await tb.firmware.setup_ring(records.RING_MEAS, MEAS_BASE, size)
    first = int(tb.dut.frame_index.value) + lead
    await tb.firmware.start_epochs(first, EPOCH_PERIOD)
    return first


def record_checks(log, firmware, model, found, last):
    """Ring contents against the model and the three invariants on every record; returns (errors, carrier
    phases checked)."""
    decoded = [records.MeasRecord.from_words(words) for words in found]
    if not decoded:
        return ["no measurement records in the ring"], 0
    errors = compare_records(found, model.records, last)
    per_epoch = sum(1 for record in decoded if record.index == decoded[0].index)
    errors += record_invariants(decoded, per_epoch, firmware.epoch[1])[0]
    phase_errors, checked = carrier_phase_invariants(log, firmware, decoded)
    errors += phase_errors
    if not checked:
        errors.append("no record of a single or master had a carrier phase to check")
    return errors, checked

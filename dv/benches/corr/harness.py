"""Cycle driver, monitors and model checking for the bk_corr bench."""

import random
import sys
from collections import deque
from dataclasses import dataclass, replace
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from bk_model import code as codes  # noqa: E402
from bk_model import lane  # noqa: E402
from packing import Package, state_generation_bits  # noqa: E402
from tbutil import start_from_random_state  # noqa: E402

# bk_corr is built at its default, the product size
SLOTS_PER_LANE = 28
FRAME_CYCLES = 28
LANES = 4
SLOTS = LANES * SLOTS_PER_LANE
CLOCK_PS = 2000
UPDATE_DELAY = 256
MAX_CODE_RATE = 0xC000_0000

# Cycles after a visit's read cycle within which its counters and events must have moved
SETTLE_CYCLES = 24

PACKAGE = Package()


def as_int(value):
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def rate_word(chips_per_sample):
    return int(chips_per_sample * 2**32) & 0xFFFF_FFFF


def config_fields(config):
    values = config.as_dict()
    values["carr_freq"] &= 0xFFFF_FFFF
    values["rel_freq"] &= 0xFFFF_FFFF
    return values


@dataclass
class Pending:
    item: object
    not_before: int
    taken: object = None
    written: object = None

    @property
    def accepted(self):
        """The cycle the entry left bk_corr's port entry for its write, which is the model's input cycle."""
        return None if self.written is None else self.written - 1


class Channel:
    """A valid/ready input of bk_corr fed from a queue; `on_taken(cycle, item)` runs at the handshake."""

    def __init__(self, dut, name, struct_name, pack, on_taken):
        self.valid = getattr(dut, f"{name}_valid")
        self.ready = getattr(dut, f"{name}_ready")
        self.data = getattr(dut, name)
        self.struct = PACKAGE[struct_name]
        self.pack = pack
        self.on_taken = on_taken
        self.queue = deque()
        self.driven = False
        self.level = False
        self.offered_at = None
        self.waits = []

    def push(self, item, not_before=0):
        entry = Pending(item, not_before)
        self.queue.append(entry)
        return entry

    def drive(self, cycle, enabled):
        head = self.queue[0] if self.queue else None
        offer = enabled and head is not None and head.not_before <= cycle
        if offer and not self.driven:
            self.data.value = self.struct.pack(self.pack(head.item))
            self.offered_at = cycle
        if offer != self.level:
            self.valid.value = int(offer)
            self.level = offer
        self.driven = offer

    def sample(self, cycle):
        if self.driven and self.ready.value == 1:
            entry = self.queue.popleft()
            entry.taken = cycle
            self.waits.append(cycle - self.offered_at)
            self.driven = False
            self.on_taken(cycle, entry)
            return entry
        return None

    def idle(self):
        return not self.queue


@dataclass
class Observed:
    cycle: int
    value: dict


class SampleSource:
    """Frame samples: random 4-bit values, or signal blocks set by a test, and blank flags."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.blank = set()
        self.blanked = set()
        self.signal = None
        self.cache_start = None
        self.cache = None
        self.zero_streams = set()

    def use_signal(self, model, total):
        self.signal = (model, total)

    def _random(self, index):
        values = self.rng.integers(-8, 8, size=(4, 2))
        return tuple((int(values[s][0]), int(values[s][1])) for s in range(4))

    def streams(self, index):
        if self.signal is not None:
            model, total = self.signal
            block = 512
            start = index - index % block
            if self.cache_start != start:
                self.cache = model.samples(start, block, total)
                self.cache_start = start
            offset = index - start
            values = tuple((int(self.cache[s][offset][0]), int(self.cache[s][offset][1])) for s in range(4))
        else:
            values = self._random(index)
        if self.zero_streams:
            values = tuple((0, 0) if s in self.zero_streams else values[s] for s in range(4))
        return values

    def flags(self, index):
        return int(index in self.blank), int(index in self.blanked)


def pack_frame(frame):
    return PACKAGE["bk_frame_t"].pack({
        "index": frame.index,
        "blank": frame.blank,
        "blanked": frame.blanked,
        "stream": [{"i": frame.streams[s][0], "q": frame.streams[s][1]} for s in range(4)],
    })


def tap_word(table):
    entries = [{"length": e.length, "taps1": e.taps1, "taps2": e.taps2, "reset_count": e.reset_count}
               for e in table]
    return pack_array(PACKAGE["bk_tap_entry_t"], entries)


def sec_word(table):
    return pack_array(PACKAGE["bk_sec_entry_t"], [{"length": e.length, "chips": e.chips} for e in table])


def pack_array(struct, entries):
    word = 0
    for position, entry in enumerate(entries):
        word |= struct.pack(entry) << (position * struct.width)
    return word


class CorrBench:
    """Drives bk_corr cycle by cycle and keeps the lane model in step with what it took."""

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.seed = seed if seed is not None else cocotb.RANDOM_SEED
        self.rng = random.Random(self.seed)
        self.model = lane.Correlator(SLOTS_PER_LANE, FRAME_CYCLES, LANES)
        self.source = SampleSource(self.seed)
        self.cycle = 0
        self.frame_origin = 0
        self.in_reset = True
        self.frames = {}
        self.frames_done = 0
        self.epoch_arm = 0
        self.epoch_index = 0
        self.epochs = deque()
        self.dump_ready = lambda cycle: True
        self.event_ready = lambda cycle: True
        self.dumps = []
        self.snapshots = []
        self.events = []
        self.code_responses = []
        self.code_accesses = []
        self.reset_cycles = []
        self.first_cycle_checks = []
        self.dump_listeners = []
        self.errors = []
        self.output_start = 0
        self.commits = Channel(dut, "commit", "bk_commit_t", self._pack_commit, self._commit_taken)
        self.restarts = Channel(dut, "restart", "bk_restart_t", self._pack_restart, self._restart_taken)
        self.updates = Channel(dut, "update", "bk_update_t", self._pack_update, self._update_taken)
        self.code = Channel(dut, "code_req", "bk_code_req_t", lambda item: item, self._code_taken)
        self.channels = (self.commits, self.restarts, self.updates, self.code)
        self.update_results = []
        self.unwritten_commits = deque()
        self.unwritten_restarts = deque()
        self.task = None
        self.release_pending = False
        self.current_index = 0
        self.status_request = None
        self.status_pending = None
        self.status_results = []
        self.state_errors = []
        self.flips = []
        self.flips_done = []
        self.check_event_cycles = False
        self.notices = []
        self.setbacks = []
        self.check_notices = False
        self.tables = TableBackdoor(dut)

    # Start-up and resets

    async def start(self, reset_cycles=5):
        dut = self.dut
        await start_from_random_state(dut, ["clk"], ["rst_n"])
        self._drive_idle_inputs()
        self.load_tables()
        Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False)
        self.task = cocotb.start_soon(self._run())
        await self.cycles(reset_cycles)
        await self.release_reset()

    def _drive_idle_inputs(self):
        dut = self.dut
        for name in ("frame_start", "commit_valid", "restart_valid", "restart_hold", "update_valid", "code_req_valid",
                     "epoch_arm", "acq_copy_start", "acq_code_restart", "acq_code_advance"):
            getattr(dut, name).value = 0
        for name in ("frame_cycle", "frame", "commit", "restart", "update", "code_req", "epoch_index",
                     "status_slot", "acq_copy_lane", "acq_copy_code", "acq_code_src", "acq_code_index",
                     "acq_code_length", "acq_lfsr1_init", "acq_lfsr2_init"):
            getattr(dut, name).value = 0
        dut.dump_ready.value = 0
        dut.event_ready.value = 0

    def load_tables(self):
        self.dut.tap_table.value = tap_word(self.model.tap_table)
        self.dut.sec_table.value = sec_word(self.model.sec_table)

    async def release_reset(self):
        """rst_n rises before the next edge, which is the first cycle after reset and frame 0's first cycle."""
        self.release_pending = True
        while self.release_pending:
            await FallingEdge(self.dut.clk)
        await ReadOnly()

    async def reset(self, hold_cycles=4, offer=None):
        """Asserts rst_n just after an edge, checks what came before, and restarts the model.

        The edge is the third of a frame, so no dump of the unfinished frame has
        left yet. Code RAM contents survive a reset, so the new model keeps the old
        one's RAMs. `offer` queues inputs that are then offered from the first
        cycle after reset.
        """
        while True:
            await RisingEdge(self.dut.clk)
            if (self.cycle - 1 - self.frame_origin) % FRAME_CYCLES == 2:
                break
        await Timer(CLOCK_PS // 4, unit="ps")
        self.dut.rst_n.value = 0
        self.in_reset = True
        end_cycle = self.cycle - 1
        self.compare(end_cycle, self.frames_done - 2, counter_reads=None)
        ram = self.model.code_ram
        tables = (self.model.tap_table, self.model.sec_table)
        self.model = lane.Correlator(SLOTS_PER_LANE, FRAME_CYCLES, LANES)
        self.model.code_ram = ram
        self.model.tap_table, self.model.sec_table = tables
        for channel in self.channels:
            channel.queue.clear()
            channel.driven = False
            channel.valid.value = 0
            channel.level = False
        self.unwritten_commits.clear()
        self.unwritten_restarts.clear()
        self.frames = {}
        self.epochs.clear()
        self.dumps, self.snapshots, self.events, self.code_responses, self.code_accesses = [], [], [], [], []
        self.state_errors = []
        self.notices = []
        self.setbacks = []
        self.output_start = self.cycle
        await self.cycles(hold_cycles)
        if offer is not None:
            offer()
        await self.release_reset()

    # Stimulus

    def commit(self, slot, first, second=None, pair=False, start=False, apply_index=0, not_before=0):
        item = dict(slot=slot, pair=int(pair), start=int(start), apply_index=apply_index & lane.INDEX_MASK,
                    first=replace(first), second=replace(second) if second is not None else lane.SlotConfig())
        return self.commits.push(item, not_before)

    def restart(self, slot, apply_index, carr_freq, code_rate, not_before=0):
        item = lane.Restart(slot, apply_index & lane.INDEX_MASK, lane.wrap32(carr_freq), code_rate & lane.MASK32)
        return self.restarts.push(item, not_before)

    def update(self, update, not_before=0):
        return self.updates.push(update, not_before)

    def code_write(self, lane_number, address, data, not_before=0):
        return self.code.push(dict(write=1, lane=lane_number, addr=address, wdata=data), not_before)

    def code_read(self, lane_number, address, not_before=0):
        return self.code.push(dict(write=0, lane=lane_number, addr=address, wdata=0), not_before)

    def arm_epoch(self, index):
        self.epochs.append(index & lane.INDEX_MASK)

    def flip(self, table, slot, cycle, bit=None, state_field=None):
        """Flips one stored bit of the slot's word in a channel-state table during `cycle`.

        state_field names the state field that `bit` lies in, for the model.
        """
        if cycle <= self.cycle:
            raise ValueError(f"flip planned for cycle {cycle}, which has passed")
        self.flips.append((cycle, table, slot, bit, state_field))
        self.flips.sort(key=lambda item: item[0])

    def _flip_now(self, cycle):
        while self.flips and self.flips[0][0] == cycle:
            _, table, slot, bit, state_field = self.flips.pop(0)
            flipped = self.tables.flip(table, slot, bit, self.rng)
            self.model.flip(cycle, slot, table, state_field)
            self.flips_done.append((cycle, table, slot, flipped))

    @staticmethod
    def _pack_commit(item):
        return {"slot": item["slot"], "pair": item["pair"], "start": item["start"],
                "apply_index": item["apply_index"], "first": config_fields(item["first"]),
                "second": config_fields(item["second"])}

    @staticmethod
    def _pack_restart(item):
        return {"slot": item.slot, "generation": 0, "apply_index": item.apply_index,
                "carr_freq": item.carr_freq & lane.MASK32, "code_rate": item.code_rate}

    @staticmethod
    def _pack_update(item):
        return {"slot": item.slot, "generation": item.generation, "apply_index": item.apply_index,
                "seq": 0, "carr_freq": item.carr_freq & lane.MASK32, "code_rate": item.code_rate & lane.MASK32,
                "rel_freq": item.rel_freq & lane.MASK32, "rel_phase_step": item.rel_phase_step & lane.MASK32,
                "epoch_adjust": item.epoch_adjust, "sec_adjust": item.sec_adjust, "sec_sync": item.sec_sync,
                "full_periods": item.full_periods}

    # Commits and restarts wait in the port entries, so the model gets each in the cycle it left
    # them, one before its write, and in the order written
    def _commit_taken(self, cycle, entry):
        self.unwritten_commits.append(entry)

    def _restart_taken(self, cycle, entry):
        self.unwritten_restarts.append(entry)

    def _sample_writes(self, cycle):
        config = self.dut.u_config
        if self.unwritten_restarts and config.handoff_write.value == 1:
            entry = self.unwritten_restarts.popleft()
            entry.written = cycle
            item = entry.item
            self.model.restart(cycle - 1, item.slot, item.apply_index, item.carr_freq, item.code_rate)
        if self.unwritten_commits and config.commit_write.value == 1:
            entry = self.unwritten_commits.popleft()
            entry.written = cycle
            item = entry.item
            self.model.commit(cycle - 1, item["slot"], item["pair"], item["start"], item["apply_index"],
                              item["first"], item["second"])
            if item["pair"]:
                self.tables.pair_written.add(item["slot"] + 1)
            else:
                self.tables.pair_written.discard(item["slot"])

    def _update_taken(self, cycle, entry):
        item = entry.item
        kept = self.model.update(cycle, item)
        self.update_results.append((cycle, item, kept))

    def _code_taken(self, cycle, entry):
        item = entry.item
        ram = self.model.code_ram[item["lane"]]
        if item["addr"] >= codes.WORDS_PER_LANE:
            expected = (0, False)
        elif item["write"]:
            ram.write(item["addr"], item["wdata"])
            expected = (0, False)
        elif ram.known(item["addr"]):
            expected = ram.read(item["addr"])
        else:
            # A word never written holds whatever the RAM came up with
            expected = None
        self.code_accesses.append((cycle, item, expected, self.code.offered_at))

    # The cycle loop

    async def _run(self):
        """One pass per cycle, at the falling edge before the edge that samples what is driven here.

        The valid outputs come from registers, so they are read before the inputs
        change. A ready may follow a valid combinationally, so readies are read
        after the inputs settle, and only in cycles that offer something.
        """
        dut = self.dut
        falling = FallingEdge(dut.clk)
        frame_cycle = dut.frame_cycle
        frame_start = dut.frame_start
        dump_ready = dut.dump_ready
        event_ready = dut.event_ready
        levels = {"frame_start": 0, "dump_ready": 0, "event_ready": 0}
        while True:
            await falling
            cycle = self.cycle
            first_cycle = False
            if self.release_pending:
                dut.rst_n.value = 1
                self.in_reset = False
                self.release_pending = False
                self.frame_origin = cycle
                self.model.frame_reference = (0, cycle)
                self.current_index = 0
                self.frames_done = 0
                self.reset_cycles.append(cycle)
                first_cycle = True

            ready_now = int(bool(self.dump_ready(cycle)))
            event_now = int(bool(self.event_ready(cycle)))
            if self.in_reset or first_cycle:
                self._check_quiet(cycle, first_cycle)
            elif cycle >= self.output_start:
                self._monitor(cycle, ready_now, event_now)
            if self.flips and self.flips[0][0] == cycle:
                self._flip_now(cycle)

            # Frame
            start_now = 0
            if not self.in_reset:
                position = (cycle - self.frame_origin) % FRAME_CYCLES
                if position == 0:
                    self._start_frame(cycle)
                    start_now = 1
                frame_cycle.value = position
            if start_now != levels["frame_start"]:
                frame_start.value = start_now
                levels["frame_start"] = start_now

            # Inputs
            if ready_now != levels["dump_ready"]:
                dump_ready.value = ready_now
                levels["dump_ready"] = ready_now
            if event_now != levels["event_ready"]:
                event_ready.value = event_now
                levels["event_ready"] = event_now
            offered = False
            for channel in self.channels:
                channel.drive(cycle, not self.in_reset)
                offered = offered or channel.driven
            if self.status_request is not None:
                dut.status_slot.value = self.status_request
            unwritten = self.unwritten_commits or self.unwritten_restarts
            if offered or unwritten or self.status_request is not None or self.status_pending is not None:
                await ReadOnly()
                if unwritten:
                    self._sample_writes(cycle)
                for channel in self.channels:
                    if channel.sample(cycle) is not None and first_cycle:
                        self.errors.append(f"cycle {cycle}: {channel.ready._name} took a transfer in the first "
                                           f"cycle after reset")
                if self.status_pending is not None:
                    self.status_pending.append((cycle, self._read_status()))
                    self.status_pending = None
                if self.status_request is not None:
                    self.status_pending = self.status_results
                    self.status_request = None
            self.cycle += 1

    def _start_frame(self, cycle):
        index = ((cycle - self.frame_origin) // FRAME_CYCLES) & lane.INDEX_MASK
        if self.epochs and lane.index_diff(self.epochs[0], index) < 0:
            self.epochs.popleft()
        if self.epochs:
            self.epoch_arm, self.epoch_index = 1, self.epochs[0]
        else:
            self.epoch_arm = 0
        blank, blanked = self.source.flags(index)
        frame = lane.Frame(index, cycle, self.source.streams(index), blank, blanked,
                           self.epoch_arm, self.epoch_index)
        self.dut.frame.value = pack_frame(frame)
        self.dut.epoch_arm.value = frame.epoch_arm
        self.dut.epoch_index.value = frame.epoch_index
        self.frames[index] = frame
        # Every input that frame index - 1 can see has been taken by now
        previous = index - 1
        if previous in self.frames:
            self.model.frame(self.frames.pop(previous))
            self.frames_done = index
        self.current_index = index

    def _check_quiet(self, cycle, first_cycle):
        dut = self.dut
        names = ("commit_ready", "restart_ready", "update_ready", "code_req_ready", "dump_valid",
                 "event_valid", "code_rsp_valid", "snapshot_valid", "state_error_valid")
        for name in names:
            if as_int(getattr(dut, name).value):
                when = "the first cycle after reset" if first_cycle else "reset"
                self.errors.append(f"cycle {cycle}: {name} high during {when}")
        if first_cycle:
            self.first_cycle_checks.append(cycle)

    def _read_status(self):
        dut = self.dut
        return dict(role=as_int(dut.status_role.value), generation=as_int(dut.status_generation.value),
                    config_pending=as_int(dut.status_config_pending.value),
                    restart_pending=as_int(dut.status_restart_pending.value))

    def _monitor(self, cycle, dump_ready, event_ready):
        dut = self.dut
        if dump_ready and dut.dump_valid.value == 1:
            value = PACKAGE["bk_dump_t"].unpack(dut.dump.value)
            self.dumps.append(Observed(cycle, value))
            for listener in self.dump_listeners:
                listener(cycle, value)
        errors = dut.state_error_valid.value
        if errors != 0:
            self._record_state_errors(cycle, as_int(errors))
        valid = dut.snapshot_valid.value
        if valid != 0:
            valid = as_int(valid)
            raw = as_int(dut.snapshot.value)
            width = PACKAGE["bk_snapshot_t"].width
            for lane_number in range(LANES):
                if valid >> lane_number & 1:
                    word = (raw >> (lane_number * width)) & ((1 << width) - 1)
                    value = PACKAGE["bk_snapshot_t"].unpack(word)
                    value["lane"] = lane_number
                    self.snapshots.append(Observed(cycle, value))
        if event_ready and dut.event_valid.value == 1:
            self.events.append(Observed(cycle, PACKAGE["bk_event_t"].unpack(dut.event_out.value)))
        if dut.restart_written_valid.value == 1:
            self.notices.append((cycle, as_int(dut.restart_written_slot.value),
                                 as_int(dut.restart_written_pair.value),
                                 as_int(dut.restart_written_generation.value)))
        if self.check_notices and dut.setback_valid.value != 0:
            valid = as_int(dut.setback_valid.value)
            slots = as_int(dut.setback_slot.value)
            generations = as_int(dut.setback_generation.value)
            for lane_number in range(LANES):
                if valid >> lane_number & 1:
                    self.setbacks.append((cycle, lane_number, slots >> (lane_number * 7) & 0x7F,
                                          generations >> (lane_number * 4) & 0xF))
        if dut.code_rsp_valid.value == 1:
            self.code_responses.append(Observed(cycle, PACKAGE["bk_code_rsp_t"].unpack(dut.code_rsp.value)))

    def _record_state_errors(self, cycle, valid):
        dut = self.dut
        slots = as_int(dut.state_error_slot.value)
        tables = as_int(dut.state_error_table.value)
        table_width = len(dut.state_error_table) // LANES
        for lane_number in range(LANES):
            if valid >> lane_number & 1:
                slot = slots >> (lane_number * 7) & 0x7F
                table = tables >> (lane_number * table_width) & ((1 << table_width) - 1)
                self.state_errors.append((cycle, lane_number, slot, table))

    async def read_status(self, slot):
        """Status of a slot: status_slot is driven in one cycle and the outputs read in the next."""
        self.status_results = []
        self.status_request = slot
        while not self.status_results:
            await FallingEdge(self.dut.clk)
        return self.status_results[0][1]

    def read_counters(self):
        dut = self.dut
        return {name: as_int(getattr(dut, f"{name}_count").value)
                for name in ("overrun", "late", "discard", "state_parity", "code_parity", "event_drop")}

    # Waiting

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def until_index(self, index):
        """Waits until the frame of sample `index` has started."""
        while self.in_reset or lane.index_diff(self.current_index, index) < 0:
            await FallingEdge(self.dut.clk)

    async def until_idle(self, limit=100000):
        for _ in range(limit):
            if all(channel.idle() for channel in self.channels) and not self.unwritten_commits and \
                    not self.unwritten_restarts:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError("inputs still queued or not written")

    def index_now(self):
        return self.current_index

    # Checking

    async def finish(self, settle_frames=3):
        """Ends a test: stops the update stand-ins, lets the last visits drain, then compares with the model."""
        self.dump_listeners = []
        await self.until_idle()
        await self.cycles(settle_frames * FRAME_CYCLES)
        reads = []
        for _ in range(6):
            await self.cycles(FRAME_CYCLES // 2)
            await ReadOnly()
            reads.append((self.cycle, self.read_counters()))
            await FallingEdge(self.dut.clk)
        await self.until_index(self.current_index + 1)
        await ReadOnly()
        end_cycle = self.cycle - 1
        if self.flips:
            self.errors.append(f"bit flips planned for cycles {[item[0] for item in self.flips]} were never made")
        self.compare(end_cycle, self.frames_done - settle_frames, reads)
        self.dut._log.info(
            f"compared up to cycle {end_cycle}: {len(self.dumps)} dumps, {len(self.snapshots)} snapshots, "
            f"{len(self.events)} events, {len(self.code_responses)} code responses, "
            f"{len(self.update_results)} updates taken, counters {reads[-1][1]}, invariants checked on "
            f"{self.invariant_checks[0]} pair snapshots and {self.invariant_checks[1]} carrier phases")

    def expect(self, condition, message):
        if not condition:
            self.errors.append(message)

    def report(self):
        if self.errors:
            shown = "\n".join(self.errors[:30])
            raise AssertionError(f"{len(self.errors)} failed checks (test seed {self.seed}):\n{shown}")

    def compare(self, end_cycle, event_cutoff, counter_reads):
        if self.model.unknown_reads:
            self.errors.append(f"the test let slots read code words it never wrote: {self.model.unknown_reads[:4]}")
        if self.model.unspecified:
            self.errors.append(f"the test ran into cases the specification leaves open: {self.model.unspecified[:4]}")
        if self.model.stale_updates:
            self.errors.append(f"(slot, apply index, restarts at its dump, restarts now) of updates the lane model "
                               f"applied across a restart: {self.model.stale_updates[:4]}")
        self.check_dumps(end_cycle)
        self.check_state_errors(end_cycle)
        self.check_snapshots(end_cycle)
        self.check_events(event_cutoff)
        if counter_reads is not None:
            self.check_counters(counter_reads)
        self.check_code_responses(end_cycle)
        if self.check_notices:
            self.check_notice_port(end_cycle)
        self.check_invariants()

    def expected_output(self, end_cycle):
        output = lane.DumpOutput(SLOTS_PER_LANE, LANES)
        pushes = [dump for dump in self.model.dumps if dump.push_cycle >= self.output_start]
        return output.run(pushes, self.dump_ready, end_cycle)

    def check_dumps(self, end_cycle):
        delivered, dropped = self.expected_output(end_cycle)
        self.expected_dropped = dropped
        observed = [entry for entry in self.dumps if entry.cycle <= end_cycle]
        if len(observed) != len(delivered):
            self.errors.append(f"{len(observed)} dumps seen, model delivers {len(delivered)}")
        late = []
        for number, (seen, (cycle, dump)) in enumerate(zip(observed, delivered)):
            expected = {name: getattr(dump, name) for name in lane.Dump.FIELDS}
            got = {name: seen.value[name] for name in lane.Dump.FIELDS}
            if got != expected:
                diff = {name: (got[name], expected[name]) for name in expected if got[name] != expected[name]}
                self.errors.append(f"dump {number} of slot {dump.slot} at sample {dump.index}, cycle {seen.cycle} "
                                   f"(model {cycle}): fields (seen, model) {diff}")
            elif seen.cycle != cycle:
                late.append(seen.cycle - cycle)
        if late:
            self.errors.append(f"{len(late)} dumps with the right contents left in another cycle than the "
                               f"model's, off by {sorted(set(late))[:8]} cycles")

    def check_snapshots(self, end_cycle):
        expected = sorted(((s.cycle, s.lane) + s.key() for s in self.model.snapshots
                           if s.cycle <= end_cycle and s.cycle >= self.output_start))
        seen = sorted((entry.cycle, entry.value["lane"]) + tuple(entry.value[name] for name in lane.Snapshot.FIELDS)
                      for entry in self.snapshots if entry.cycle <= end_cycle)
        if expected != seen:
            missing = [s for s in expected if s not in seen][:5]
            extra = [s for s in seen if s not in expected][:5]
            self.errors.append(f"snapshots differ: {len(seen)} seen, {len(expected)} expected; "
                               f"model only {missing}; design only {extra}")

    def check_events(self, cutoff):
        made = list(self.model.events) + lane.overrun_events(self.expected_dropped)
        made = [event for event in made if event.cycle >= self.output_start]
        kept, self.dropped_events = lane.EventOutput().run(made, self.event_ready, self.cycle)
        expected = sorted(event.key() for event in kept if lane.index_diff(event.index, cutoff) < 0)
        seen = sorted((entry.value["kind"], entry.value["slot"], entry.value["detail"], entry.value["index"])
                      for entry in self.events if lane.index_diff(entry.value["index"], cutoff) < 0)
        if expected != seen:
            missing = [e for e in expected if e not in seen][:5]
            extra = [e for e in seen if e not in expected][:5]
            self.errors.append(f"events differ: model only {missing}; design only {extra}")
        elif self.check_event_cycles:
            timed = sorted((event.taken,) + event.key() for event in kept
                           if event.taken is not None and lane.index_diff(event.index, cutoff) < 0)
            observed = sorted((entry.cycle, entry.value["kind"], entry.value["slot"], entry.value["detail"],
                               entry.value["index"]) for entry in self.events
                              if lane.index_diff(entry.value["index"], cutoff) < 0)
            if timed != observed:
                wrong = [(seen_item, model_item) for seen_item, model_item in zip(observed, timed)
                         if seen_item != model_item][:4]
                self.errors.append(f"events taken in other cycles than the model's: (seen, model) {wrong}")
        self.expected_events = expected
        self.seen_events = seen

    def check_state_errors(self, end_cycle):
        expected = [(error.cycle, error.lane, error.slot, error.table)
                    for error in lane.state_error_reports(self.model.state_errors)
                    if self.output_start <= error.cycle <= end_cycle]
        seen = [entry for entry in self.state_errors if entry[0] <= end_cycle]
        if expected != seen:
            missing = [e for e in expected if e not in seen][:5]
            extra = [e for e in seen if e not in expected][:5]
            self.errors.append(f"state_error reports (cycle, lane, slot, table) differ: model only {missing}; "
                               f"design only {extra}")

    def check_notice_port(self, end_cycle):
        expected = [notice for notice in self.model.restart_notices() if self.output_start <= notice[0] <= end_cycle]
        seen = [notice for notice in self.notices if notice[0] <= end_cycle]
        if expected != seen:
            self.errors.append(f"restart notices (cycle, slot, pair, generation) differ: design {seen[:6]}, "
                               f"model {expected[:6]}")
        expected = [notice for notice in self.model.setback_notices() if self.output_start <= notice[0] <= end_cycle]
        seen = [notice for notice in self.setbacks if notice[0] <= end_cycle]
        if expected != seen:
            self.errors.append(f"set-back notices (cycle, lane, slot, generation) differ: design {seen[:6]}, "
                               f"model {expected[:6]}")

    def check_counters(self, reads):
        """Compares the first counter read near which no visit was still able to move a counter."""
        log = list(self.model.count_log)
        log += [("overrun", dump.push_cycle) for dump in self.expected_dropped]
        log += [("event_drop", event.cycle) for event in self.dropped_events]
        for cycle, values in reads:
            settled = lane.counts_between(log, self.output_start, cycle - SETTLE_CYCLES)
            recent = lane.counts_between(log, cycle - SETTLE_CYCLES + 1, cycle)
            if recent:
                continue
            expected = {name: settled.get(name, 0) for name in values}
            if values != expected:
                self.errors.append(f"counters at cycle {cycle}: design {values}, model {expected}")
            return
        self.errors.append("no counter read was far enough from counting visits to compare")

    def check_code_responses(self, end_cycle):
        """Each response two cycles after its RAM access, and each request taken as soon as the skid entry is free.

        The port holds two requests. One is held for its RAM cycle, and a request
        offered behind it is taken at once into the skid entry. A third waits
        until the held one has had its RAM cycle, so it is taken in the cycle
        after that access. An access goes to the RAM in the first free cycle
        after both its own take and the access before it. The first request of a
        run is not checked for its take, which the first-cycle check covers.
        """
        expected = []
        accesses = []
        for cycle, item, value, offered in self.code_accesses:
            earliest = offered if len(accesses) < 2 else max(offered, accesses[-2] + 1)
            if accesses and cycle != earliest:
                self.errors.append(f"host request offered in cycle {offered} was taken in {cycle}, but the "
                                   f"port had room from cycle {earliest}")
            start = cycle if not accesses else max(cycle, accesses[-1])
            access = lane.host_access_cycle(self.model.ram_busy[item["lane"]], start)
            accesses.append(access)
            if access + 2 <= end_cycle:
                result = None if value is None else {"rdata": value[0], "parity_error": int(value[1])}
                expected.append((access + 2, result, item, cycle))
        seen = [(entry.cycle, entry.value) for entry in self.code_responses if entry.cycle <= end_cycle]
        if len(expected) != len(seen):
            self.errors.append(f"{len(seen)} code responses seen, {len(expected)} expected")
        for number, ((cycle, value, item, taken), (seen_cycle, seen_value)) in enumerate(zip(expected, seen)):
            if value is None:
                value = seen_value
            if (cycle, value) != (seen_cycle, seen_value):
                kind = "write" if item["write"] else "read"
                self.errors.append(f"code response {number} to the {kind} of lane {item['lane']} word "
                                   f"{item['addr']} taken in cycle {taken}: seen {seen_value} in cycle "
                                   f"{seen_cycle}, model {value} in cycle {cycle}")
                break

    def check_invariants(self):
        """A slave's code phase equals its master's, and a carrier phase is the sum of its increments.

        Both are read from the design's snapshots, which are paired with the
        model's by slot and order, so a snapshot that leaves in the wrong cycle is
        still checked here.
        """
        by_frame = {}
        for entry in self.snapshots:
            key = entry.cycle - entry.value["slot"] % SLOTS_PER_LANE
            by_frame.setdefault(key, {})[entry.value["slot"]] = entry.value
        pairs = 0
        for slots in by_frame.values():
            for slot, value in slots.items():
                master = slots.get(slot - 1)
                if value["role"] != lane.ROLE_SLAVE or slot % 2 == 0 or master is None:
                    continue
                running = any(master[name] for name in ("carr_phase", "carr_freq", "code_rate", "chip", "chip_frac"))
                if master["role"] == lane.ROLE_MASTER and running:
                    pairs += 1
                    if (value["chip"], value["chip_frac"]) != (master["chip"], master["chip_frac"]):
                        self.errors.append(f"slave {slot} code phase {value['chip']}.{value['chip_frac']} "
                                           f"differs from its master's {master['chip']}.{master['chip_frac']}")

        seen_by_slot = {}
        for entry in sorted(self.snapshots, key=lambda item: item.cycle):
            seen_by_slot.setdefault(entry.value["slot"], []).append(entry.value)
        model_by_slot = {}
        for snapshot in sorted(self.model.snapshots, key=lambda item: item.cycle):
            if snapshot.cycle >= self.output_start:
                model_by_slot.setdefault(snapshot.slot, []).append(snapshot)
        sums = 0
        for slot, expected in model_by_slot.items():
            seen = seen_by_slot.get(slot, [])
            for number, snapshot in enumerate(expected):
                if snapshot.increments is None:
                    continue
                if number >= len(seen):
                    self.errors.append(f"slot {slot} has no snapshot for sample {snapshot.index}")
                    break
                sums += 1
                total = lane.phase_from_increments(snapshot.increments, snapshot.index + 1)
                if seen[number]["carr_phase"] != total:
                    self.errors.append(f"slot {slot} carrier phase {seen[number]['carr_phase']:#x} after sample "
                                       f"{snapshot.index} is not the sum of its increments {total:#x}")
        self.invariant_checks = (pairs, sums)


class RamArray:
    """The word array of a RAM wrapper's simulation model, g_flops.mem, for flipping stored bits."""

    def __init__(self, wrapper):
        self.handle = wrapper.g_flops.mem

    def flip(self, word, bit):
        element = self.handle[word]
        element.value = as_int(element.value) ^ (1 << bit)

    def width(self, word):
        return len(self.handle[word].value)


TABLE_RAMS = {lane.TABLE_STATE: "u_state", lane.TABLE_CONFIG: "u_config", lane.TABLE_UPDATE: "u_update",
              lane.TABLE_RESTART: "u_restart"}


class TableBackdoor:
    """Channel-state words of every lane at the places the specification gives for test access."""

    def __init__(self, dut):
        self.dut = dut
        # Odd slots whose last shadow write came from a pair commit, so a flip of their shadow goes
        # into the pair copy, which is the word the slot reads its config from
        self.pair_written = set()

    def locate(self, table, slot):
        lane_number, offset = divmod(slot, SLOTS_PER_LANE)
        lane_block = self.dut.g_lane[lane_number].u_lane.u_tables
        if table == lane.TABLE_SHADOW:
            if slot in self.pair_written:
                wrapper = lane_block.u_shadow_pair
            else:
                wrapper = lane_block.u_shadow_odd if offset % 2 else lane_block.u_shadow_even
            return RamArray(wrapper), offset // 2
        return RamArray(getattr(lane_block, TABLE_RAMS[table])), offset

    def generation_bits(self, slot):
        """Bits of the slot's state word that lie in its generation field."""
        ram, word = self.locate(lane.TABLE_STATE, slot)
        return state_generation_bits(ram.width(word))

    def flip(self, table, slot, bit, rng):
        """Flips `bit` of the word, or a random bit of it; returns the bit."""
        ram, word = self.locate(table, slot)
        if bit is None:
            bit = rng.randrange(ram.width(word))
        ram.flip(word, bit)
        return bit


def find_code_rams(dut):
    """The four code RAM arrays, at u_code.g_lane[L].u_ram, in lane order."""
    return [RamArray(dut.u_code.g_lane[lane_number].u_ram) for lane_number in range(LANES)]

"""Bit-exact model of the tracking lanes."""

import math
from dataclasses import dataclass, field, fields, replace

from .code import CodeRam, SecEntry, TapEntry, lfsr_step

LANES = 4
INDEX_BITS = 48
INDEX_MASK = (1 << INDEX_BITS) - 1
HALF_INDEX = 1 << (INDEX_BITS - 1)
MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1
GEN_MASK = 0xF
CHIP_MASK = (1 << 14) - 1
MIN_DUMP_SAMPLES = 512
SAMPLES_MAX = (1 << 22) - 1
LATE_DETAIL_MAX = 65535
READ_TO_DUMP = 9
READ_TO_SNAPSHOT = 10
READ_TO_RAM = 5
READ_TO_WRITE_BACK = 9
# A loop update falls due this many samples after its dump
UPDATE_DELAY = 256
# A slot's generation steps at most once per block of this many samples
STEP_BLOCK = 32

# Event arrival and error report cycles after the read cycle
READ_TO_LATE_EVENT = 4
READ_TO_CODE_EVENT = 8
READ_TO_CHECK_REPORT = 4
READ_TO_DUMP_COMMIT_REPORT = 6
# A visit that drops a bad restart entry sets the generation back with its flag update in S6
READ_TO_SETBACK = 6

ROLE_OFF = 0
ROLE_SINGLE = 1
ROLE_MASTER = 2
ROLE_SLAVE = 3

CODE_SRC_MEMORY = 0
CODE_SRC_GOLD = 1

EV_DUMP_OVERRUN = 3
EV_LATE_UPDATE = 4
EV_STATE_PARITY = 7
EV_CODE_PARITY = 8

# Event sources that share a type: the checks before the adds, and commits at a dump
SOURCE_CHECK = 0
SOURCE_DUMP_COMMIT = 1

# Channel-state tables, numbered as on state_error_table
TABLE_STATE = 0
TABLE_CONFIG = 1
TABLE_SHADOW = 2
TABLE_UPDATE = 3
TABLE_RESTART = 4
TABLE_NAMES = ("state", "config", "shadow", "update", "restart")

ACCUMULATORS = ("early_i", "early_q", "prompt_i", "prompt_q", "late_i", "late_q")

# Carrier table
COS = [round(31 * math.cos(2 * math.pi * (i + 0.5) / 64)) for i in range(64)]
SIN = [COS[(i - 16) % 64] for i in range(64)]


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def wrap32(value):
    return sext(value, 32)


def index_diff(later, earlier):
    """(later - earlier) mod 2^48 as a signed distance."""
    return sext(later - earlier, INDEX_BITS)


def is_due(index, apply_index):
    return (index - apply_index) & INDEX_MASK < HALF_INDEX


@dataclass
class SlotConfig:
    role: int = ROLE_OFF
    antenna: int = 0
    band: int = 0
    code_src: int = CODE_SRC_MEMORY
    code_index: int = 0
    code_length: int = 0
    lfsr1_init: int = 0
    lfsr2_init: int = 0
    boc: int = 0
    sec_enable: int = 0
    sec_index: int = 0
    periods: int = 0
    spacing: int = 0
    pull_in_set: int = 0
    track_set: int = 0
    carr_freq: int = 0
    code_rate: int = 0
    rel_freq: int = 0

    @property
    def stream(self):
        return 2 * self.antenna + self.band

    def as_dict(self):
        return {item.name: getattr(self, item.name) for item in fields(self)}


@dataclass
class SlotState:
    carr_phase: int = 0
    carr_freq: int = 0
    chip: int = 0
    chip_frac: int = 0
    code_rate: int = 0
    window: tuple = (0, 0, 0)
    lfsr1: int = 0
    lfsr2: int = 0
    lfsr1_count: int = 0
    periods_done: int = 0
    # Periods actually integrated, which the epoch adjust leaves alone; dump.periods reports it
    periods_integrated: int = 0
    samples: int = 0
    sec_count: int = 0
    sec_sync: int = 0
    full_periods: int = 0
    rel_phase: int = 0
    rel_freq: int = 0
    early_i: int = 0
    early_q: int = 0
    prompt_i: int = 0
    prompt_q: int = 0
    late_i: int = 0
    late_q: int = 0
    generation: int = 0
    degraded: int = 0
    restarted: int = 0

    def clear_accumulators(self):
        for name in ACCUMULATORS:
            setattr(self, name, 0)


@dataclass
class Update:
    slot: int
    generation: int
    apply_index: int
    carr_freq: int = 0
    code_rate: int = 0
    rel_freq: int = 0
    rel_phase_step: int = 0
    epoch_adjust: int = 0
    sec_adjust: int = 0
    sec_sync: int = 0
    full_periods: int = 0


@dataclass
class Restart:
    slot: int
    apply_index: int
    carr_freq: int
    code_rate: int
    generation: int = 0
    written: int = 0


@dataclass
class Dump:
    slot: int
    role: int
    generation: int
    index: int
    periods: int
    samples: int
    degraded: int
    early_i: int
    early_q: int
    prompt_i: int
    prompt_q: int
    late_i: int
    late_q: int
    slave_i: int
    slave_q: int
    carr_freq: int
    code_rate: int
    rel_freq: int
    sec_count: int
    sec_sync: int
    full_periods: int
    restarted: int = 0
    slave_restarted: int = 0
    lane: int = 0
    push_cycle: int = 0

    FIELDS = ("slot", "role", "generation", "restarted", "slave_restarted", "index", "periods", "samples",
              "degraded", "early_i", "early_q", "prompt_i", "prompt_q", "late_i", "late_q", "slave_i", "slave_q",
              "carr_freq", "code_rate", "rel_freq", "sec_count", "sec_sync", "full_periods")


@dataclass
class Snapshot:
    slot: int
    role: int
    chip: int
    chip_frac: int
    carr_phase: int
    carr_freq: int
    code_rate: int
    rel_phase: int
    restarted: int = 0
    lane: int = 0
    cycle: int = 0
    index: int = 0
    increments: list = None

    FIELDS = ("slot", "role", "restarted", "chip", "chip_frac", "carr_phase", "carr_freq", "code_rate",
              "rel_phase")

    def key(self):
        return tuple(getattr(self, name) for name in self.FIELDS)


@dataclass
class Event:
    kind: int
    slot: int
    detail: int
    index: int
    lane: int = 0
    cycle: int = 0
    source: int = SOURCE_CHECK
    taken: int = None

    def key(self):
        return (self.kind, self.slot, self.detail, self.index)


@dataclass
class StateError:
    """A channel-state parity error as the lane reports it on state_error_*."""

    cycle: int
    lane: int
    slot: int
    table: int
    source: int = SOURCE_CHECK


@dataclass
class Frame:
    index: int
    start_cycle: int
    streams: tuple
    blank: int = 0
    blanked: int = 0
    epoch_arm: int = 0
    epoch_index: int = 0


@dataclass
class Timed:
    """An entry written into a slot's table in cycle `written`, seen by visits read after it."""

    written: int
    value: object


class Entry:
    """One per-slot table entry with its writes in time order.

    A visit read in cycle C sees the last write made before C. Applying or
    dropping it consumes every write before C and leaves later ones pending,
    which is the rule that a write between the read cycle and the flag update
    keeps the flag set.
    """

    def __init__(self):
        self.writes = []
        self.written = []

    def write(self, cycle, value):
        self.writes.append(Timed(cycle, value))
        self.written.append(cycle)

    def seen(self, read_cycle):
        value = None
        for entry in self.writes:
            if entry.written < read_cycle:
                value = entry.value
        return value

    def consume(self, read_cycle):
        self.writes = [entry for entry in self.writes if entry.written >= read_cycle]

    def pending(self, cycle=None):
        """An entry waits to be applied; with a cycle, only writes made before it count."""
        return any(cycle is None or entry.written < cycle for entry in self.writes)


class Shadow:
    """Shadow config of a slot: every write kept with its cycle, so a visit reads the value it would see."""

    def __init__(self):
        self.history = [Timed(-1, SlotConfig())]

    @property
    def written(self):
        return [entry.written for entry in self.history[1:]]

    def write(self, cycle, config):
        self.history.append(Timed(cycle, config))

    def at(self, read_cycle):
        value = self.history[0].value
        for entry in self.history:
            if entry.written < read_cycle:
                value = entry.value
        return value


@dataclass
class Commit:
    pair: int


@dataclass
class Slot:
    number: int
    config: SlotConfig = field(default_factory=SlotConfig)
    state: SlotState = field(default_factory=SlotState)
    running: bool = False
    shadow: Shadow = field(default_factory=Shadow)
    # Second config of a pair commit to the even slot below, kept apart from the slot's own shadow
    pair_shadow: Shadow = field(default_factory=Shadow)
    # The active config came from pair_shadow, so a parity reload takes it from there
    config_from_pair: bool = False
    commit: Entry = field(default_factory=Entry)
    restart: Entry = field(default_factory=Entry)
    update: Entry = field(default_factory=Entry)
    # (cycle, apply index) of every restart write, and the read cycles of the visits that took one
    restart_log: list = field(default_factory=list)
    restart_taken: list = field(default_factory=list)
    zeroed: bool = True
    # Cycles in which a test flipped a stored bit, per table, and the state field of each state flip when known
    flips: dict = field(default_factory=dict)
    state_flip_fields: dict = field(default_factory=dict)
    # The state word held a flipped bit that the lane kept using, so its contents are not known
    uncertain: bool = False
    # Words the carrier has run on since the slot started, for the sum-of-increments check
    increments: list = field(default_factory=list)
    # Read cycles of visits that dropped a bad restart entry of the running slot
    dropped_restarts: list = field(default_factory=list)
    # Restarts applied so far, without the wrap of the generation, and the same count at each dump
    restart_number: int = 0
    dump_numbers: dict = field(default_factory=dict)


@dataclass
class Forward:
    """What a master's visit hands to the slave visit one cycle later."""

    master_running: bool = False
    uncertain: bool = False
    restarted: bool = False
    dumped: bool = False
    dump: Dump = None
    prompt_bit: int = 0
    carr_phase: int = 0
    chip: int = 0
    chip_frac: int = 0
    carr_freq: int = 0
    code_rate: int = 0
    rel_freq: int = None
    rel_phase_step: int = 0
    pair_commit: str = None
    slave_config: SlotConfig = None


QUIET = Forward()


class Correlator:
    """The four lanes of bk_corr, visit by visit, with inputs placed at the cycles they were taken."""

    def __init__(self, slots_per_lane=4, frame_cycles=16, lanes=LANES):
        self.slots_per_lane = slots_per_lane
        self.frame_cycles = frame_cycles
        self.lanes = lanes
        self.slots = [Slot(number) for number in range(lanes * slots_per_lane)]
        self.tap_table = [TapEntry() for _ in range(16)]
        self.sec_table = [SecEntry() for _ in range(8)]
        self.code_ram = [CodeRam() for _ in range(lanes)]
        self.dumps = []
        self.snapshots = []
        self.events = []
        self.counts = dict(overrun=0, late=0, discard=0, state_parity=0, code_parity=0, event_drop=0)
        self.count_log = []
        self.unknown_reads = []
        self.frame_index = 0
        self.read_cycle = 0
        self.state_errors = []
        # Cases a test ran into that the specification leaves open, so nothing after them is predicted
        self.unspecified = []
        self.ram_busy = [set() for _ in range(lanes)]
        # Updates applied although their dump came from before a later restart, found by counting
        # restarts without the 4-bit wrap
        self.stale_updates = []
        # (index, start cycle) of a frame, to place visits that have not run yet, and the cycle
        # before which every visit has run
        self.frame_reference = None
        self.horizon = None
        # (write cycle, slot, pair) of every restart, for the notices to the job queue
        self.restart_writes = []

    # Inputs, each with the cycle in which bk_corr took it

    def commit(self, cycle, slot, pair, start, apply_index, first, second=None):
        written = cycle + 1
        master = self.slots[slot]
        master.shadow.write(written, replace(first))
        if pair:
            self.slots[slot + 1].pair_shadow.write(written, replace(second))
        master.commit.write(written, Commit(pair=int(bool(pair))))
        if start:
            self._write_restart(written, slot, apply_index, first.carr_freq, first.code_rate, pair)

    def restart(self, cycle, slot, apply_index, carr_freq, code_rate):
        self._write_restart(cycle + 1, slot, apply_index, carr_freq, code_rate)

    def _write_restart(self, written, slot, apply_index, carr_freq, code_rate, pair=0):
        target = self.slots[slot]
        self.restart_writes.append((written, slot, int(bool(pair))))
        target.restart_log.append((written, apply_index & INDEX_MASK))
        target.restart.write(written, Restart(slot, apply_index & INDEX_MASK, wrap32(carr_freq),
                                              code_rate & MASK32, written=written))

    # Generations

    def generation_at(self, number, cycle):
        """Generation of a slot as a read in `cycle` sees it.

        A restart written while an earlier one is still pending replaces it and keeps its
        generation, so only a restart written with none pending bumps the generation.
        """
        return self.generation_count_at(number, cycle) & GEN_MASK

    def generation_count_at(self, number, cycle):
        """The generation as a read in `cycle` sees it, counted without the wrap."""
        slot = self.slots[number]
        count = 0
        previous = None
        for written, apply_index in slot.restart_log:
            if written >= cycle:
                break
            if previous is None or self._taken_between(slot, previous, written):
                count += 1
            previous = (written, apply_index)
        return count - sum(1 for done in self.setbacks(number) if done < cycle)

    def setbacks(self, number):
        """End cycles of the slot's generation set-backs.

        A visit read in cycle C that drops a bad restart entry of a running single or
        master sets the current generation back to its state's at the end of C + 6,
        unless a restart of the slot is written from C to C + 6. The dropped restart
        had stepped the generation, so a set-back undoes exactly one step.
        """
        slot = self.slots[number]
        done = []
        for read_cycle in slot.dropped_restarts:
            end = read_cycle + READ_TO_SETBACK
            if not any(read_cycle <= written <= end for written, _ in slot.restart_log):
                done.append(end)
        return done

    def stepping_writes(self, number):
        """Write cycles of the slot's restarts that stepped its generation."""
        slot = self.slots[number]
        steps = []
        previous = None
        for written, apply_index in slot.restart_log:
            if previous is None or self._taken_between(slot, previous, written):
                steps.append(written)
            previous = (written, apply_index)
        return steps

    def stepped(self, number, cycle, block_of):
        """The slot's stepped bit in `cycle`, with block_of giving the 32-sample block of a cycle.

        The bit is set at the end of a cycle whose restart write steps the generation and cleared
        at the end of the block's last cycle, the clear winning, so it is set from the cycle after
        the write to the end of the write's block.
        """
        return any(written < cycle and block_of(written) == block_of(cycle)
                   for written in self.stepping_writes(number))

    def dump_generations(self, number):
        """(index, generation count) of every dump of the slot."""
        return sorted(self.slots[number].dump_numbers.items())

    def _taken_between(self, slot, previous, cycle):
        """Whether a visit took the restart written as `previous` before `cycle`."""
        written, apply_index = previous
        if any(written < taken < cycle for taken in slot.restart_taken):
            return True
        if self.horizon is not None and cycle <= self.horizon:
            return False
        if self.frame_reference is None:
            return False
        after = written if self.horizon is None else max(written, self.horizon - 1)
        return self._first_visit_after(slot.number, after, apply_index) < cycle

    def _first_visit_after(self, number, cycle, apply_index):
        """Read cycle of the slot's first visit after `cycle` in a frame at or after apply_index."""
        index0, start0 = self.frame_reference
        offset = number % self.slots_per_lane
        frames = (cycle - start0 - offset) // self.frame_cycles + 1
        index = (index0 + frames) & INDEX_MASK
        if not is_due(index, apply_index):
            frames += index_diff(apply_index, index)
        return start0 + frames * self.frame_cycles + offset

    def _take_restart(self, slot, read_cycle):
        if slot.restart.seen(read_cycle) is not None:
            slot.restart_taken.append(read_cycle)
        slot.restart.consume(read_cycle)

    def restart_notices(self):
        """(cycle, slot, pair, generation) of restart_written_valid pulses, one cycle after each write."""
        notices = [(written + 1, slot, pair, self.generation_at(slot, written + 1))
                   for written, slot, pair in self.restart_writes]
        return sorted(notices)

    def setback_notices(self):
        """(cycle, lane, slot, generation) of setback_valid pulses, one cycle after each set-back."""
        notices = []
        for slot in self.slots:
            for end in self.setbacks(slot.number):
                notices.append((end + 1, slot.number // self.slots_per_lane, slot.number,
                                self.generation_at(slot.number, end + 1)))
        return sorted(notices)

    def update(self, cycle, update):
        """Loop update taken in `cycle`; returns False when the generation check drops it."""
        target = self.slots[update.slot]
        if (update.generation & GEN_MASK) != self.generation_at(update.slot, cycle + 1):
            self._count("discard", cycle + 1)
            return False
        target.update.write(cycle + 1, replace(update))
        return True

    def flip(self, cycle, slot, table, state_field=None):
        """A test flipped one bit of slot's word in `table` during `cycle`.

        For the state table, state_field names the field that holds the bit
        ("generation"), when the test knows it. Any other flipped state bit
        leaves the slot's outputs unknown.
        """
        target = self.slots[slot]
        target.flips.setdefault(table, []).append(cycle)
        if table == TABLE_STATE and state_field is not None:
            target.state_flip_fields[cycle] = state_field

    def _count(self, name, cycle):
        self.counts[name] += 1
        self.count_log.append((name, cycle))

    # Frames

    def frame(self, frame):
        self.frame_index = frame.index
        self.frame_reference = (frame.index, frame.start_cycle)
        for lane in range(self.lanes):
            forward = None
            for offset in range(self.slots_per_lane):
                number = lane * self.slots_per_lane + offset
                read_cycle = frame.start_cycle + offset
                self.read_cycle = read_cycle
                slot = self.slots[number]
                even = number % 2 == 0
                quiet = slot.zeroed and slot.config.role == ROLE_OFF and not slot.commit.writes \
                    and not slot.restart.writes and not slot.update.writes
                if quiet and (even or forward.pair_commit is None):
                    if slot.flips:
                        self._settle_flips(slot, read_cycle)
                    self._snapshot(slot, lane, frame, read_cycle, None)
                    if even:
                        forward = QUIET
                    continue
                if even:
                    forward = self._visit(slot, lane, frame, read_cycle)
                else:
                    self._odd_visit(slot, lane, frame, read_cycle, forward)
        self.horizon = frame.start_cycle + self.frame_cycles

    def _odd_visit(self, slot, lane, frame, read_cycle, forward):
        """Odd slot: the pair's at-once config, then its own commit under its own conditions."""
        index = frame.index
        self._check_tables(slot, lane, read_cycle, index)
        if forward.pair_commit == "now":
            self._apply_config(slot, forward.slave_config, from_pair=True)

        # Own commit at once, judged after the pair's
        if slot.commit.seen(read_cycle) is not None:
            role = slot.config.role
            if role == ROLE_SLAVE:
                idle = not forward.master_running
            else:
                idle = role == ROLE_OFF or not slot.running
            restart = slot.restart.seen(read_cycle)
            if idle or (restart is not None and is_due(index, restart.apply_index)):
                self._commit_now(slot, lane, read_cycle, index)

        if slot.config.role == ROLE_SLAVE:
            self._slave_visit(slot, lane, frame, read_cycle, forward)
            return
        if forward.dumped:
            self._lone_master_dump(forward.dump, read_cycle)
        self._visit(slot, lane, frame, read_cycle, forward, checked=True)

    def _lone_master_dump(self, dump, read_cycle):
        """The master's part of a pair dump whose slave left SLAVE at once in the same frame."""
        # degraded stays the master's own, because the slave's integration is dropped with the rest of it
        dump.role = ROLE_SINGLE
        dump.slave_i = 0
        dump.slave_q = 0
        dump.rel_freq = 0
        dump.push_cycle = read_cycle + READ_TO_DUMP
        self.dumps.append(dump)

    def _apply_config(self, slot, config, from_pair=False):
        old = slot.config.role
        new = config.role
        slot.config = replace(config)
        slot.config_from_pair = from_pair
        if new == ROLE_OFF:
            self._stop(slot)
        elif new in (ROLE_SINGLE, ROLE_MASTER):
            if old in (ROLE_OFF, ROLE_SLAVE):
                self._stop(slot)
        elif new == ROLE_SLAVE and old != ROLE_SLAVE:
            slot.running = False
            self._init_slave(slot)

    def _stop(self, slot):
        slot.running = False
        if not slot.zeroed:
            slot.state = SlotState()
            slot.zeroed = True
        slot.uncertain = False
        slot.increments = []

    def _turn_off(self, slot):
        slot.config = replace(slot.config, role=ROLE_OFF)
        self._stop(slot)

    def _init_slave(self, slot):
        slot.zeroed = False
        slot.uncertain = False
        state = slot.state
        state.rel_phase = 0
        state.rel_freq = wrap32(slot.config.rel_freq)
        state.clear_accumulators()
        state.degraded = 0
        state.restarted = 1

    # Channel-state parity

    def _bad(self, slot, table, read_cycle):
        """A read in read_cycle finds a flipped bit that no later write of the word has replaced."""
        flips = [cycle for cycle in slot.flips.get(table, ()) if cycle < read_cycle]
        if not flips:
            return False
        if table in (TABLE_STATE, TABLE_CONFIG):
            return True
        written = {TABLE_SHADOW: slot.shadow.written + slot.pair_shadow.written, TABLE_UPDATE: slot.update.written,
                   TABLE_RESTART: slot.restart.written}[table]
        last = max(flips)
        if last in written:
            self.unspecified.append(f"slot {slot.number}: a bit of its {TABLE_NAMES[table]} word was flipped in "
                                    f"the cycle in which the word was written")
        return not any(last < cycle < read_cycle for cycle in written)

    def _settle_flips(self, slot, read_cycle):
        """Every visit writes the state and active config back, which replaces a flipped word."""
        for table in (TABLE_STATE, TABLE_CONFIG):
            flips = slot.flips.get(table)
            if not flips:
                continue
            if any(read_cycle <= cycle <= read_cycle + READ_TO_WRITE_BACK for cycle in flips):
                self.unspecified.append(f"slot {slot.number}: a bit of its {TABLE_NAMES[table]} word was flipped "
                                        f"during the visit read in cycle {read_cycle}")
            slot.flips[table] = [cycle for cycle in flips if cycle > read_cycle + READ_TO_WRITE_BACK]

    def _generation_flip_only(self, slot, read_cycle):
        """Every flip the state word holds in this read is a bit of its generation field."""
        flips = [cycle for cycle in slot.flips.get(TABLE_STATE, ()) if cycle < read_cycle]
        return bool(flips) and all(slot.state_flip_fields.get(cycle) == "generation" for cycle in flips)

    def _rebuild_state(self, slot, read_cycle, pending):
        """Generation and restart mark of a running single or master whose state word failed.

        With no restart pending the current generation is the one the slot's
        last applied restart stored. A pending restart stepped it when it was
        written, so the state's is one less. The flags are those of the read
        cycle, before a bad restart entry is dropped, and a restart that is due
        in this visit overwrites both fields when it applies.
        """
        current = self.generation_at(slot.number, read_cycle)
        slot.state.generation = (current - int(pending)) & GEN_MASK
        slot.state.restarted = 0

    def _check_tables(self, slot, lane, read_cycle, index):
        """Parity of the words the visit uses, and what an error does to the slot."""
        failed = []
        generation_only = False
        restart_flag = slot.restart.seen(read_cycle) is not None
        if slot.flips:
            generation_only = self._generation_flip_only(slot, read_cycle)
            if slot.config.role != ROLE_OFF:
                failed += [table for table in (TABLE_STATE, TABLE_CONFIG) if self._bad(slot, table, read_cycle)]
            if slot.update.seen(read_cycle) is not None and self._bad(slot, TABLE_UPDATE, read_cycle):
                failed.append(TABLE_UPDATE)
            if slot.restart.seen(read_cycle) is not None and self._bad(slot, TABLE_RESTART, read_cycle):
                failed.append(TABLE_RESTART)
            self._settle_flips(slot, read_cycle)
        if not failed:
            return

        if slot.commit.seen(read_cycle) is not None:
            self.unspecified.append(f"slot {slot.number}: parity error while a commit is pending, so the reload "
                                    f"takes the new shadow")
        shadow_bad = self._bad(slot, TABLE_SHADOW, read_cycle)
        if shadow_bad:
            failed.append(TABLE_SHADOW)
        if TABLE_UPDATE in failed:
            slot.update.consume(read_cycle)
        if TABLE_RESTART in failed:
            self._take_restart(slot, read_cycle)
        if shadow_bad:
            self._turn_off(slot)
        else:
            self._apply_config(slot, self._reload_source(slot).at(read_cycle), slot.config_from_pair)
            if TABLE_STATE in failed and not slot.zeroed and not generation_only:
                slot.uncertain = True
            if slot.config.role != ROLE_OFF:
                slot.state.degraded = 1
                slot.zeroed = False
        runs = slot.running and slot.config.role in (ROLE_SINGLE, ROLE_MASTER)
        if TABLE_STATE in failed and runs:
            self._rebuild_state(slot, read_cycle, restart_flag)
        if TABLE_RESTART in failed and runs:
            slot.dropped_restarts.append(read_cycle)
        self._state_error(slot, lane, read_cycle, index, min(failed), int(shadow_bad), SOURCE_CHECK)

    def _commit_config(self, slot, lane, read_cycle, source):
        """The shadow a commit applies, or None when its word fails and the slot is turned OFF."""
        if not self._bad(slot, TABLE_SHADOW, read_cycle):
            return slot.shadow.at(read_cycle)
        self._turn_off(slot)
        self._state_error(slot, lane, read_cycle, self.frame_index, TABLE_SHADOW, 1, source)
        return None

    def _state_error(self, slot, lane, read_cycle, index, table, detail, source):
        delay = READ_TO_CHECK_REPORT if source == SOURCE_CHECK else READ_TO_DUMP_COMMIT_REPORT
        cycle = read_cycle + delay
        self.state_errors.append(StateError(cycle, lane, slot.number, table, source))
        self._count("state_parity", read_cycle)
        self.events.append(Event(EV_STATE_PARITY, slot.number, detail, index, lane, cycle, source))

    def _uncertain_output(self, slot, what):
        if slot.uncertain:
            self.unspecified.append(f"slot {slot.number}: {what} made from a state word with a flipped bit")

    # Code chips

    def _gold_length(self, config):
        entry = self.tap_table[config.code_index & 0xF]
        return min(max(entry.length, 2), 14), entry

    def _gold_load(self, state, config):
        length, _ = self._gold_length(config)
        mask = (1 << length) - 1
        state.lfsr1 = config.lfsr1_init & mask
        state.lfsr2 = config.lfsr2_init & mask
        state.lfsr1_count = 0

    def _gold_step(self, state, config):
        length, entry = self._gold_length(config)
        mask = (1 << length) - 1
        state.lfsr2 = lfsr_step(state.lfsr2 & mask, entry.taps2 & mask, length)
        count = (state.lfsr1_count + 1) & CHIP_MASK
        if entry.reset_count != 0 and count == entry.reset_count:
            state.lfsr1 = config.lfsr1_init & mask
            state.lfsr1_count = 0
        else:
            state.lfsr1 = lfsr_step(state.lfsr1 & mask, entry.taps1 & mask, length)
            state.lfsr1_count = count

    def _memory_chip(self, slot, lane, chip, index):
        config = slot.config
        if config.code_index > 13:
            return 0
        word = 128 * config.code_index + (chip % 4096) // 32
        self._uncertain_output(slot, f"code RAM read at sample {index}")
        self.ram_busy[lane].add(self.read_cycle + READ_TO_RAM)
        if not self.code_ram[lane].known(word):
            self.unknown_reads.append((slot.number, lane, word))
        data, error = self.code_ram[lane].read(word)
        if error:
            self.events.append(Event(EV_CODE_PARITY, slot.number, (lane << 11) | word, index, lane,
                                     self.read_cycle + READ_TO_CODE_EVENT))
            self._count("code_parity", self.read_cycle)
            slot.state.degraded = 1
        return (data >> (chip % 32)) & 1

    def _restart_code(self, slot, lane, index):
        state, config = slot.state, slot.config
        state.chip = 0
        state.chip_frac = 0
        if config.code_src == CODE_SRC_GOLD:
            self._gold_load(state, config)
            chip0 = (state.lfsr1 ^ state.lfsr2) & 1
            self._gold_step(state, config)
            chip1 = (state.lfsr1 ^ state.lfsr2) & 1
        else:
            length = max(config.code_length, 1)
            chip0 = self._memory_chip(slot, lane, 0, index)
            chip1 = self._memory_chip_unchecked(slot, lane, 1 % length)
        state.window = (chip0, chip0, chip1)

    def _memory_chip_unchecked(self, slot, lane, chip):
        # Chips 0 and 1 share a word, so the restart makes one read and one parity check
        config = slot.config
        if config.code_index > 13:
            return 0
        word = 128 * config.code_index + (chip % 4096) // 32
        data, _ = self.code_ram[lane].read(word)
        return (data >> (chip % 32)) & 1

    def _fetch_chip(self, slot, lane, chip, index):
        state, config = slot.state, slot.config
        if config.code_src == CODE_SRC_GOLD:
            if chip == 0:
                self._gold_load(state, config)
            else:
                self._gold_step(state, config)
            return (state.lfsr1 ^ state.lfsr2) & 1
        return self._memory_chip(slot, lane, chip, index)

    # Visits

    def _visit(self, slot, lane, frame, read_cycle, pair_forward=None, checked=False):
        """Visit of a single, master, idle or OFF slot.

        Returns what the next slot needs if it is the slave. pair_forward is
        set for an odd slot and carries a pair commit decided by the master.
        For an odd slot the checks and its own at-once commit are already done.
        """
        index = frame.index
        if not checked:
            self._check_tables(slot, lane, read_cycle, index)
        config = slot.config
        commit = slot.commit.seen(read_cycle)
        restart = slot.restart.seen(read_cycle)
        due = restart is not None and is_due(index, restart.apply_index)
        idle = config.role == ROLE_OFF or (config.role in (ROLE_SINGLE, ROLE_MASTER) and not slot.running)
        has_next = slot.number % 2 == 0 and slot.number + 1 < len(self.slots)
        pair_commit = has_next and commit is not None and commit.pair

        forward = Forward()
        if pair_commit:
            forward.slave_config = self._pair_slave_config(slot, read_cycle)

        # Commit at once
        if commit is not None and not checked and (idle or due):
            self._commit_now(slot, lane, read_cycle, index)
            commit = None
            if pair_commit:
                forward.pair_commit = "now"
            config = slot.config

        # Restart
        if due:
            self._take_restart(slot, read_cycle)
            if config.role in (ROLE_SINGLE, ROLE_MASTER):
                self._restart(slot, lane, restart, index)
                forward.restarted = True

        state = slot.state
        running = config.role in (ROLE_SINGLE, ROLE_MASTER) and slot.running
        pair = running and config.role == ROLE_MASTER and has_next \
            and self.slots[slot.number + 1].config.role == ROLE_SLAVE

        # Loop update
        update = slot.update.seen(read_cycle)
        applied = None
        if update is not None:
            if not running:
                self._discard(slot, read_cycle)
            elif not is_due(index, update.apply_index):
                pass
            elif (update.generation & GEN_MASK) != self.generation_at(slot.number, read_cycle):
                self._discard(slot, read_cycle)
            else:
                slot.update.consume(read_cycle)
                applied = update
                late = (index - update.apply_index) & INDEX_MASK
                if late:
                    self._count("late", read_cycle)
                    self.events.append(Event(EV_LATE_UPDATE, slot.number, min(late, LATE_DETAIL_MAX), index,
                                             lane, read_cycle + READ_TO_LATE_EVENT))
                source = slot.dump_numbers.get((update.apply_index - UPDATE_DELAY) & INDEX_MASK)
                if source is not None and source != slot.restart_number:
                    self.stale_updates.append((slot.number, update.apply_index, source, slot.restart_number))
                self._apply_update(slot, update)
                slot.increments.append((index, state.carr_freq, "update"))

        if not running:
            if config.role != ROLE_SLAVE:
                self._stop(slot)
            else:
                state.restarted = 1
            self._snapshot(slot, lane, frame, read_cycle, None)
            self._end_commits(slot, lane, read_cycle, False, pair_forward)
            return forward

        # Replicas of sample k
        spacing = min(config.spacing, 16) << 27
        frac = state.chip_frac
        previous, current, following = state.window
        early_sum = frac + spacing
        early_frac = early_sum & MASK32
        early_chip = following if early_sum >> 32 else current
        late_frac = (frac - spacing) & MASK32
        late_chip = previous if frac < spacing else current
        sec_entry = self.sec_table[config.sec_index & 7]
        sec_bit = config.sec_enable & state.sec_sync & sec_entry.chip(state.sec_count & 0x7F)
        boc = config.boc & 1
        early_bit = early_chip ^ (boc & (early_frac >> 31)) ^ sec_bit
        prompt_bit = current ^ (boc & (frac >> 31)) ^ sec_bit
        late_bit = late_chip ^ (boc & (late_frac >> 31)) ^ sec_bit

        # Wipe and accumulate; the sums are wrapped to 32 bits when they leave in a dump
        carr_phase = state.carr_phase
        if not (frame.blank or frame.blanked):
            wipe_i, wipe_q = self._wipe(frame, config.stream, carr_phase)
            if early_bit:
                state.early_i -= wipe_i
                state.early_q -= wipe_q
            else:
                state.early_i += wipe_i
                state.early_q += wipe_q
            if prompt_bit:
                state.prompt_i -= wipe_i
                state.prompt_q -= wipe_q
            else:
                state.prompt_i += wipe_i
                state.prompt_q += wipe_q
            if late_bit:
                state.late_i -= wipe_i
                state.late_q -= wipe_q
            else:
                state.late_i += wipe_i
                state.late_q += wipe_q

        # Carrier and code adds
        state.carr_phase = (carr_phase + state.carr_freq) & MASK64
        old_chip = state.chip
        frac_sum = frac + state.code_rate
        advance = frac_sum >> 32
        state.chip_frac = frac_sum & MASK32
        length = config.code_length
        epoch = bool(advance) and old_chip + 1 >= length
        if advance:
            state.chip = 0 if old_chip + 1 >= length else (old_chip + 1) & CHIP_MASK
            fetch = (old_chip + 2) % length if length else 0
            chip = self._fetch_chip(slot, lane, fetch, index)
            state.window = (current, following, chip)

        # Integration and dump
        samples_now = state.samples + 1
        periods = config.periods if state.full_periods else 1
        dump = None
        if epoch and state.periods_done + 1 >= periods and samples_now >= MIN_DUMP_SAMPLES:
            dump = Dump(
                slot=slot.number, role=ROLE_MASTER if pair else ROLE_SINGLE,
                generation=state.generation, index=index,
                periods=min(state.periods_integrated + 1, 31), samples=samples_now & SAMPLES_MAX,
                degraded=state.degraded,
                early_i=wrap32(state.early_i), early_q=wrap32(state.early_q),
                prompt_i=wrap32(state.prompt_i), prompt_q=wrap32(state.prompt_q),
                late_i=wrap32(state.late_i), late_q=wrap32(state.late_q),
                slave_i=0, slave_q=0, carr_freq=state.carr_freq, code_rate=state.code_rate,
                rel_freq=0, sec_count=state.sec_count, sec_sync=state.sec_sync,
                full_periods=state.full_periods, restarted=state.restarted, lane=lane,
                push_cycle=read_cycle + READ_TO_DUMP)
            state.restarted = 0
            slot.dump_numbers[index] = slot.restart_number
            state.periods_done = 0
            state.periods_integrated = 0
            state.samples = 0
            state.clear_accumulators()
            state.degraded = 0
        else:
            if epoch:
                state.periods_done = min(state.periods_done + 1, 31)
                state.periods_integrated = min(state.periods_integrated + 1, 31)
            state.samples = min(samples_now, SAMPLES_MAX)
        if epoch:
            state.sec_count = 0 if state.sec_count + 1 >= sec_entry.length else (state.sec_count + 1) & 0xFF

        forward.master_running = config.role == ROLE_MASTER
        forward.uncertain = slot.uncertain
        forward.prompt_bit = prompt_bit
        forward.carr_phase = carr_phase
        forward.chip = state.chip
        forward.chip_frac = state.chip_frac
        forward.carr_freq = state.carr_freq
        forward.code_rate = state.code_rate
        if applied is not None and pair:
            forward.rel_freq = wrap32(applied.rel_freq)
            forward.rel_phase_step = wrap32(applied.rel_phase_step)
        if dump is not None:
            self._uncertain_output(slot, f"dump at sample {index}")
            if pair:
                forward.dumped = True
                forward.dump = dump
            else:
                self.dumps.append(dump)

        # The snapshot shows the role the visit ran with, before the commits at its end
        snapshot = None
        if self._epoch(frame):
            self._uncertain_output(slot, f"snapshot at sample {index}")
            snapshot = Snapshot(slot.number, config.role, state.chip, state.chip_frac, state.carr_phase,
                                state.carr_freq, state.code_rate, 0, state.restarted,
                                increments=list(slot.increments))

        own_at_dump = dump is not None and commit is not None
        if own_at_dump and pair_commit:
            forward.pair_commit = "dump"
        self._end_commits(slot, lane, read_cycle, own_at_dump, pair_forward, pair_commit)
        if snapshot is not None:
            self._snapshot(slot, lane, frame, read_cycle, snapshot)
        return forward

    def _end_commits(self, slot, lane, read_cycle, own_at_dump, pair_forward, pair_commit=False):
        """Commits at the end of a visit: the slot's own at its dump, and a pair's decided by the master.

        When both fall here the slot ends with its own config, and its state
        changes once, from the role it ran with to the role of that config.
        """
        pair_at_dump = pair_forward is not None and pair_forward.pair_commit == "dump"
        if own_at_dump:
            config = self._commit_config(slot, lane, read_cycle, SOURCE_DUMP_COMMIT)
            slot.commit.consume(read_cycle)
            if config is None:
                if pair_commit or pair_at_dump:
                    self.unspecified.append(f"slot {slot.number}: shadow parity error in a commit at a dump "
                                            f"that meets a pair commit")
                return
            self._apply_config(slot, config)
        elif pair_at_dump:
            self._apply_config(slot, pair_forward.slave_config, from_pair=True)

    def _commit_now(self, slot, lane, read_cycle, index):
        """A pending commit that applies before the sample is processed."""
        commit = slot.commit.seen(read_cycle)
        config = self._commit_config(slot, lane, read_cycle, SOURCE_CHECK)
        slot.commit.consume(read_cycle)
        if config is None:
            if commit.pair:
                self.unspecified.append(f"slot {slot.number}: shadow parity error in an at-once pair commit")
            return
        self._apply_config(slot, config)

    def _pair_slave_config(self, slot, read_cycle):
        partner = self.slots[slot.number + 1]
        if self._bad(partner, TABLE_SHADOW, read_cycle):
            self.unspecified.append(f"slot {partner.number}: shadow parity error in the slave half of a pair commit")
        return partner.pair_shadow.at(read_cycle)

    @staticmethod
    def _reload_source(slot):
        return slot.pair_shadow if slot.config_from_pair else slot.shadow

    def _restart(self, slot, lane, restart, index):
        state = slot.state
        slot.running = True
        slot.zeroed = False
        state.generation = self.generation_at(slot.number, restart.written + 1)
        slot.restart_number = self.generation_count_at(slot.number, restart.written + 1)
        state.periods_done = 0
        state.periods_integrated = 0
        state.samples = 0
        state.sec_count = 0
        state.sec_sync = 0
        state.full_periods = 0
        state.degraded = 0
        state.restarted = 1
        state.clear_accumulators()
        state.carr_freq = restart.carr_freq
        state.code_rate = restart.code_rate
        self._restart_code(slot, lane, index)
        slot.increments.append((index, state.carr_freq, "restart"))

    def _discard(self, slot, read_cycle):
        slot.update.consume(read_cycle)
        self._count("discard", read_cycle)

    def _slave_visit(self, slot, lane, frame, read_cycle, forward):
        index = frame.index
        own = slot.commit.seen(read_cycle)
        running = forward.master_running

        # A restart or update in a slave slot is consumed and does nothing else
        restart = slot.restart.seen(read_cycle)
        if restart is not None and is_due(index, restart.apply_index):
            self._take_restart(slot, read_cycle)
        if slot.update.seen(read_cycle) is not None:
            self._discard(slot, read_cycle)

        state = slot.state
        if running and forward.restarted:
            self._init_slave(slot)
        if running and forward.uncertain:
            slot.uncertain = True
        if not running:
            state.restarted = 1

        if running:
            if forward.rel_freq is not None:
                state.rel_freq = forward.rel_freq
            rel_phase = state.rel_phase
            if not (frame.blank or frame.blanked):
                phase = (forward.carr_phase + sext(rel_phase, 48)) & MASK64
                wipe_i, wipe_q = self._wipe(frame, slot.config.stream, phase)
                if forward.prompt_bit:
                    state.prompt_i -= wipe_i
                    state.prompt_q -= wipe_q
                else:
                    state.prompt_i += wipe_i
                    state.prompt_q += wipe_q
            state.rel_phase = (rel_phase + sext(state.rel_freq, 32)
                               + sext(forward.rel_phase_step, 32)) & MASK48
            if forward.dumped:
                self._uncertain_output(slot, f"pair dump at sample {index}")
                dump = forward.dump
                dump.slave_i = wrap32(state.prompt_i)
                dump.slave_q = wrap32(state.prompt_q)
                dump.rel_freq = state.rel_freq
                dump.degraded |= state.degraded
                dump.slave_restarted = state.restarted
                dump.push_cycle = read_cycle + READ_TO_DUMP
                self.dumps.append(dump)
                state.prompt_i = 0
                state.prompt_q = 0
                state.degraded = 0
                state.restarted = 0
        snapshot = None
        if self._epoch(frame):
            self._uncertain_output(slot, f"snapshot at sample {index}")
            if running:
                master_next = (forward.carr_phase + forward.carr_freq) & MASK64
                snapshot = Snapshot(slot.number, ROLE_SLAVE, forward.chip, forward.chip_frac,
                                    (master_next + sext(state.rel_phase, 48)) & MASK64,
                                    forward.carr_freq, forward.code_rate, sext(state.rel_phase, 48),
                                    state.restarted)
            else:
                snapshot = Snapshot(slot.number, ROLE_SLAVE, 0, 0, 0, 0, 0, sext(state.rel_phase, 48),
                                    state.restarted)

        self._end_commits(slot, lane, read_cycle, own is not None and running and forward.dumped, forward)
        if snapshot is not None:
            self._snapshot(slot, lane, frame, read_cycle, snapshot)

    def _apply_update(self, slot, update):
        state, config = slot.state, slot.config
        state.carr_freq = wrap32(update.carr_freq)
        state.code_rate = update.code_rate & MASK32
        periods = config.periods if update.full_periods else 1
        total = state.periods_done + (update.epoch_adjust & 0x1F)
        if total >= periods:
            total -= periods
        state.periods_done = min(total, 31)
        sec_length = self.sec_table[config.sec_index & 7].length
        total = state.sec_count + (update.sec_adjust & 0xFF)
        if total >= sec_length:
            total -= sec_length
        state.sec_count = total & 0xFF
        state.sec_sync = update.sec_sync & 1
        state.full_periods = update.full_periods & 1

    def _wipe(self, frame, stream, phase):
        i_sample, q_sample = frame.streams[stream]
        index = (phase >> 26) & 63
        cos, sin = COS[index], SIN[index]
        return i_sample * cos + q_sample * sin, q_sample * cos - i_sample * sin

    @staticmethod
    def _epoch(frame):
        return frame.epoch_arm and frame.index == frame.epoch_index

    def _snapshot(self, slot, lane, frame, read_cycle, snapshot):
        if not self._epoch(frame):
            return
        if snapshot is None:
            role = slot.config.role
            rel = sext(slot.state.rel_phase, 48) if role == ROLE_SLAVE else 0
            snapshot = Snapshot(slot.number, role, 0, 0, 0, 0, 0, rel, slot.state.restarted)
        snapshot.lane = lane
        snapshot.cycle = read_cycle + READ_TO_SNAPSHOT
        snapshot.index = frame.index
        self.snapshots.append(snapshot)

    # Status

    def status(self, slot, cycle):
        target = self.slots[slot]
        return dict(role=target.config.role, generation=self.generation_at(slot, cycle),
                    config_pending=target.commit.pending(cycle), restart_pending=target.restart.pending(cycle))


def host_access_cycle(ram_busy, taken):
    """Cycle in which a host request taken in `taken` reaches its lane's RAM: the first free one after it."""
    cycle = taken + 1
    while cycle in ram_busy:
        cycle += 1
    return cycle


class DumpOutput:
    """Lane dump FIFOs and the round-robin arbiter into the output register, cycle by cycle."""

    def __init__(self, slots_per_lane=4, lanes=LANES):
        self.depth = slots_per_lane
        self.lanes = lanes

    def run(self, dumps, ready, end_cycle):
        """Plays the pushes against ready(cycle); returns (delivered, dropped), delivered as (cycle, dump)."""
        pushes = {}
        for dump in dumps:
            pushes.setdefault(dump.push_cycle, []).append(dump)
        fifos = [[] for _ in range(self.lanes)]
        output = None
        in_flight = None
        last_lane = self.lanes - 1
        delivered = []
        dropped = []
        cycle = min(pushes) if pushes else 0
        while cycle <= end_cycle:
            if in_flight is not None and in_flight[1] == cycle:
                output = in_flight[0]
                in_flight = None
            taken = output is not None and ready(cycle)
            if taken:
                delivered.append((cycle, output))
            can_pop = in_flight is None and (output is None or taken)
            popped = None
            if can_pop:
                for step in range(1, self.lanes + 1):
                    lane = (last_lane + step) % self.lanes
                    visible = [entry for entry in fifos[lane] if entry[0] < cycle]
                    if visible:
                        popped = lane
                        break
            for dump in sorted(pushes.get(cycle, []), key=lambda item: item.lane):
                if len(fifos[dump.lane]) >= self.depth:
                    dropped.append(dump)
                else:
                    fifos[dump.lane].append((cycle, dump))
            if popped is not None:
                _, dump = fifos[popped].pop(0)
                in_flight = (dump, cycle + 2)
                last_lane = popped
            if taken:
                output = None
            cycle += 1
        return delivered, dropped


class EventOutput:
    """Per-lane, per-source holding registers and the one output register, for judging dropped events."""

    def run(self, events, ready, end_cycle):
        """Returns (kept, dropped); a kept event has `taken` set to its handshake cycle, if there was one.

        An event is tested against its holding register in its arrival cycle and
        held from the next. A free output register takes the first held event in
        the order of type, lane and source, and offers it from the cycle after.
        """
        arrivals = sorted(events, key=lambda event: (event.cycle, event.kind, event.lane, event.source))
        held = {}
        output = None
        kept, dropped = [], []
        position = 0
        cycle = arrivals[0].cycle if arrivals else end_cycle + 1
        while cycle <= end_cycle and (position < len(arrivals) or held or output is not None):
            if output is not None and ready(cycle):
                output.taken = cycle
                output = None
            if output is None and held:
                output = held.pop(min(held))
                kept.append(output)
            while position < len(arrivals) and arrivals[position].cycle == cycle:
                event = replace(arrivals[position], taken=None)
                source = (event.kind, event.lane, event.source)
                if source in held:
                    dropped.append(event)
                else:
                    held[source] = event
                position += 1
            cycle += 1
        kept += list(held.values()) + [replace(event, taken=None) for event in arrivals[position:]]
        return kept, dropped


def state_error_reports(errors):
    """What state_error_* show: one error per lane and cycle, the check's over a commit's at a dump."""
    shown = {}
    for error in errors:
        key = (error.cycle, error.lane)
        if key not in shown or error.source < shown[key].source:
            shown[key] = error
    return sorted(shown.values(), key=lambda error: (error.cycle, error.lane))


def overrun_events(dropped):
    return [Event(EV_DUMP_OVERRUN, dump.slot, dump.lane, dump.index, dump.lane, dump.push_cycle) for dump in dropped]


def restart_take_errors(corr, number, takes, block_of, slack):
    """Checks a slot's restart takes against the 32-sample step limit.

    `takes` holds (label, offered cycle, taken cycle) of every restart of the slot in the order
    taken. None is taken while the slot's stepped bit is set, each is taken within `slack` cycles of
    the first cycle at or after its offer in which the bit is clear, and no block holds two steps.
    """
    errors = []
    for label, offered, taken in takes:
        if corr.stepped(number, taken, block_of):
            errors.append(f"{label} taken in cycle {taken} of block {block_of(taken)}, while the slot's "
                          f"generation had stepped in that block")
        clear = offered
        while corr.stepped(number, clear, block_of):
            clear += 1
        if taken - clear > slack:
            errors.append(f"{label} offered in cycle {offered}, free from cycle {clear}, taken {taken - clear} "
                          f"cycles later")
    blocks = [block_of(written) for written in corr.stepping_writes(number)]
    doubled = sorted({block for block in blocks if blocks.count(block) > 1})
    if doubled:
        errors.append(f"slot {number} stepped its generation twice in blocks {doubled}")
    return errors


def phase_from_increments(increments, end_index):
    """Carrier phase at end_index from the frequency words a slot has run on since it started.

    increments holds (sample, word, reason) in time order, each word in force
    from its sample up to the next entry. The phase is formed by multiplying
    each word by its span, not by the per-sample add of the visits.
    """
    phase = 0
    entries = [entry for entry in increments if index_diff(entry[0], end_index) < 0]
    for number, (sample, word, _) in enumerate(entries):
        stop = entries[number + 1][0] if number + 1 < len(entries) else end_index
        phase += index_diff(stop, sample) * word
    return phase & MASK64


def counts_between(count_log, first_cycle, last_cycle):
    """Counter increments the model made in visits read from first_cycle to last_cycle."""
    totals = {}
    for name, cycle in count_log:
        if first_cycle <= cycle <= last_cycle:
            totals[name] = totals.get(name, 0) + 1
    return totals

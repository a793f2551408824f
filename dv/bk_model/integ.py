"""Bit-exact model of the lock detector and integrity manager (bk_lock, bk_integ)."""

import math
from dataclasses import dataclass, field, replace

from . import cn0
from .loop import LOOP_COAST, LOOP_PULL_IN, LOOP_SEED, LOOP_TRACK

INDEX_BITS = 48
INDEX_MASK = (1 << INDEX_BITS) - 1
HALF_INDEX = 1 << (INDEX_BITS - 1)
MASK32 = (1 << 32) - 1
UPDATE_DELAY = 256

ROLE_OFF = 0
ROLE_SINGLE = 1
ROLE_MASTER = 2
ROLE_SLAVE = 3

CH_OFF = 0
CH_PULL_IN = 1
CH_TRACK = 2
CH_DEGRADED = 3
CH_LOST = 4

SL_WAIT_MASTER = 0
SL_SEED = 1
SL_TRACK = 2
SL_DEGRADED = 3
SL_LOST = 4

EV_FE_UNDERFLOW = 0
EV_FE_OVERFLOW = 1
EV_FE_WINDOW = 2
EV_DUMP_OVERRUN = 3
EV_LATE_UPDATE = 4
EV_SLIP = 5
EV_STATE = 6
EV_STATE_PARITY = 7
EV_CODE_PARITY = 8
EV_HANDOFF = 9
EV_HANDOFF_CANCEL = 10
EV_ACQ_DONE = 11
EV_EPOCH_SKIP = 12
EV_RING_DROP = 13

REASON_NONE = 0
REASON_COMMIT = 1
REASON_RESTART = 2
REASON_LOSS = 3
REASON_INNOVATION = 4
REASON_POWER = 5
REASON_MASTER_LOST = 6
REASON_PARITY = 7
REASON_HANDOFF = 8
REASON_LOCK = 9

CAUSE_INNOVATION = 0
CAUSE_LOCK_DROP = 1
CAUSE_BETWEEN_BAND = 2
CAUSE_RESEED = 3

EVENT_DEPTH = 64
NAV_QUEUE_DEPTH = 4
SYMBOLS_PER_PACKET = 48
NUM_PARTNERS = 56
EPOCH_HISTORY = 2


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def at_or_before(a, b):
    return (b - a) & INDEX_MASK < HALF_INDEX


def after(a, b):
    """a is after b."""
    return not at_or_before(a, b)


def sat(value, top):
    return min(value, top)


# Tables

LT = [int(math.floor(256 * math.log2(1 + (i + 0.5) / 64) + 0.5)) for i in range(64)]
PT = [int(math.floor(16384 * math.cos(2 * math.pi * (i + 0.5) / 128) + 0.5)) for i in range(64)]


def log2_fixed(x):
    """LOG2 of the lock detector: 256 times the leading-one position plus the table."""
    if x <= 0:
        return 0
    p = x.bit_length() - 1
    f = ((x << 6) >> p) & 0x3F
    return 256 * p + LT[f]


def floor_log2(x):
    return x.bit_length() - 1


# Threshold words

@dataclass
class Thresholds:
    pli_lock: int = 0
    pli_drop: int = 0
    pli_shift: int = 0
    mag_shift: int = 0
    dev_shift: int = 0
    cn0_dumps: int = 0
    power_drop: int = 0
    power_ok: int = 0
    freq_lock: int = 0
    freq_dumps: int = 0
    bit_periods: int = 0
    bit_edges: int = 0
    sec_errors: int = 0
    innov: int = 0
    relock: int = 0
    recover_dumps: int = 0
    loss_dumps: int = 0
    lock_dumps: int = 0
    pull_in_dumps: int = 0
    band_tol: int = 0

    @classmethod
    def from_words(cls, words):
        w = list(words) + [0] * (16 - len(words))
        return cls(
            pli_lock=sext(w[0], 16), pli_drop=sext(w[0] >> 16, 16),
            pli_shift=w[1] & 0xF, mag_shift=(w[1] >> 4) & 0xF, dev_shift=(w[1] >> 8) & 0xF,
            cn0_dumps=(w[1] >> 16) & 0xFF,
            power_drop=w[2] & 0xFFFF, power_ok=(w[2] >> 16) & 0xFFFF,
            freq_lock=w[3] & 0xFFFF, freq_dumps=(w[3] >> 16) & 0xFF,
            bit_periods=w[4] & 0x1F, bit_edges=(w[4] >> 8) & 0x3F, sec_errors=(w[4] >> 16) & 0xFF,
            innov=w[5] & 0xFFFF, relock=(w[5] >> 16) & 0xFFFF,
            recover_dumps=w[6] & 0xFF, loss_dumps=(w[6] >> 8) & 0xFF, lock_dumps=(w[6] >> 16) & 0xFF,
            pull_in_dumps=w[7] & 0xFFFF,
            band_tol=w[8] & MASK32,
        )

    def words(self):
        w = [0] * 16
        w[0] = (self.pli_lock & 0xFFFF) | (self.pli_drop & 0xFFFF) << 16
        w[1] = (self.pli_shift & 0xF) | (self.mag_shift & 0xF) << 4 | (self.dev_shift & 0xF) << 8 \
            | (self.cn0_dumps & 0xFF) << 16
        w[2] = (self.power_drop & 0xFFFF) | (self.power_ok & 0xFFFF) << 16
        w[3] = (self.freq_lock & 0xFFFF) | (self.freq_dumps & 0xFF) << 16
        w[4] = (self.bit_periods & 0x1F) | (self.bit_edges & 0x3F) << 8 | (self.sec_errors & 0xFF) << 16
        w[5] = (self.innov & 0xFFFF) | (self.relock & 0xFFFF) << 16
        w[6] = (self.recover_dumps & 0xFF) | (self.loss_dumps & 0xFF) << 8 | (self.lock_dumps & 0xFF) << 16
        w[7] = self.pull_in_dumps & 0xFFFF
        w[8] = self.band_tol & MASK32
        return w


DEFAULT_THRESHOLDS = Thresholds(
    pli_lock=13107, pli_drop=4096, pli_shift=4, mag_shift=5, dev_shift=5, cn0_dumps=100,
    power_drop=620, power_ok=400, freq_lock=8192, freq_dumps=10, bit_periods=20, bit_edges=8,
    sec_errors=1, innov=16384, relock=8192, recover_dumps=5, loss_dumps=100, lock_dumps=5,
    pull_in_dumps=0, band_tol=16384)


# Per-slot records

@dataclass
class ConfigCopy:
    periods: int = 0
    sec_enable: int = 0
    sec_index: int = 0
    pull_in_set: int = 0
    track_set: int = 0

    @classmethod
    def from_cfg(cls, cfg):
        return cls(periods=cfg["periods"],
                   sec_enable=cfg["sec_enable"], sec_index=cfg["sec_index"],
                   pull_in_set=cfg["pull_in_set"], track_set=cfg["track_set"])

    @property
    def p(self):
        return self.periods or 1


@dataclass
class StatusEntry:
    role: int = 0
    state: int = 0
    generation: int = 0
    valid: int = 0
    phase_lock: int = 0
    freq_lock: int = 0
    bit_sync: int = 0
    sec_sync: int = 0
    cn0: int = 0
    slip_count: int = 0
    slip: int = 0
    dirty: int = 0
    locked: int = 0
    lock_start: int = 0
    stamp: int = 0
    good: int = 0
    bad: int = 0
    dwell: int = 0
    seed_due: int = 0
    seed_skip: int = 0
    reacq_index: int = 0


@dataclass
class LockRow:
    pli_avg: int = 0
    started: int = 0
    mag: int = 0
    dev: int = 0
    count: int = 0
    periods: int = 0
    freq_count: int = 0
    freq_lock: int = 0
    hist_phase: int = 0
    hist: list = field(default_factory=lambda: [0] * 20)
    max: int = 0
    max_bin: int = 0
    total: int = 0
    prev_sign: int = 0
    prev_ok: int = 0
    bit_sync: int = 0
    sec_sync: int = 0
    l_sym: int = 0
    edge_phase: int = 0
    window: int = 0
    wc: int = 0
    sym_sum: int = 0
    sym_dumps: int = 0
    symbols: list = field(default_factory=list)
    packet_index: int = 0
    last_dn: int = 0


@dataclass
class PartResult:
    phase_lock: int = 0
    pli_drop: int = 0
    power_drop: int = 0
    power_ok: int = 0
    cn0: int = 0
    freq_lock: int = 0
    bit_sync: int = 0
    sec_sync: int = 0
    sync: int = 0
    epoch_adjust: int = 0
    sec_adjust: int = 0
    row_parity: int = 0


@dataclass
class Head:
    """What the head decides for a job, and what the later places take from it."""

    dump: dict
    pair: bool
    mode: int
    rel_mode: int
    pull_in_set: int
    track_set: int
    config: ConfigCopy
    restart_master: bool
    restart_slave: bool
    parity_master: bool
    parity_slave: bool
    band_slip: bool
    master_entry_bad: bool
    slave_entry_bad: bool
    state_master: int
    state_slave: int
    seed_due: int
    seed_skip: int


@dataclass
class Outcome:
    """Everything a job produces after the head."""

    accepted: bool
    events: list
    update: dict | None
    reacq: dict | None
    nav: list
    master: StatusEntry
    slave: StatusEntry | None
    lock_master: PartResult
    lock_slave: PartResult | None


def event(kind, slot, detail, index):
    return {"kind": kind, "slot": slot, "detail": detail & 0xFFFFFF, "index": index & INDEX_MASK}


# The model

class IntegModel:
    """bk_lock and bk_integ at transaction level: one call per place a job passes."""

    def __init__(self, slots=112, lanes=4):
        self.slots = slots
        self.lanes = lanes
        self.pairs = slots // 2
        self.thresholds = Thresholds()
        self.sec_table = [(0, 0)] * 8
        self.band_ratio = 0
        self.partner_enable = [0] * NUM_PARTNERS
        self.partner_pair = [0] * NUM_PARTNERS
        self.reacq_delay = 204600
        self.reset()

    def reset(self):
        n = self.slots
        self.status = [None] * n
        self.copy = [None] * n
        self.rows = [None] * n
        # Entries, copies and rows whose stored parity no longer matches
        self.status_bad = [False] * n
        self.copy_bad = [False] * n
        self.row_bad = [False] * n
        self.config = [ConfigCopy() for _ in range(n)]
        self.slave_band = [0] * self.pairs
        self.parity_pending = [False] * n
        self.slip_pending = [False] * n
        self.packet_number = [0] * n
        self.late_count = [0] * n
        # No E until the first epoch is taken, and no previous epoch until the second
        self.epoch = None
        self.epoch_history = []
        self.cur_phase = [0] * self.pairs
        self.prev_phase = [0] * self.pairs
        self.cur_seen = [False] * self.pairs
        self.prev_seen = [False] * self.pairs
        self.kept = [False] * n
        self.slip_total = 0
        self.parity_total = 0
        self.lock_parity_total = 0
        self.discard_total = 0
        self.nav_drop_total = 0

    # Parity errors in the chain's own tables. A failed entry reads as never written.

    def corrupt_status(self, slot):
        if self.status[slot] is not None:
            self.status[slot] = None
            self.status_bad[slot] = True

    def corrupt_copy(self, slot):
        if self.copy[slot] is not None:
            self.copy[slot] = None
            self.copy_bad[slot] = True

    def corrupt_row(self, slot):
        if self.rows[slot] is not None:
            self.row_bad[slot] = True

    # Settings

    def set_thresholds(self, words):
        self.thresholds = Thresholds.from_words(words)

    def set_sec_entry(self, index, length, chips):
        self.sec_table[index] = (length, chips)

    def commit(self, commit):
        """A commit taken by bk_corr: the chain copies its fields.

        The slot's copy takes only the first config, which is what singles and masters run on, and
        a pair's second config gives its slave's band alone. A commit of the odd slot alone and a
        pair commit thus keep apart here as they do in the lane.
        """
        self.config[commit["slot"]] = ConfigCopy.from_cfg(commit["first"])
        if commit["pair"] and commit["slot"] + 1 < self.slots:
            self.slave_band[commit["slot"] >> 1] = commit["second"]["band"]

    def state_error(self, slot):
        self.parity_pending[slot] = True

    def epoch_taken(self, index):
        self.epoch = index & INDEX_MASK
        self.epoch_history = (self.epoch_history + [self.epoch])[-EPOCH_HISTORY:]

    def previous_epoch(self):
        return self.epoch_history[-2] if len(self.epoch_history) > 1 else None

    def interval(self, index):
        """The tail's place for a sample: 2 after E, 1 after the previous epoch and at or before E,
        else 0. An epoch not taken yet is passed by nothing."""
        if self.epoch is not None and after(index, self.epoch):
            return 2
        previous = self.previous_epoch()
        return 1 if previous is not None and after(index, previous) else 0

    def later_interval(self, stamp, index):
        return self.interval(index) > self.interval(stamp)

    # Status table

    def entry(self, slot):
        """The live entry as a reader sees it; never written reads as zeros."""
        found = self.status[slot]
        return replace(found) if found is not None else StatusEntry()

    def as_of_epoch(self, slot):
        live = self.entry(slot)
        if self.epoch is None or at_or_before(live.stamp, self.epoch):
            status = live
        else:
            found = self.copy[slot]
            status = replace(found) if found is not None else StatusEntry()

        # Flags of an interval before the epoch's own read as clear
        previous = self.previous_epoch()
        if previous is not None and at_or_before(status.stamp, previous):
            status.slip = status.dirty = 0
        return status

    def lost_map(self):
        bits = 0
        for slot, found in enumerate(self.status):
            if found is not None and found.role in (ROLE_SINGLE, ROLE_MASTER) and found.state == CH_LOST:
                bits |= 1 << slot
        return bits

    # Head

    def head(self, dump):
        slot = dump["slot"]
        pair = dump["role"] == ROLE_MASTER
        config = replace(self.config[slot])

        master = self.status[slot]
        master_entry_bad = self.status_bad[slot]
        restart_master = (bool(dump.get("restarted")) or master is None or master.role == ROLE_SLAVE
                          or master.generation != dump["generation"])
        parity_master = self.parity_pending[slot]
        self.parity_pending[slot] = False
        state_master = master.state if master is not None else CH_OFF

        restart_slave = parity_slave = band_slip = slave_entry_bad = False
        state_slave = SL_WAIT_MASTER
        seed_due = seed_skip = 0
        if pair:
            slave = self.status[slot + 1]
            slave_entry_bad = self.status_bad[slot + 1]
            restart_slave = (restart_master or bool(dump.get("slave_restarted")) or slave is None
                             or slave.role != ROLE_SLAVE or slave.generation != dump["generation"])
            parity_slave = self.parity_pending[slot + 1]
            band_slip = self.slip_pending[slot + 1]
            self.parity_pending[slot + 1] = False
            self.slip_pending[slot + 1] = False
            if slave is not None:
                state_slave = slave.state
                seed_due = slave.seed_due
                seed_skip = slave.seed_skip

        if restart_master or state_master in (CH_OFF, CH_PULL_IN):
            mode = LOOP_PULL_IN
        elif state_master == CH_TRACK:
            mode = LOOP_TRACK
        else:
            mode = LOOP_COAST

        if not pair or restart_slave or state_slave == SL_WAIT_MASTER:
            rel_mode = LOOP_COAST
        elif state_slave == SL_SEED:
            rel_mode = LOOP_SEED if seed_due else LOOP_TRACK
        elif state_slave == SL_TRACK:
            rel_mode = LOOP_TRACK
        else:
            rel_mode = LOOP_COAST

        return Head(dump=dict(dump), pair=pair, mode=mode, rel_mode=rel_mode,
                    pull_in_set=config.pull_in_set, track_set=config.track_set, config=config,
                    restart_master=restart_master, restart_slave=restart_slave,
                    parity_master=parity_master, parity_slave=parity_slave, band_slip=band_slip,
                    master_entry_bad=master_entry_bad, slave_entry_bad=slave_entry_bad,
                    state_master=state_master, state_slave=state_slave,
                    seed_due=seed_due, seed_skip=seed_skip)

    # Lock detector

    def _lock_part(self, head, loop_out, slave, nav):
        t = self.thresholds
        dump = head.dump
        slot = dump["slot"] + (1 if slave else 0)
        if slave:
            m, e = loop_out["slave_mag"], loop_out["rel_disc"]
            u = min(abs(e) >> 9, 63)
            reset = head.restart_slave
            coasting = head.state_slave in (SL_DEGRADED, SL_LOST) and not reset
            # WAIT_MASTER, a seed step and the skipped dump after it hold the PLI average
            held = (reset or head.state_slave == SL_WAIT_MASTER
                    or (head.state_slave == SL_SEED and (head.seed_due or head.seed_skip)))
        else:
            m, e = loop_out["prompt_mag"], loop_out["carr_disc"]
            u = min(abs(e) >> 8, 63)
            reset = head.restart_master
            coasting = head.state_master in (CH_DEGRADED, CH_LOST) and not reset
            held = False

        row = self.rows[slot]
        result = PartResult()
        if row is not None and self.row_bad[slot]:
            # A failed row is reset and loses its open packet
            result.row_parity = 1
            self.lock_parity_total += 1
            self.row_bad[slot] = False
            row = None
        if row is None or reset:
            if row is not None and not slave and row.symbols:
                self._send_packet(slot, row, nav, row.bit_sync, row.sec_sync)
            row = LockRow()

        # Depth of the dump below the mean, against the mean deviation
        below = row.mag - m if row.mag > m else 0
        ratio = log2_fixed(below) - log2_fixed(row.dev) if row.count >= 1 << t.dev_shift else 0
        result.power_drop = int(ratio > t.power_drop)
        result.power_ok = int(ratio <= t.power_ok)
        frozen = bool(dump["degraded"]) or coasting or bool(result.power_drop)

        # A DEGRADED master or single keeps its PLI average moving, so that
        # phase_lock can tell it the signal is back
        if slave:
            pli_frozen = frozen
        else:
            pli_frozen = (bool(dump["degraded"]) or bool(result.power_drop)
                          or (head.state_master == CH_LOST and not reset))

        pli = PT[u]
        if held:
            row.started = 0
        elif not pli_frozen:
            if row.started:
                row.pli_avg = row.pli_avg + ((pli - row.pli_avg) >> t.pli_shift)
            else:
                row.pli_avg, row.started = pli, 1
        result.phase_lock = int(bool(row.started) and row.pli_avg >= t.pli_lock)
        result.pli_drop = int(bool(row.started) and row.pli_avg < t.pli_drop)

        if not frozen:
            if row.count == 0 or dump["periods"] != row.periods:
                row.mag, row.dev, row.count, row.periods = m, 0, 1, dump["periods"]
            else:
                d = min(abs(m - row.mag), MASK32)
                start = floor_log2(row.count + 1)
                row.mag = row.mag + ((m - row.mag) >> min(t.mag_shift, start))
                row.dev = row.dev + ((d - row.dev) >> min(t.dev_shift, start))
                row.count = min(row.count + 1, 255)
        if row.count >= t.cn0_dumps:
            ratio = log2_fixed(row.mag) - log2_fixed(row.dev)
            d_log = 2 * (ratio + cn0.delta(ratio)) - log2_fixed(dump["samples"])
            result.cn0 = max(0, min(65535, ((d_log * 771 + 128) >> 8) + 17443))

        if not slave:
            self._master_sync(head, loop_out, row, result, frozen, nav, slot)

        self.rows[slot] = row
        return result

    def _master_sync(self, head, loop_out, row, result, frozen, nav, slot):
        t = self.thresholds
        dump = head.dump
        config = head.config
        periods = dump["periods"]
        flags_before = (row.bit_sync, row.sec_sync)

        if not frozen:
            if abs(loop_out["freq_disc"]) <= t.freq_lock:
                row.freq_count = min(row.freq_count + 1, 255)
            else:
                row.freq_count = 0
        if row.freq_count >= t.freq_dumps:
            row.freq_lock = 1
        result.freq_lock = row.freq_lock

        # The job that sets sync has already counted its own periods in edge_phase, so only
        # jobs of a row that was synced before them advance the phase and sum symbols.
        if config.sec_enable:
            synced_before = row.sec_sync
        else:
            synced_before = row.bit_sync
        negative = int(dump["prompt_i"] < 0)

        if not config.sec_enable:
            span = min(t.bit_periods, 20)
            if span <= 1:
                if not row.bit_sync and result.phase_lock:
                    row.bit_sync, row.l_sym, row.edge_phase = 1, 1, 0
            elif not row.bit_sync:
                if result.phase_lock and row.prev_ok and periods == 1 and negative != row.prev_sign:
                    b = row.hist_phase
                    row.hist[b] = min(row.hist[b] + 1, 63)
                    row.total = min(row.total + 1, 255)
                    if row.hist[b] > row.max:
                        row.max, row.max_bin = row.hist[b], b
                row.prev_sign = negative
                row.prev_ok = int(bool(result.phase_lock) and periods == 1 and not frozen)
                row.hist_phase = (row.hist_phase + periods) % span
                if row.max >= t.bit_edges and 4 * (row.total - row.max) <= row.max:
                    row.bit_sync, row.l_sym = 1, span
                    row.edge_phase = (row.hist_phase - row.max_bin) % span
        else:
            length, chips = self.sec_table[config.sec_index]
            if not row.sec_sync:
                if result.phase_lock and periods == 1 and not frozen:
                    if length:
                        window = (row.window >> 1) & ((1 << (length - 1)) - 1)
                        row.window = window | negative << (length - 1)
                    else:
                        row.window = 0
                    row.wc = min(row.wc + 1, 128)
                    if length and row.wc >= length:
                        miss = bin((row.window ^ chips) & ((1 << length) - 1)).count("1")
                        if miss <= t.sec_errors or miss >= length - t.sec_errors:
                            row.sec_sync, row.l_sym, row.edge_phase = 1, length, 0
                else:
                    row.wc = 0

        result.bit_sync = row.bit_sync
        result.sec_sync = row.sec_sync
        sync = row.sec_sync if config.sec_enable else row.bit_sync
        result.sync = sync

        symbol = None
        if synced_before and sync:
            symbol_end = row.edge_phase + periods >= row.l_sym
            row.edge_phase = (row.edge_phase + periods) % row.l_sym
            v = sext(row.sym_sum + dump["prompt_i"], 38)
            dn = min(row.sym_dumps + 1, 255)
            if symbol_end:
                n = max(0, (log2_fixed(row.mag) >> 8) + (dn.bit_length() - 1) - 6)
                symbol = (max(-127, min(127, v >> n)), dn)
                row.sym_sum, row.sym_dumps = 0, 0
            else:
                row.sym_sum, row.sym_dumps = v, dn

        if sync:
            result.epoch_adjust = row.edge_phase % config.p
            if config.sec_enable:
                length = row.l_sym
                x = (row.edge_phase + length - 1) % length
                result.sec_adjust = (x - dump["sec_count"]) % length

        in_track = not head.restart_master and head.state_master == CH_TRACK
        if symbol is not None and in_track:
            if not row.symbols:
                row.packet_index = dump["index"]
            row.symbols.append(symbol[0])
            row.last_dn = symbol[1]
            if len(row.symbols) == SYMBOLS_PER_PACKET:
                self._send_packet(slot, row, nav, *flags_before)
        if not in_track and row.symbols:
            self._send_packet(slot, row, nav, *flags_before)

    def _send_packet(self, slot, row, nav, bit_sync, sec_sync):
        # Packet numbers live outside the lock row and only a core reset clears them.
        packet = {
            "index": row.packet_index & INDEX_MASK, "slot": slot, "count": len(row.symbols),
            "number": self.packet_number[slot], "dumps": row.last_dn,
            "bit_sync": bit_sync, "sec_sync": sec_sync, "symbols": list(row.symbols),
        }
        self.packet_number[slot] = (self.packet_number[slot] + 1) & 0xFFFF
        row.symbols = []
        nav.append(packet)

    # Tail

    def finish(self, head, loop_out, generation):
        """bk_lock and the tail for one job, in job order. generation is the slot's current
        generation in bk_corr as the tail reads it."""
        t = self.thresholds
        dump = head.dump
        slot = dump["slot"]
        index = dump["index"]
        nav = []
        lock_m = self._lock_part(head, loop_out, False, nav)
        lock_s = self._lock_part(head, loop_out, True, nav) if head.pair else None

        events = []
        if head.master_entry_bad or lock_m.row_parity or loop_out["state_error"]:
            events.append(event(EV_STATE_PARITY, slot, 0, index))
        if head.pair and (head.slave_entry_bad or lock_s.row_parity):
            events.append(event(EV_STATE_PARITY, slot + 1, 0, index))
        self.parity_total += int(head.master_entry_bad) + int(head.pair and head.slave_entry_bad) \
            + int(bool(loop_out["state_error"]))

        # Master or single. A restart keeps every field that its state change does not name
        # (slip count, lock start, interval flags) and clears the reacquisition index, and its
        # event carries the stored state as the old one.
        old_m = self.entry(slot)
        new_m = replace(old_m) if self.status[slot] is not None else StatusEntry()
        state_m = old_m.state
        target = None
        reason = REASON_NONE
        good_m = not dump["degraded"] and lock_m.power_ok and lock_m.phase_lock
        if head.restart_master:
            target, reason = CH_PULL_IN, REASON_RESTART
            new_m.reacq_index = 0
        elif head.parity_master and state_m != CH_LOST:
            target, reason = CH_LOST, REASON_PARITY
        elif state_m == CH_PULL_IN:
            if lock_m.phase_lock and lock_m.freq_lock and (head.config.p == 1 or lock_m.sync):
                target, reason = CH_TRACK, REASON_LOCK
            elif t.pull_in_dumps and new_m.dwell + 1 >= t.pull_in_dumps:
                target, reason = CH_LOST, REASON_LOSS
            else:
                new_m.dwell = min(new_m.dwell + 1, 0xFFFF)
        elif state_m == CH_TRACK:
            if dump["degraded"]:
                target, reason = CH_DEGRADED, REASON_PARITY
            elif lock_m.power_drop:
                target, reason = CH_DEGRADED, REASON_POWER
            elif lock_m.pli_drop:
                target, reason = CH_DEGRADED, REASON_LOSS
        elif state_m == CH_DEGRADED:
            if good_m:
                new_m.good, new_m.bad = min(new_m.good + 1, 255), 0
                if new_m.good >= t.recover_dumps:
                    target, reason = CH_TRACK, REASON_LOCK
            else:
                new_m.bad, new_m.good = min(new_m.bad + 1, 255), 0
                if new_m.bad >= t.loss_dumps:
                    target, reason = CH_LOST, REASON_LOSS

        if target is not None:
            new_m.state = target
            new_m.good = new_m.dwell = 0
            new_m.bad = 1 if target == CH_DEGRADED else 0
            events.append(event(EV_STATE, slot, target | state_m << 4 | reason << 8, index))
        going_lost = target == CH_LOST

        # A restart written since this dump (a passing handoff or a host start) already answers
        # the loss, so a job of the old generation asks for nothing.
        reacq = None
        restart_written = generation != dump["generation"]
        due = (index - old_m.reacq_index) & INDEX_MASK >= self.reacq_delay
        if not restart_written and (going_lost or (target is None and state_m == CH_LOST and due)):
            reacq = {"slot": slot, "index": index, "carr_freq": dump["carr_freq"],
                     "code_rate": dump["code_rate"], "generation": generation & 0xF}
            new_m.reacq_index = index

        valid_m = int(new_m.state == CH_TRACK)
        self._write_common(slot, new_m, old_m, dump, dump["role"], valid_m, lock_m, 0)
        new_m.seed_due = new_m.seed_skip = 0
        new_m.freq_lock, new_m.bit_sync, new_m.sec_sync = lock_m.freq_lock, lock_m.bit_sync, lock_m.sec_sync

        # Verdict
        accepted = head.mode != LOOP_COAST and not going_lost and not dump["degraded"]
        if head.mode == LOOP_TRACK and (lock_m.power_drop or lock_m.pli_drop):
            accepted = False
        innov = abs(loop_out["rel_disc"]) > t.innov
        if head.pair:
            if head.rel_mode == LOOP_TRACK and (innov or lock_s.power_drop or lock_s.pli_drop):
                accepted = False
            if head.rel_mode == LOOP_SEED and lock_s.power_drop:
                accepted = False

        # Slave
        new_s = None
        if head.pair:
            new_s, slave_events = self._slave(head, loop_out, lock_s, new_m.state, accepted, innov)
            events += slave_events

        self._store(slot, old_m, new_m, index)

        update = None
        if accepted:
            full = int(new_m.state == CH_TRACK)
            update = {
                "slot": slot, "generation": dump["generation"],
                "apply_index": (index + UPDATE_DELAY) & INDEX_MASK, "seq": 0,
                "carr_freq": loop_out["carr_freq"], "code_rate": loop_out["code_rate"],
                "rel_freq": loop_out["rel_freq"], "rel_phase_step": loop_out["rel_phase_step"],
                "epoch_adjust": lock_m.epoch_adjust if full else 0,
                "sec_adjust": lock_m.sec_adjust, "sec_sync": lock_m.sec_sync, "full_periods": full,
            }

        return Outcome(accepted=accepted, events=events, update=update, reacq=reacq, nav=nav,
                       master=replace(new_m), slave=replace(new_s) if new_s else None,
                       lock_master=lock_m, lock_slave=lock_s)

    def _slave(self, head, loop_out, lock, state_master, accepted, innov):
        t = self.thresholds
        dump = head.dump
        slot = dump["slot"] + 1
        index = dump["index"]
        old = self.entry(slot)
        new = replace(old) if self.status[slot] is not None else StatusEntry()
        state = old.state
        good = not dump["degraded"] and lock.power_ok
        target = None
        reason = REASON_NONE
        slips = []
        if head.band_slip:
            slips.append(CAUSE_BETWEEN_BAND)

        if head.restart_slave:
            target, reason = SL_WAIT_MASTER, REASON_RESTART
        elif state_master != CH_TRACK:
            if state != SL_WAIT_MASTER:
                target, reason = SL_WAIT_MASTER, REASON_MASTER_LOST
        elif head.parity_slave:
            target, reason = SL_SEED, REASON_PARITY
        elif state == SL_WAIT_MASTER:
            if good:
                target, reason = SL_SEED, REASON_NONE
        elif state == SL_SEED:
            # A refused seed step changes nothing, so the next job steps again.
            if head.seed_due:
                if accepted:
                    new.seed_due, new.seed_skip = 0, 1
                    slips.append(CAUSE_RESEED)
            elif head.seed_skip:
                new.seed_skip = 0
            elif dump["degraded"]:
                target, reason = SL_DEGRADED, REASON_PARITY
            elif lock.power_drop:
                target, reason = SL_DEGRADED, REASON_POWER
            elif innov:
                new.seed_due, new.good = 1, 0
            elif abs(loop_out["rel_disc"]) <= t.relock:
                new.good = min(new.good + 1, 255)
                if new.good >= t.lock_dumps:
                    target, reason = SL_TRACK, REASON_LOCK
            else:
                new.good = 0
        elif state == SL_TRACK:
            if dump["degraded"]:
                target, reason = SL_DEGRADED, REASON_PARITY
            elif innov:
                target, reason = SL_DEGRADED, REASON_INNOVATION
                slips.append(CAUSE_INNOVATION)
            elif lock.power_drop:
                target, reason = SL_DEGRADED, REASON_POWER
                slips.append(CAUSE_LOCK_DROP)
            elif lock.pli_drop:
                target, reason = SL_DEGRADED, REASON_LOSS
                slips.append(CAUSE_LOCK_DROP)
        elif state in (SL_DEGRADED, SL_LOST):
            if good:
                new.good, new.bad = min(new.good + 1, 255), 0
                if new.good >= t.recover_dumps:
                    target, reason = SL_SEED, REASON_NONE
            else:
                new.bad, new.good = min(new.bad + 1, 255), 0
                if state == SL_DEGRADED and new.bad >= t.loss_dumps:
                    target, reason = SL_LOST, REASON_LOSS

        events = []
        for cause in slips:
            events.append(event(EV_SLIP, slot, cause, index))
        # Parity into SEED from SEED is a state change too, and entering SEED clears seed_skip.
        if target is not None:
            new.state = target
            new.good = new.dwell = 0
            new.bad = 1 if target == SL_DEGRADED else 0
            new.seed_due = 1 if target == SL_SEED else 0
            new.seed_skip = 0
            events.append(event(EV_STATE, slot, target | state << 4 | reason << 8, index))

        valid = int(new.state == SL_TRACK and state_master == CH_TRACK)
        own_slip = int(any(cause != CAUSE_BETWEEN_BAND for cause in slips))
        seeded = CAUSE_RESEED in slips
        new.slip_count = (new.slip_count + len(slips)) & MASK32
        self.slip_total = (self.slip_total + len(slips)) & MASK32
        self._write_common(slot, new, old, dump, ROLE_SLAVE, valid, lock, own_slip,
                           dirty_extra=bool(slips) or seeded, slipped=bool(slips))
        new.freq_lock = new.bit_sync = new.sec_sync = 0
        new.dwell = new.reacq_index = 0
        self._store(slot, old, new, index)
        return new, events

    def _first_after_epoch(self, slot, old, index):
        if self.epoch is None:
            return False
        unwritten = self.status[slot] is None
        return (unwritten or at_or_before(old.stamp, self.epoch)) and after(index, self.epoch)

    def _write_common(self, slot, new, old, dump, role, valid, lock, own_slip, dirty_extra=False,
                      slipped=False):
        index = dump["index"]
        new.role = role
        new.generation = dump["generation"]
        if valid and (not old.valid or slipped):
            new.lock_start = index
        new.valid = valid
        new.locked = valid
        new.phase_lock = lock.phase_lock
        new.cn0 = lock.cn0
        dirty = int(not valid or dirty_extra)
        if self.status[slot] is None or self.later_interval(old.stamp, index):
            new.slip, new.dirty = own_slip, dirty
        else:
            new.slip, new.dirty = old.slip | own_slip, old.dirty | dirty
        new.stamp = index

    def _store(self, slot, old, new, index):
        if self._first_after_epoch(slot, old, index):
            # A never-written entry gives a never-written copy
            self.copy[slot] = replace(old) if self.status[slot] is not None else None
            self.copy_bad[slot] = False
        self.status[slot] = replace(new)
        self.status_bad[slot] = False

    # Update writer

    def writer(self, update, generation):
        """An accepted job's update against the slot's current generation in bk_corr."""
        if update["generation"] != generation:
            self.discard_total = (self.discard_total + 1) & MASK32
            return None
        return update

    # Between-band check

    def band_phase(self, slot, phase):
        pair = slot >> 1
        if pair < self.pairs:
            self.cur_phase[pair] = phase & INDEX_MASK
            self.cur_seen[pair] = True

    def band_end(self):
        # Every enabled entry with p < q < PAIRS reads both statuses, seen or not, and takes the
        # slave bands whatever roles the slots have.
        verdict = 0
        kept = [False] * self.slots
        for p in range(self.pairs):
            if not self.partner_enable[p]:
                continue
            q = self.partner_pair[p]
            if not p < q < self.pairs:
                continue
            a, b = 2 * p + 1, 2 * q + 1
            status_a, status_b = self.as_of_epoch(a), self.as_of_epoch(b)
            ok_a = bool(status_a.valid and not status_a.dirty)
            ok_b = bool(status_b.valid and not status_b.dirty)
            compare = (self.cur_seen[p] and self.prev_seen[p] and self.cur_seen[q]
                       and self.prev_seen[q] and ok_a and ok_b and self.kept[a] and self.kept[b]
                       and self.slave_band[p] != self.slave_band[q] and self.band_ratio != 0)
            if compare:
                d_a = sext(self.cur_phase[p] - self.prev_phase[p], 48)
                d_b = sext(self.cur_phase[q] - self.prev_phase[q], 48)
                d0, d1 = (d_a, d_b) if self.slave_band[p] == 0 else (d_b, d_a)
                if self.flags_slip(d0, d1):
                    verdict |= 1 << a | 1 << b
                    self.slip_pending[a] = self.slip_pending[b] = True
            kept[a], kept[b] = ok_a, ok_b
        self.kept = kept
        self.prev_phase = list(self.cur_phase)
        self.prev_seen = list(self.cur_seen)
        self.cur_seen = [False] * self.pairs
        return verdict

    def flags_slip(self, d0, d1):
        x = d0 >> 16
        y = d1 >> 16
        e = (abs(x) * self.band_ratio) >> 30
        if x < 0:
            e = -e
        return abs(y - e) > self.thresholds.band_tol

    # Readback

    def meas_status(self, slot):
        live = self.entry(slot)
        if self.epoch is None or at_or_before(live.stamp, self.epoch):
            self.parity_total += int(self.status_bad[slot])
        else:
            self.parity_total += int(self.copy_bad[slot])
        s = self.as_of_epoch(slot)
        return {"state": s.state, "generation": s.generation, "valid": s.valid,
                "phase_lock": s.phase_lock, "bit_sync": s.bit_sync, "sec_sync": s.sec_sync,
                "slip": s.slip, "cn0": s.cn0, "slip_count": s.slip_count, "locked": s.locked,
                "lock_start": s.lock_start}

    def host_status(self, slot, role, generation, config_pending, restart_pending):
        s = self.entry(slot)
        if (s.role == ROLE_SLAVE) != (role == ROLE_SLAVE):
            s = StatusEntry()
        result = {"role": role, "state": s.state, "generation": generation,
                  "phase_lock": s.phase_lock, "valid": s.valid, "bit_sync": s.bit_sync,
                  "sec_sync": s.sec_sync, "freq_lock": s.freq_lock,
                  "config_pending": config_pending, "restart_pending": restart_pending,
                  "cn0": s.cn0, "slip_count": s.slip_count, "late_count": self.late_count[slot]}
        if role == ROLE_OFF:
            for name in ("state", "valid", "phase_lock", "bit_sync", "sec_sync", "freq_lock"):
                result[name] = 0
        return result

    def late_event(self, slot):
        """A LATE_UPDATE event of bk_corr taken or dropped by the queue."""
        self.late_count[slot] = (self.late_count[slot] + 1) & MASK32


class EventQueue:
    """The 64-entry queue and its sources, one call per clock cycle.

    Ports hold their event in valid and ready; the front-end sources are registers set by a pulse
    and the chain tail has its own queue of eight. The source picked in a cycle is the held event
    with the lowest type, and the earlier source in SOURCES between equal types.
    """

    SOURCES = ("fe_underflow", "fe_overflow", "corr", "tail", "acq", "meas", "dma", "fe")

    def __init__(self, depth=EVENT_DEPTH):
        self.depth = depth
        self.reset()

    def reset(self):
        self.entries = []
        self.fe = {"fe_underflow": None, "fe_overflow": None}
        self.tail = []
        self.drop_count = 0

    def pick(self, held):
        best = None
        for order, name in enumerate(self.SOURCES):
            found = held.get(name)
            if found is None:
                continue
            key = (found["kind"], order)
            if best is None or key < best[0]:
                best = (key, name)
        return None if best is None else best[1]

    def cycle(self, ports, underflow=False, overflow=False, index=0, pop=False):
        """ports maps corr, acq, meas, dma and fe to a held event or None. Returns (taken source,
        pushed, dropped)."""
        held = dict(ports)
        held.update({name: value for name, value in self.fe.items() if value is not None})
        if self.tail:
            held["tail"] = self.tail[0]
        chosen = self.pick(held)
        full = len(self.entries) >= self.depth
        pushed = dropped = 0
        if pop and self.entries:
            self.entries.pop(0)
        if chosen is not None:
            entry = held[chosen]
            if full:
                dropped += 1
                self.drop_count += 1
            else:
                self.entries.append(entry)
                pushed = 1
            if chosen in self.fe:
                self.fe[chosen] = None
            elif chosen == "tail":
                self.tail.pop(0)
        # A pulse in the cycle its register is taken finds the register free.
        for name, pulse, kind in (("fe_underflow", underflow, EV_FE_UNDERFLOW),
                                  ("fe_overflow", overflow, EV_FE_OVERFLOW)):
            if pulse:
                if self.fe[name] is not None:
                    dropped += 1
                    self.drop_count += 1
                else:
                    self.fe[name] = event(kind, 0, 0, index)
        return chosen, pushed, dropped


"""Environment of the bk_lock and bk_integ testbench."""

import math
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge

from bk_model import integ as im
from bk_model import loop as lm
from structs import Package
from tbutil import start_from_random_state

CLOCK_NS = 2
SLOTS = 112
LANES = 4
PAIRS = 56
INDEX_MASK = (1 << 48) - 1

PACKAGE = Package()
DUMP = PACKAGE["bk_dump_t"]
LOOP_OUT = PACKAGE["bk_loop_out_t"]
UPDATE = PACKAGE["bk_update_t"]
EVENT = PACKAGE["bk_event_t"]
REACQ = PACKAGE["bk_reacq_t"]
COMMIT = PACKAGE["bk_commit_t"]
SLOT_CFG = PACKAGE["bk_slot_cfg_t"]
MEAS_STATUS = PACKAGE["bk_meas_status_t"]
SLOT_STATUS = PACKAGE["bk_slot_status_t"]
RECORD = PACKAGE["bk_record_t"]
SEC_ENTRY = PACKAGE["bk_sec_entry_t"]

# Bits of the harness's flags vector
F_DUMP_READY = 1 << 0
F_LOOP_JOB_VALID = 1 << 1
F_LOOP_READY = 1 << 2
F_WB_VALID = 1 << 3
F_UPDATE_VALID = 1 << 4
F_REACQ_VALID = 1 << 5
F_BAND_READY = 1 << 6
F_VERDICT_VALID = 1 << 7
F_MEAS_REQ_READY = 1 << 8
F_MEAS_RSP_VALID = 1 << 9
F_HOST_RSP_VALID = 1 << 10
F_CORR_EVENT_READY = 1 << 11
F_ACQ_EVENT_READY = 1 << 12
F_MEAS_EVENT_READY = 1 << 13
F_DMA_EVENT_READY = 1 << 14
F_EVENT_VALID = 1 << 15
F_EVENT_PUSHED = 1 << 16
F_EVENT_DROPPED = 1 << 17
F_NAV_VALID = 1 << 18
F_CTX_VALID = 1 << 19
F_LOCK_VALID = 1 << 20
F_LOCK_READY = 1 << 21
F_WB_ACCEPT = 1 << 22
RESET_QUIET = (1 << 22) - 1

PORT_SOURCES = ("corr", "acq", "meas", "dma")
PORT_READY = {"corr": F_CORR_EVENT_READY, "acq": F_ACQ_EVENT_READY,
              "meas": F_MEAS_EVENT_READY, "dma": F_DMA_EVENT_READY}
SOURCE_OF_TYPE = {im.EV_FE_UNDERFLOW: "fe", im.EV_FE_OVERFLOW: "fe", im.EV_FE_WINDOW: "fe",
                  im.EV_DUMP_OVERRUN: "corr", im.EV_LATE_UPDATE: "corr", im.EV_SLIP: "tail",
                  im.EV_STATE: "tail", im.EV_CODE_PARITY: "corr", im.EV_HANDOFF: "acq",
                  im.EV_HANDOFF_CANCEL: "acq", im.EV_ACQ_DONE: "acq", im.EV_EPOCH_SKIP: "meas",
                  im.EV_RING_DROP: "dma"}

# bk_loop timing
LOOP_LATENCY = 60
LOOP_GRID = 16
LOOP_HELD = 4


class BenchError(AssertionError):
    pass


def slot_config(role=im.ROLE_OFF, band=0, periods=1, pull_in_set=0, track_set=1, sec_enable=0,
                sec_index=0, rel_freq=0):
    fields = {name: 0 for name in SLOT_CFG.offsets}
    fields.update(role=role, band=band, periods=periods, pull_in_set=pull_in_set,
                  track_set=track_set, sec_enable=sec_enable, sec_index=sec_index,
                  spacing=8, code_length=1023, rel_freq=rel_freq)
    return fields


def commit_fields(slot, first, second=None, start=1, apply_index=0):
    return {"slot": slot, "pair": int(second is not None), "start": start,
            "apply_index": apply_index, "first": first, "second": second or slot_config()}


def dump_fields(slot, generation, index, role=im.ROLE_MASTER, **values):
    fields = {name: 0 for name in DUMP.offsets}
    fields.update(slot=slot, role=role, generation=generation, index=index & INDEX_MASK,
                  periods=1, samples=20460, carr_freq=73400, code_rate=0x0CCCCCCD)
    unknown = set(values) - set(fields)
    if unknown:
        raise KeyError(f"bk_dump_t has no field {sorted(unknown)}")
    fields.update(values)
    return fields


def phasor_dump(slot, generation, index, phase=0.0, rel=0.0, mag=30000, slave_mag=None,
                role=im.ROLE_MASTER, **values):
    """A dump whose prompt has angle `phase` (cycles) and whose slave leads it by `rel`."""
    slave_mag = mag if slave_mag is None else slave_mag
    pi = int(round(mag * math.cos(2 * math.pi * phase)))
    pq = int(round(mag * math.sin(2 * math.pi * phase)))
    fields = dict(prompt_i=pi, prompt_q=pq, early_i=pi // 2, early_q=pq // 2,
                  late_i=pi // 2, late_q=pq // 2)
    if role == im.ROLE_MASTER:
        fields["slave_i"] = int(round(slave_mag * math.cos(2 * math.pi * (phase + rel))))
        fields["slave_q"] = int(round(slave_mag * math.sin(2 * math.pi * (phase + rel))))
    fields.update(values)
    return dump_fields(slot, generation, index, role=role, **fields)


def unpack_nav(word):
    record = RECORD.unpack(word)
    w0, w1 = record["word0"], record["word1"]
    count = (w0 >> 56) & 0xFF
    symbols = []
    for j in range(count):
        byte = (record[f"word{2 + j // 8}"] >> (8 * (j % 8))) & 0xFF
        symbols.append(byte - 256 if byte & 0x80 else byte)
    return {"index": w0 & INDEX_MASK, "slot": (w0 >> 48) & 0x7F, "count": count,
            "number": w1 & 0xFFFF, "dumps": (w1 >> 16) & 0xFF, "bit_sync": (w1 >> 24) & 1,
            "sec_sync": (w1 >> 25) & 1, "symbols": symbols}


@dataclass
class Job:
    dump: dict
    head: im.Head | None = None
    loop_out: dict | None = None
    outcome: im.Outcome | None = None
    update: dict | None = None
    expect_update: bool = False
    dut_mode: tuple | None = None
    accept: bool | None = None
    cycles: dict = field(default_factory=dict)
    done: Event = field(default_factory=Event)
    loop_override: dict | None = None

    @property
    def slot(self):
        return self.dump["slot"]


class IntegBench:
    """Drives the harness and keeps the model in step with it."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = im.IntegModel(slots=SLOTS, lanes=LANES)
        self.loop = lm.LoopModel(SLOTS)
        self.coef = [[0] * lm.COEF_WORDS for _ in range(lm.NUM_SETS)]
        self.thresholds = [0] * 16
        self.sec_table = [(0, 0)] * 8
        self.band_ratio = 0
        self.partner_enable = [0] * PAIRS
        self.partner_pair = [0] * PAIRS
        self.reacq_delay = 204600
        self.corr_role = [0] * SLOTS
        self.corr_generation = [0] * SLOTS
        self.corr_config_pending = [0] * SLOTS
        self.corr_restart_pending = [0] * SLOTS
        self.sample_index = 0
        self.static_dirty = True
        self.quiet_event = None
        self.quiet_limit = 0
        self.written = {}
        self.mismatches = []
        self.update_ready_rate = 1.0
        self.reacq_ready_rate = 1.0
        self.nav_ready_rate = 1.0
        self.pop_events = True
        self.loop_state_errors = set()
        self.event_model = None
        self.reset_request = None
        self.after_reset = []
        self.in_reset = True
        self.since_release = None
        self.cycle = 0
        self._clear()

    # Queues and expectations

    def _clear(self):
        self.dump_queue = deque()
        self.dump_offer = None
        self.busy = set()
        self.loop_held = deque()
        self.tail_wait = deque()
        self.expected_updates = deque()
        self.observed_updates = deque()
        self.expected_reacq = deque()
        self.observed_reacq = deque()
        self.expected_nav = deque()
        self.observed_nav = deque()
        self.expected_events = {name: deque() for name in ("fe", "corr", "tail", "acq", "meas",
                                                          "dma")}
        self.observed_events = {name: deque() for name in self.expected_events}
        self.popped = []
        self.band_queue = deque()
        self.band_offer = None
        self.verdicts = deque()
        self.verdict_expected = deque()
        self.meas_queue = deque()
        self.meas_offer = None
        self.meas_pending = deque()
        self.meas_results = []
        self.meas_waited = 0
        self.host_slot = None
        self.host_pending = None
        self.host_results = []
        self.pulses = []
        self.port_events = {name: deque() for name in PORT_SOURCES}
        self.port_offer = {name: None for name in PORT_SOURCES}
        self.port_skid = {}
        self.port_taken = []
        self.pushed = 0
        self.dropped = 0
        self.nav_count = 0
        self.wb_log = []
        self.update_log = []
        self.reacq_log = []
        self.jobs_seen = []
        self.head_wait = deque()
        self.loop_job_first = None
        self.lock_first = None
        self.update_first = None
        self.loop_job_taken = False
        self.tail_last = None

    # Start and reset

    async def start(self, reset_cycles=5):
        dut = self.dut
        await start_from_random_state(dut, ["clk"], ["rst_n"])
        self._drive_static(force=True)
        self._drive_idle()
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.reset_request = reset_cycles
        cocotb.start_soon(self._engine())
        await self.wait_cycles(reset_cycles + 4)

    def request_reset(self, cycles=6, then=()):
        """Resets at the next falling edge; the dumps in `then` wait for the first cycle after."""
        self.reset_request = cycles
        self.after_reset = list(then)

    async def wait_cycles(self, count):
        if count > 0:
            await ClockCycles(self.dut.clk, count)

    def _write(self, name, value, force=False):
        if force or self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def _drive_static(self, force=False):
        if not (force or self.static_dirty):
            return
        self.static_dirty = False
        word = 0
        for i, value in enumerate(self.thresholds):
            word |= (value & 0xFFFFFFFF) << (32 * i)
        self._write("thresholds", word, force)
        word = 0
        for i, (length, chips) in enumerate(self.sec_table):
            word |= SEC_ENTRY.pack(length=length, chips=chips) << (SEC_ENTRY.width * i)
        self._write("sec_table", word, force)
        self._write("band_ratio", self.band_ratio, force)
        enable = pairs = 0
        for p in range(PAIRS):
            enable |= (self.partner_enable[p] & 1) << p
            pairs |= (self.partner_pair[p] & 0x3F) << (6 * p)
        self._write("partner_enable", enable, force)
        self._write("partner_pair", pairs, force)
        self._write("reacq_delay", self.reacq_delay & 0xFFFFFFFF, force)
        roles = gens = config = restart = 0
        for s in range(SLOTS):
            roles |= (self.corr_role[s] & 3) << (2 * s)
            gens |= (self.corr_generation[s] & 0xF) << (4 * s)
            config |= (self.corr_config_pending[s] & 1) << s
            restart |= (self.corr_restart_pending[s] & 1) << s
        self._write("corr_role_table", roles, force)
        self._write("corr_generation_table", gens, force)
        self._write("corr_config_pending_table", config, force)
        self._write("corr_restart_pending_table", restart, force)
        self._write("sample_index", self.sample_index & INDEX_MASK, force)

    def _drive_idle(self):
        for name in ("dump_valid", "loop_job_ready", "loop_valid", "update_ready", "reacq_ready",
                     "band_valid", "band_end", "meas_status_req_valid", "host_status_req_valid",
                     "fe_underflow", "fe_overflow", "corr_event_valid", "acq_event_valid",
                     "meas_event_valid", "dma_event_valid", "event_pop", "nav_ready",
                     "commit_taken", "epoch_taken", "state_error_valid"):
            self._write(name, 0, force=True)

    # Settings, applied by the model at once and by the harness at the next falling edge

    def set_thresholds(self, words):
        self.static_dirty = True
        self.thresholds = list(words) + [0] * (16 - len(words))
        self.model.set_thresholds(self.thresholds)

    def set_coefficients(self, sets):
        self.coef = [list(words) + [0] * (16 - len(words)) for words in sets]

    def set_sec_entry(self, index, length, chips):
        self.static_dirty = True
        self.sec_table[index] = (length, chips)
        self.model.set_sec_entry(index, length, chips)

    def set_band_ratio(self, ratio):
        self.static_dirty = True
        self.band_ratio = ratio
        self.model.band_ratio = ratio

    def set_partner(self, p, q, enable=1):
        self.static_dirty = True
        self.partner_enable[p] = enable
        self.partner_pair[p] = q
        self.model.partner_enable[p] = enable
        self.model.partner_pair[p] = q

    def set_reacq_delay(self, delay):
        self.static_dirty = True
        self.reacq_delay = delay
        self.model.reacq_delay = delay

    def set_sample_index(self, index):
        self.static_dirty = True
        self.sample_index = index & INDEX_MASK

    def set_corr(self, slot, role=None, generation=None, config_pending=None,
                 restart_pending=None):
        self.static_dirty = True
        if role is not None:
            self.corr_role[slot] = role
        if generation is not None:
            self.corr_generation[slot] = generation & 0xF
        if config_pending is not None:
            self.corr_config_pending[slot] = config_pending
        if restart_pending is not None:
            self.corr_restart_pending[slot] = restart_pending

    # Stimulus

    def submit(self, dump, loop_override=None):
        job = Job(dump=dict(dump), loop_override=loop_override)
        self.dump_queue.append(job)
        return job

    def commit(self, commit):
        """A commit taken by bk_corr. A start bumps the slot's generation in the status table."""
        self.pulses.append(("commit", commit))
        self.static_dirty = True
        if commit["start"]:
            slot = commit["slot"]
            self.set_corr(slot, generation=self.corr_generation[slot] + 1)
        self.corr_role[commit["slot"]] = commit["first"]["role"]
        if commit["pair"]:
            self.corr_role[commit["slot"] + 1] = commit["second"]["role"]

    def flip(self, table, slot, bit=3):
        """Flips one stored bit of a status entry, epoch copy or lock row, between jobs, and
        tells the model that the word now fails its parity check."""
        rams = {"status": (self.dut.u_integ.u_status.u_live_ram, self.model.corrupt_status),
                "copy": (self.dut.u_integ.u_status.u_copy_ram, self.model.corrupt_copy),
                "row": (self.dut.u_lock.u_part.u_row_ram, self.model.corrupt_row)}
        ram, corrupt = rams[table]
        word = ram.g_flops.mem[slot]
        word.value = int(word.value) ^ (1 << bit)
        corrupt(slot)

    def state_error(self, slot):
        self.pulses.append(("state_error", slot))

    def epoch(self, index):
        self.pulses.append(("epoch", index & INDEX_MASK))

    def fe_event(self, overflow=False):
        self.pulses.append(("fe", overflow))

    def port_event(self, source, kind, slot=0, detail=0, index=0):
        self.port_events[source].append(im.event(kind, slot, detail, index))

    def band(self, phases):
        for slot, phase in phases:
            self.band_queue.append((slot, phase & INDEX_MASK, 0))
        self.band_queue.append((0, 0, 1))

    def meas_request(self, slot):
        self.meas_queue.append(slot)

    def host_request(self, slot):
        if self.host_slot is not None or self.host_pending is not None:
            raise BenchError("one host status request at a time")
        self.host_slot = slot

    # Waiting

    def quiet(self):
        return not (self.dump_queue or self.dump_offer or self.busy or self.loop_held
                    or self.tail_wait or self.band_queue or self.band_offer
                    or self.verdict_expected or self.meas_queue or self.meas_offer
                    or self.meas_pending or self.host_slot is not None
                    or self.host_pending is not None or self.pulses
                    or any(self.port_events.values())
                    or any(v is not None for v in self.port_offer.values())
                    or self.expected_updates or self.observed_updates or self.expected_reacq
                    or self.observed_reacq)

    def settled(self):
        """Every event and packet the model expects has come out, where nothing holds them."""
        return not ((self.pop_events and self.expected_events["tail"])
                    or (self.nav_ready_rate >= 1.0 and self.expected_nav))

    async def drain(self, extra=24, limit=6000):
        """Waits until every request has been answered, then some cycles more."""
        if not self.quiet():
            self.quiet_event = Event()
            self.quiet_limit = self.cycle + limit
            await self.quiet_event.wait()
            self.quiet_event = None
            if not self.quiet():
                raise BenchError(f"cycle {self.cycle}: still waiting after {limit} cycles for "
                                 f"{self.describe_pending()}")
        waited = 0
        while not self.settled() and waited < 200:
            await RisingEdge(self.dut.clk)
            waited += 1
        if not self.settled():
            self.fail(f"still missing after 200 cycles: {self.describe_pending()}")
            self.expected_events["tail"].clear()
            self.expected_nav.clear()
        await self.wait_cycles(extra)
        self.reconcile()

    def describe_pending(self):
        parts = []
        if self.dump_offer is not None or self.dump_queue:
            parts.append(f"{len(self.dump_queue) + int(self.dump_offer is not None)} dumps "
                         "not taken")
        if self.loop_held:
            parts.append(f"{len(self.loop_held)} loop results")
        if self.tail_wait:
            parts.append(f"write-backs of slots {[job.slot for job in self.tail_wait]}")
        if self.expected_updates:
            parts.append(f"updates of slots {[job.slot for job, _ in self.expected_updates]}")
        if self.expected_reacq or self.observed_reacq:
            parts.append("reacquisition requests")
        if self.band_offer or self.band_queue or self.verdict_expected:
            parts.append("the between-band check")
        if self.meas_offer is not None or self.meas_queue or self.meas_pending:
            parts.append("measurement status reads")
        if self.host_slot is not None or self.host_pending is not None:
            parts.append("a host status read")
        if any(v is not None for v in self.port_offer.values()) or any(self.port_events.values()):
            parts.append("events at the ports")
        if self.pulses:
            parts.append("pulses")
        if self.observed_updates:
            parts.append(f"model updates for {list(self.observed_updates)[:2]}")
        if self.pop_events and self.expected_events["tail"]:
            parts.append(f"tail events {list(self.expected_events['tail'])[:4]}")
        if self.nav_ready_rate >= 1.0 and self.expected_nav:
            parts.append(f"navigation packets {list(self.expected_nav)[:2]}")
        return ", ".join(parts) or "nothing"

    async def until(self, predicate):
        while not predicate():
            await RisingEdge(self.dut.clk)

    # Checks

    def fail(self, text):
        self.mismatches.append(f"cycle {self.cycle}: {text}")
        if len(self.mismatches) <= 20:
            self.dut._log.error(text)

    def check(self, what="test"):
        self.reconcile(final=True)
        if self.mismatches:
            head = "\n".join(self.mismatches[:20])
            raise BenchError(f"{what}: {len(self.mismatches)} mismatches\n{head}")

    def compare(self, what, seen, expected, names=None):
        names = names or expected.keys()
        wrong = {name: (seen.get(name), expected.get(name)) for name in names
                 if seen.get(name) != expected.get(name)}
        if wrong:
            self.fail(f"{what}: seen and expected differ in {wrong}")
        return not wrong

    def reconcile(self, final=False):
        self._match_updates()
        self._pairwise("reacquisition request", self.observed_reacq, self.expected_reacq)
        self._pairwise("navigation packet", self.observed_nav, self.expected_nav)
        for name in self.expected_events:
            self._pairwise(f"{name} event", self.observed_events[name],
                           self.expected_events[name])
        if final:
            for name in self.expected_events:
                for ev in self.expected_events[name]:
                    self.fail(f"expected {name} event {ev} never left the queue")
                for ev in self.observed_events[name]:
                    self.fail(f"unexpected {name} event {ev}")
                self.expected_events[name].clear()
                self.observed_events[name].clear()
            for what, queue in (("update", self.observed_updates),
                                ("reacquisition request", self.observed_reacq),
                                ("navigation packet", self.observed_nav)):
                for item in queue:
                    self.fail(f"unexpected {what} {item}")
                queue.clear()
            for what, queue in (("update", self.expected_updates),
                                ("reacquisition request", self.expected_reacq),
                                ("navigation packet", self.expected_nav)):
                for item in queue:
                    self.fail(f"expected {what} {item} never came")
                queue.clear()

    def _pairwise(self, what, observed, expected):
        while observed and expected:
            seen = observed.popleft()
            want = expected.popleft()
            job = None
            if isinstance(want, tuple):
                job, want = want
            self.compare(what, seen, want)
            if job is not None:
                job.update = seen
                self._job_done(job)

    def _match_updates(self):
        """Updates leave in job order, so one that skips ahead means the skipped ones were lost."""
        while self.observed_updates:
            seen = self.observed_updates[0]
            key = (seen["slot"], seen["apply_index"])
            keys = [(want["slot"], want["apply_index"]) for _, want in self.expected_updates]
            if key not in keys:
                self.observed_updates.popleft()
                self.fail(f"unexpected update {seen}")
                continue
            for _ in range(keys.index(key)):
                job, want = self.expected_updates.popleft()
                self.fail(f"expected update {want} never came")
                self._job_done(job)
            job, want = self.expected_updates.popleft()
            self.observed_updates.popleft()
            self.compare("update", seen, want)
            job.update = seen
            self._job_done(job)

    def _job_done(self, job):
        self.busy.discard(job.slot)
        job.done.set()

    # Counters

    def counters(self):
        dut = self.dut
        return {name: int(getattr(dut, name).value)
                for name in ("event_drop_count", "slip_count", "parity_count", "discard_count",
                             "nav_drop_count", "lock_parity_count")}

    def check_counters(self):
        seen = self.counters()
        want = {"slip_count": self.model.slip_total, "parity_count": self.model.parity_total,
                "discard_count": self.model.discard_total, "nav_drop_count": 0,
                "lock_parity_count": self.model.lock_parity_total}
        self.compare("counters", seen, want)
        return seen

    def lost_map(self):
        return int(self.dut.lost_map.value)

    # The engine

    async def _engine(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.reset_request is not None:
                await self._reset_sequence(self.reset_request)
                self.reset_request = None
                continue
            self._drive()
            await ReadOnly()
            self._sample()
            if self.quiet_event is not None and (self.quiet() or self.cycle > self.quiet_limit):
                self.quiet_event.set()

    async def _reset_sequence(self, cycles):
        dut = self.dut
        self.in_reset = True
        self._write("rst_n", 0, force=True)
        self._drive_idle()
        self.model.reset()
        self.loop.reset()
        # bk_corr shares the core reset, so its slots come back OFF at generation 0
        for slot in range(SLOTS):
            self.set_corr(slot, role=0, generation=0, config_pending=0, restart_pending=0)
        for job in list(self.busy_jobs()):
            job.done.set()
        self._clear()
        for _ in range(cycles):
            await ReadOnly()
            flags = int(dut.flags.value) & RESET_QUIET
            if flags:
                self.fail(f"valid or ready outputs {flags:#x} high while rst_n is low")
            await FallingEdge(dut.clk)
            self.cycle += 1
        self._write("rst_n", 1, force=True)
        self.in_reset = False
        self.since_release = -1
        self.static_dirty = True
        for job in self.after_reset:
            self.dump_queue.append(job)
        self.after_reset = []

    def busy_jobs(self):
        jobs = [self.dump_offer] if self.dump_offer else []
        jobs += list(self.dump_queue) + [held["job"] for held in self.loop_held]
        jobs += list(self.tail_wait)
        jobs += [job for job, _ in self.expected_updates]
        return [job for job in jobs if job is not None]

    def _drive(self):
        rng = self.rng
        self.since_release += 1
        n = self.since_release
        self._drive_static()

        # Dumps
        if self.dump_offer is None:
            for job in list(self.dump_queue):
                if job.slot not in self.busy:
                    self.dump_queue.remove(job)
                    self.dump_offer = job
                    self.busy.add(job.slot)
                    job.cycles["offered"] = n
                    self._write("dump", DUMP.pack(**job.dump))
                    break
        self._write("dump_valid", int(self.dump_offer is not None))

        # bk_loop: jobs on its 16-cycle grid, results after its latency
        ready = n >= LOOP_GRID and n % LOOP_GRID == 0 and len(self.loop_held) < LOOP_HELD
        self._write("loop_job_ready", int(ready))
        out = self.loop_held[0] if self.loop_held else None
        presenting = out is not None and n >= out["accepted"] + LOOP_LATENCY
        if presenting and not out.get("driven"):
            self._write("loop_out", LOOP_OUT.pack(**out["job"].loop_out))
            out["driven"] = True
        self._write("loop_valid", int(presenting))

        self._write("update_ready", int(rng.random() < self.update_ready_rate))
        self._write("reacq_ready", int(rng.random() < self.reacq_ready_rate))
        self._write("nav_ready", int(rng.random() < self.nav_ready_rate))
        self._write("event_pop", int(self.pop_events))

        # Band phases and the end marker
        if self.band_offer is None and self.band_queue and not self.verdict_expected:
            self.band_offer = self.band_queue.popleft()
            slot, phase, end = self.band_offer
            self._write("band_slot", slot)
            self._write("band_phase", phase)
            self._write("band_end", end)
        self._write("band_valid", int(self.band_offer is not None))

        # Status reads
        if self.meas_offer is None and self.meas_queue:
            self.meas_offer = self.meas_queue.popleft()
            self._write("meas_status_req_slot", self.meas_offer)
        self._write("meas_status_req_valid", int(self.meas_offer is not None))
        host = self.host_slot is not None and self.host_pending is None
        if host:
            self._write("host_status_req_slot", self.host_slot)
        self._write("host_status_req_valid", int(host))
        self._host_now = host

        # Event ports
        for name in PORT_SOURCES:
            if self.port_offer[name] is None and self.port_events[name]:
                self.port_offer[name] = self.port_events[name].popleft()
                self._write(f"{name}_event", EVENT.pack(**self.port_offer[name]))
            self._write(f"{name}_event_valid", int(self.port_offer[name] is not None))

        # One-cycle pulses, one of each kind per cycle
        commit = state_errors = epoch = None
        fe = {"underflow": 0, "overflow": 0}
        keep = []
        errors = {}
        for kind, value in self.pulses:
            if kind == "commit" and commit is None:
                commit = value
            elif kind == "state_error" and value // 28 not in errors:
                errors[value // 28] = value
            elif kind == "epoch" and epoch is None:
                epoch = value
            elif kind == "fe" and not fe["overflow" if value else "underflow"]:
                fe["overflow" if value else "underflow"] = 1
            else:
                keep.append((kind, value))
        self.pulses = keep
        self._write("commit_taken", int(commit is not None))
        if commit is not None:
            packed = dict(commit, first=SLOT_CFG.pack(**commit["first"]),
                          second=SLOT_CFG.pack(**commit["second"]))
            self._write("commit", COMMIT.pack(**packed))
            self.model.commit(commit)
        valid = slots = 0
        for lane, slot in errors.items():
            valid |= 1 << lane
            slots |= slot << (7 * lane)
            self.model.state_error(slot)
        self._write("state_error_valid", valid)
        if errors:
            self._write("state_error_slot", slots)
        self._write("epoch_taken", int(epoch is not None))
        if epoch is not None:
            self._write("epoch_last", epoch)
            self.model.epoch_taken(epoch)
        self._write("fe_underflow", fe["underflow"])
        self._write("fe_overflow", fe["overflow"])
        self.fe_now = fe

    def _read(self, name):
        # The bit string is read directly, because building a LogicArray every cycle took most
        # of the run time of the long runs.
        bits = getattr(self.dut, name)._handle.get_signal_val_binstr()
        try:
            return int(bits, 2)
        except ValueError:
            self.fail(f"{name} is {bits}")
            return 0

    def _sample(self):
        n = self.since_release
        flags = self._read("flags")
        self.flags = flags

        if n == 0 and not flags & F_DUMP_READY:
            self.fail("dump_ready is low in the first cycle after reset")

        # Dump taken at the head
        if self.dump_offer is not None and flags & F_DUMP_READY:
            job = self.dump_offer
            job.cycles["taken"] = n
            job.cycles["head_idle"] = not self.head_wait
            self.jobs_seen.append(job)
            self.head_wait.append(job)
            self.dump_offer = None

        # Job toward bk_loop
        job_valid = bool(flags & F_LOOP_JOB_VALID)
        taken = job_valid and self.written.get("loop_job_ready")
        if job_valid and self.loop_job_first is None:
            self.loop_job_first = n
        # The context follows the handshake by one cycle
        if bool(flags & F_CTX_VALID) != self.loop_job_taken:
            self.fail(f"ctx_valid is {int(bool(flags & F_CTX_VALID))} while the loop job "
                      f"handshake of the cycle before was {int(self.loop_job_taken)}")
        self.loop_job_taken = bool(taken)
        if taken:
            self._loop_job(n)
            self.loop_job_first = None

        # Loop result taken by bk_lock
        if self.written.get("loop_valid") and flags & F_LOOP_READY:
            held = self.loop_held.popleft()
            job = held["job"]
            job.cycles["loop_taken"] = n
            job.cycles["lock_idle"] = all("lock_taken" in j.cycles for j in self.tail_wait)
            self.tail_wait.append(job)
        if flags & F_LOCK_VALID and self.lock_first is None:
            self.lock_first = n
        if flags & F_LOCK_VALID and flags & F_LOCK_READY:
            waiting = [j for j in self.tail_wait if "lock_taken" not in j.cycles]
            if waiting:
                waiting[0].cycles["lock_taken"] = n
                waiting[0].cycles["lock_valid"] = self.lock_first
                waiting[0].cycles["tail_free"] = self._tail_free(n, flags)
            self.lock_first = None
        if flags & F_UPDATE_VALID and self.update_first is None:
            self.update_first = n

        # Loop write-back from the tail
        if flags & F_WB_VALID:
            self._writeback(n, bool(flags & F_WB_ACCEPT))

        # Loop update
        if flags & F_UPDATE_VALID and self.written.get("update_ready"):
            update = UPDATE.unpack(self._read("update"))
            update["cycle"] = n
            update["first"] = self.update_first
            self.update_first = None
            self.update_log.append(update)
            self.observed_updates.append({k: v for k, v in update.items()
                                          if k not in ("cycle", "first")})

        # Reacquisition
        if flags & F_REACQ_VALID and self.written.get("reacq_ready"):
            request = REACQ.unpack(self._read("reacq"))
            self.reacq_log.append((n, request))
            self.observed_reacq.append(request)

        # Between-band check
        if self.band_offer is not None and flags & F_BAND_READY:
            slot, phase, end = self.band_offer
            if end:
                self.verdict_expected.append(self.model.band_end())
            else:
                self.model.band_phase(slot, phase)
            self.band_offer = None
        if flags & F_VERDICT_VALID:
            seen = self._read("verdict_slip")
            if not self.verdict_expected:
                self.fail(f"verdict_valid with {seen:#x} and no end marker taken")
            else:
                want = self.verdict_expected.popleft()
                if seen != want:
                    self.fail(f"verdict_slip {seen:#x}, expected {want:#x}")
                self.verdicts.append(seen)

        # Measurement status
        # After a take the ready stays low until the read is granted, comes back high in the next
        # cycle, and the response follows one cycle after that, three or more after the take.
        meas_ready = bool(flags & F_MEAS_REQ_READY)
        for entry in self.meas_pending:
            if entry[1] is None and meas_ready:
                if n - entry[0] < 2:
                    self.fail(f"meas_status_req_ready high {n - entry[0]} cycle after the "
                              f"request of slot {entry[2]} was taken")
                entry[1] = n + 1
        if self.meas_offer is not None and meas_ready:
            self.meas_pending.append([n, None, self.meas_offer,
                                      self.model.meas_status(self.meas_offer)])
            self.meas_offer = None
        if flags & F_MEAS_RSP_VALID:
            seen = MEAS_STATUS.unpack(self._read("meas_status_rsp"))
            if not self.meas_pending:
                self.fail("meas_status_rsp_valid with no request")
            else:
                taken, due, slot, want = self.meas_pending.popleft()
                if due != n:
                    self.fail(f"meas status of slot {slot} came {n - taken} cycles after the "
                              f"request, not one cycle after the ready came back")
                if n - taken > 3:
                    self.meas_waited += 1
                self.compare(f"meas status of slot {slot}", seen, want)
                self.meas_results.append((slot, seen))
        elif self.meas_pending and self.meas_pending[0][1] is not None \
                and self.meas_pending[0][1] < n:
            _, _, slot, _ = self.meas_pending.popleft()
            self.fail(f"no meas status response for slot {slot} at its cycle")

        # Host status
        if self._host_now:
            slot = self.host_slot
            self.host_pending = (slot, n, self.model.host_status(
                slot, self.corr_role[slot], self.corr_generation[slot],
                self.corr_config_pending[slot], self.corr_restart_pending[slot]))
            self.host_slot = None
        if flags & F_HOST_RSP_VALID:
            seen = SLOT_STATUS.unpack(self._read("host_status_rsp"))
            if self.host_pending is None:
                self.fail("host_status_rsp_valid with no request")
            else:
                slot, _, want = self.host_pending
                self.compare(f"host status of slot {slot}", seen, want)
                self.host_results.append((slot, seen))
                self.host_pending = None

        # Event ports
        # An offer is accepted while its ready is high and waits in its source's skid entry until
        # the queue takes it, so the held events are the skid entries and this cycle's offers.
        self.held_ports = dict(self.port_skid)
        for name in PORT_SOURCES:
            offer = self.port_offer[name]
            ready = bool(flags & PORT_READY[name])
            if ready and name in self.port_skid:
                self.fail(f"{name}_event_ready is high while its skid entry holds "
                          f"{self.port_skid[name]}")
            if offer is not None and ready:
                self.port_taken.append((n, name, offer))
                self.expected_events[name].append(offer)
                if name == "corr" and offer["kind"] == im.EV_LATE_UPDATE:
                    self.model.late_event(offer["slot"])
                self.held_ports[name] = offer
                self.port_offer[name] = None

        # Event queue
        popped = None
        if self.written.get("event_pop") and flags & F_EVENT_VALID:
            popped = EVENT.unpack(self._read("event_head"))
            self.popped.append((n, popped))
            self._classify(popped)
        if self.event_model is not None:
            self._event_model_cycle(flags, n, popped)
        if flags & F_EVENT_PUSHED:
            self.pushed += 1
        if flags & F_EVENT_DROPPED:
            self.dropped += 1

        # Navigation packets
        if flags & F_NAV_VALID and self.written.get("nav_ready"):
            self.observed_nav.append(unpack_nav(self._read("nav_packet")))
            self.nav_count += 1

        self.reconcile()

    def _event_model_cycle(self, flags, n, popped):
        """The queue's choice in this cycle, from the model, against the port that was taken,
        and the entry the model removes against the one the design showed."""
        model = self.event_model
        if popped is not None:
            want = model.entries[0] if model.entries else None
            if popped != want:
                self.fail(f"cycle {n}: popped {popped}, the model's head is {want}")
        chosen, _, _ = model.cycle(
            self.held_ports, underflow=bool(self.fe_now["underflow"]),
            overflow=bool(self.fe_now["overflow"]), index=self.sample_index,
            pop=popped is not None)
        self.port_skid = {name: offer for name, offer in self.held_ports.items()
                          if name != chosen}

    def _classify(self, ev):
        kind = ev["kind"]
        if kind == im.EV_STATE_PARITY:
            corr = self.expected_events["corr"]
            waiting_corr = [e for e in corr if e["kind"] == im.EV_STATE_PARITY]
            source = "corr" if waiting_corr and waiting_corr[0] == ev else "tail"
        else:
            source = SOURCE_OF_TYPE.get(kind, "fe")
        self.observed_events[source].append(ev)

    def expect_fe_event(self, overflow, index):
        kind = im.EV_FE_OVERFLOW if overflow else im.EV_FE_UNDERFLOW
        self.expected_events["fe"].append(im.event(kind, 0, 0, index))

    def _loop_job(self, n):
        dut = self.dut
        dump = DUMP.unpack(self._read("loop_job_dump"))
        mode = self._read("loop_job_mode")
        rel_mode = self._read("loop_job_rel_mode")
        pull_in = self._read("loop_job_pull_in_set")
        track = self._read("loop_job_track_set")
        if not self.head_wait:
            self.fail(f"loop job for slot {dump['slot']} with no dump taken")
            return
        job = self.head_wait.popleft()
        job.cycles["head"] = n
        if self.loop_job_first is not None:
            job.cycles["job_valid"] = self.loop_job_first
        self.compare(f"loop_job_dump of slot {job.slot}", dump, job.dump)
        head = self.model.head(job.dump)
        job.head = head
        job.dut_mode = (mode, rel_mode, pull_in, track)
        self.compare(f"loop job of slot {job.slot} at index {job.dump['index']}",
                     {"mode": mode, "rel_mode": rel_mode, "pull_in_set": pull_in,
                      "track_set": track},
                     {"mode": head.mode, "rel_mode": head.rel_mode,
                      "pull_in_set": head.pull_in_set, "track_set": head.track_set})
        if job.loop_override is not None:
            out = dict(job.loop_override)
            out.update(slot=job.slot, role=job.dump["role"], generation=job.dump["generation"],
                       index=job.dump["index"])
        else:
            if job.slot in self.loop_state_errors:
                self.loop.corrupt(job.slot)
                self.loop_state_errors.discard(job.slot)
            out = self.loop.job(job.dump, mode, rel_mode, pull_in, track, self.coef)
        job.loop_out = out
        self.loop_held.append({"job": job, "accepted": n})

    def _writeback(self, n, accept):
        slot = self._read("loop_wb_slot")
        if not self.tail_wait:
            self.fail(f"loop write-back for slot {slot} with no job in the tail")
            return
        job = self.tail_wait.popleft()
        job.cycles["wb"] = n
        self.tail_last = job
        self.wb_log.append((n, slot, accept))
        if slot != job.slot:
            self.fail(f"loop write-back names slot {slot}, the job is slot {job.slot}")
        outcome = self.model.finish(job.head, job.loop_out, self.corr_generation[job.slot])
        job.outcome = outcome
        job.accept = accept
        if accept != outcome.accepted:
            self.fail(f"loop_wb_accept {int(accept)} for slot {job.slot} at index "
                      f"{job.dump['index']}, expected {int(outcome.accepted)}")
        if job.loop_override is None:
            self.loop.writeback(job.slot, accept)
        self.expected_events["tail"].extend(outcome.events)
        if outcome.reacq is not None:
            self.expected_reacq.append(outcome.reacq)
        self.expected_nav.extend(outcome.nav)
        if outcome.update is not None:
            update = self.model.writer(outcome.update, self.corr_generation[job.slot])
            # A job the design refused sends nothing, and the refusal is already reported
            if update is not None and accept:
                job.expect_update = True
                self.expected_updates.append((job, update))
                self.reconcile()
                return
        self._job_done(job)

    # Timing of the chain, checked where nothing waits

    def _tail_free(self, n, flags):
        """Whether the tail can start a lock result taken in cycle n at once: no reacquisition
        request waits untaken, the writer offers nothing, and the events of the job before have
        had a cycle each to enter the queue."""
        if flags & F_REACQ_VALID and not self.written.get("reacq_ready"):
            return False
        if flags & F_UPDATE_VALID:
            return False
        last = self.tail_last
        if last is None or last.outcome is None or not last.outcome.events:
            return True
        return n - last.cycles["wb"] > len(last.outcome.events) + 1

    def timing_problems(self):
        """Jobs whose steps took other than the figures of the timing table."""
        problems = []
        updates = {(u["slot"], u["apply_index"]): u for u in self.update_log}
        previous_update = None
        for job in self.jobs_seen:
            c = job.cycles
            pair = job.dump["role"] == im.ROLE_MASTER
            where = f"{'pair' if pair else 'single'} slot {job.slot} index {job.dump['index']}"
            head, lock = (6, 15) if pair else (5, 14)
            if c.get("head_idle") and "job_valid" in c and c["job_valid"] - c["taken"] != head:
                problems.append(f"{where}: loop_job_valid {c['job_valid'] - c['taken']} cycles "
                                f"after the dump was taken, not {head}")
            if c.get("lock_idle") and c.get("lock_valid") is not None and "loop_taken" in c \
                    and c["lock_valid"] - c["loop_taken"] != lock:
                problems.append(f"{where}: lock result offered {c['lock_valid'] - c['loop_taken']}"
                                f" cycles after the loop result was taken, not {lock}")
            if "wb" in c and "lock_taken" in c and c["wb"] - c["lock_taken"] < 6:
                problems.append(f"{where}: loop_wb_valid {c['wb'] - c['lock_taken']} cycles after "
                                "the lock result was taken, fewer than 6")
            if "wb" in c and "lock_taken" in c and job.outcome is not None \
                    and job.outcome.reacq is None and c.get("tail_free") \
                    and c["wb"] - c["lock_taken"] != 6:
                problems.append(f"{where}: loop_wb_valid {c['wb'] - c['lock_taken']} cycles after "
                                "the lock result was taken by a free tail, not 6")
            if job.update is not None and "lock_taken" in c and c.get("tail_free"):
                update = updates.get((job.slot, job.update["apply_index"]))
                free = previous_update is None or previous_update["cycle"] < c["lock_taken"] + 10
                if update is not None and free and update["first"] - c["lock_taken"] != 10:
                    problems.append(f"{where}: update_valid {update['first'] - c['lock_taken']} "
                                    "cycles after the lock result was taken, not 10")
                if update is not None:
                    previous_update = update
        return problems

"""Drivers, logs and the model replay of the acquisition path bench."""

import random
from dataclasses import dataclass, field, replace

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from bk_model import acq
from structs import Package
from tbutil import start_from_random_state

NUM_PE = 16
SLOTS_PER_LANE = 4
SLOTS = 16
FRAME_CYCLES = 16
CLOCK_NS = 2
LOG_DEPTH = 256
BIN_LOG_DEPTH = 1024
COPY_CYCLES = 60
MASK32 = (1 << 32) - 1
FAIL_ALL = 0xFFFF_FFFF

PACKAGE = Package()
JOB = PACKAGE["bk_acq_job_t"]
BIN = PACKAGE["bk_acq_bin_t"]
REACQ = PACKAGE["bk_reacq_t"]
COMMIT = PACKAGE["bk_commit_t"]
SLOT_CFG = PACKAGE["bk_slot_cfg_t"]
RESTART = PACKAGE["bk_restart_t"]
EVENT = PACKAGE["bk_event_t"]

ROLE_SINGLE = 1
ROLE_MASTER = 2
ROLE_SLAVE = 3

# Ready and valid outputs of the three units, low in reset and in the first cycle after it
RESET_LOW = ("job_ready", "reacq_ready", "restart_valid", "event_valid", "record_valid",
             "capture_req_valid", "capture_req_ready", "segment_valid", "segment_ready", "replay_valid",
             "search_valid", "search_ready", "bin_valid", "result_rsp_valid")

PROTOCOL = {
    0: "acq_done is not a pulse with the first cycle of each record",
    1: "a restart changed or dropped before it was taken",
    2: "an event changed or dropped before it was taken",
    3: "a record changed or dropped before it was taken",
    4: "a capture request changed or dropped before it was taken",
    5: "a search request changed or dropped before it was taken",
    6: "job_ready or job_queue_full disagrees with the queue level",
    7: "reacq_ready low outside reset",
}


def to_int(handle):
    return int(handle.value)


def mix(index, seed):
    x = (index * 0x9E3779B1 + seed) & MASK32
    x ^= x >> 16
    x = (x * 0x85EBCA6B) & MASK32
    x ^= x >> 13
    return x


def stream_samples(first, count, stream, seed, blank_enable):
    """I and Q of one stream for sample indices first .. first+count-1, zero where blank or blanked."""
    d_i = np.zeros(count, dtype=np.int64)
    d_q = np.zeros(count, dtype=np.int64)
    for offset in range(count):
        index = (first + offset) & MASK32
        hashed = mix(index, seed)
        if blank_enable and (((hashed >> 3) & 63) == 0 or ((hashed >> 9) & 63) == 1):
            continue
        word = mix(hashed, seed ^ 0x5BD1E995)
        byte = (word >> (8 * stream)) & 0xFF
        value_i = byte >> 4
        value_q = byte & 15
        d_i[offset] = value_i - 16 if value_i > 7 else value_i
        d_q[offset] = value_q - 16 if value_q > 7 else value_q
    return d_i, d_q


def slot_copy_of(config):
    return acq.SlotCopy(antenna=config["antenna"], band=config["band"], code_src=config["code_src"],
                        code_index=config["code_index"], code_length=config["code_length"],
                        lfsr1_init=config["lfsr1_init"], lfsr2_init=config["lfsr2_init"])


def small_job(**fields):
    """A software job that the bench runs in about 12,000 cycles, most of them capture."""
    job = acq.Job(code_src=acq.CODE_SRC_GOLD, code_index=2, code_length=32, lfsr1_init=5, lfsr2_init=9,
                  period_samples=128, code_rate=1 << 30, center_freq=0, bin_step=1 << 24, bin_count=1,
                  hyp_start=0, hyp_count=8, coherent=1, noncoherent=1, shift=2, threshold=0, ratio=0)
    return replace(job, **fields)


def slot_config(rng, role=ROLE_SINGLE, **fields):
    config = {
        "role": role, "antenna": rng.randrange(2), "band": rng.randrange(2),
        "code_src": acq.CODE_SRC_MEMORY, "code_index": rng.randrange(14), "code_length": 32,
        "lfsr1_init": rng.randrange(1, 1 << 10), "lfsr2_init": rng.randrange(1, 1 << 10), "boc": 0,
        "sec_enable": 0, "sec_index": 0, "periods": 1, "spacing": 8, "pull_in_set": 0, "track_set": 1,
        "carr_freq": rng.randrange(-(1 << 28), 1 << 28), "code_rate": (1 << 30) // 5, "rel_freq": 0,
    }
    config.update(fields)
    return config


@dataclass
class Observed:
    """One finished job as the bench logs saw it."""

    record: acq.Record
    record_cycle: int
    bins: list
    finish_cycle_sample: int
    search: dict | None = None
    capture: dict | None = None
    restart: dict | None = None
    events: list = field(default_factory=list)


class AcqqBench:
    def __init__(self, dut, seed, read_lead=acq.TAIL_READ_LEAD):
        self.dut = dut
        self.read_lead = read_lead
        self.decisions = []
        self.rng = random.Random(seed)
        self.seed = seed
        self.sample_seed = (seed * 0x2545F491 + 7) & MASK32
        self.blank_enable = 1
        self.chips = [self.rng.randrange(2) for _ in range(acq.CAPTURE_SAMPLES // 16)]
        self.pushes = []
        self.requests = []
        self.commits = []
        self.lost_changes = [(0, 0)]
        self.lost_map = 0
        self.settings = acq.Job()
        self.settings_changes = []
        self.errors = []

    async def start(self):
        dut = self.dut
        # The clock runs before the reset, as at power-up, so every edge before it meets unknown state
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await start_from_random_state(dut, ["clk"], ["rst_n"])
        dut.job_valid.value = 0
        dut.job.value = 0
        dut.reacq_valid.value = 0
        dut.reacq.value = 0
        dut.lost_map.value = 0
        dut.reacq_settings.value = 0
        dut.commit_taken.value = 0
        dut.commit.value = 0
        dut.sample_seed.value = self.sample_seed
        dut.blank_enable.value = self.blank_enable
        word = 0
        for number, chip in enumerate(self.chips[:4096]):
            word |= chip << number
        dut.code_table.value = word
        dut.copy_cycles.value = COPY_CYCLES
        dut.stall.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._watch_decisions())
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)

    async def _watch_decisions(self):
        """The first cycle of every restart_hold pulse, which is the cycle of a handoff decision."""
        dut = self.dut
        hold = dut.restart_hold
        before = 0
        while True:
            await FallingEdge(dut.clk)
            level = int(hold.value) if dut.rst_n.value == 1 else 0
            if level and not before:
                self.decisions.append(self.now())
            before = level

    def now(self):
        return to_int(self.dut.cycle)

    # Stimulus, each call starting and ending at a falling edge

    async def transfer(self, ready, limit=400_000):
        """Waits, from a falling edge with valid driven, for the rising edge that takes it.

        Returns the cycle of the transfer and ends at the falling edge after it. Ready is read in
        the middle of the cycle, because the simulator shows flops already updated at a rising edge.
        """
        for _ in range(limit):
            await ReadOnly()
            if ready.value == 1:
                cycle = self.now()
                await FallingEdge(self.dut.clk)
                return cycle
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"{ready._name} stayed low for {limit} cycles")

    async def push(self, job):
        dut = self.dut
        dut.job.value = JOB.pack(**replace(job, reacq=0).as_dict())
        dut.job_valid.value = 1
        cycle = await self.transfer(dut.job_ready)
        dut.job_valid.value = 0
        self.pushes.append((cycle, job))
        return cycle

    async def check_full(self, cycles):
        """The queue shows full and not ready for `cycles` cycles.

        The host refuses a push into a full queue before it reaches bk_acqq, and a valid once raised
        must hold until taken, so no push is presented here.
        """
        dut = self.dut
        for _ in range(cycles):
            await ReadOnly()
            assert dut.job_ready.value == 0 and dut.job_queue_full.value == 1, "a full queue is ready"
            await FallingEdge(dut.clk)

    async def request(self, slot, carr_freq, code_rate):
        dut = self.dut
        dut.reacq.value = REACQ.pack(slot=slot, index=to_int(dut.sample_index), carr_freq=carr_freq,
                                     code_rate=code_rate)
        dut.reacq_valid.value = 1
        cycle = await self.transfer(dut.reacq_ready)
        dut.reacq_valid.value = 0
        self.requests.append((cycle, slot, carr_freq, code_rate))
        return cycle

    async def offer_commit(self, slot, first, pair=False, start=False, second=None):
        """A commit offered from this cycle as bk_corr lets it leave its port entry, never while the queue
        holds or offers a handoff or the handoff waits in bk_corr's entry, with its notice in the cycle
        after. Returns (taken, notice) cycles, taken being the cycle the commit leaves the entry."""
        dut = self.dut
        while True:
            await ReadOnly()
            if dut.restart_hold.value == 0 and dut.restart_valid.value == 0 and dut.handoff_parked.value == 0:
                break
            await FallingEdge(dut.clk)
        taken = self.now()
        await FallingEdge(dut.clk)
        notice = await self.commit(slot, first, pair=pair, start=start, second=second)
        return taken, notice

    async def commit(self, slot, first, pair=False, start=False, second=None):
        """Drives the commit notice of bk_corr in this cycle."""
        dut = self.dut
        second = second or slot_config(self.rng, role=ROLE_SLAVE)
        dut.commit.value = COMMIT.pack(slot=slot, pair=int(pair), start=int(start),
                                       apply_index=to_int(dut.sample_index) + 3000,
                                       first=SLOT_CFG.pack(**first), second=SLOT_CFG.pack(**second))
        dut.commit_taken.value = 1
        cycle = self.now()
        await FallingEdge(dut.clk)
        dut.commit_taken.value = 0
        self.commits.append((cycle, slot, pair, start, slot_copy_of(first)))
        return cycle

    async def set_lost(self, lost_map):
        self.dut.lost_map.value = lost_map
        self.lost_map = lost_map
        self.lost_changes.append((self.now(), lost_map))
        await FallingEdge(self.dut.clk)

    def set_settings(self, settings):
        self.dut.reacq_settings.value = JOB.pack(**settings.as_dict())
        self.settings = settings
        self.settings_changes.append((self.now(), settings))

    async def wait_records(self, count, step=64):
        while to_int(self.dut.record_count) < count:
            await ClockCycles(self.dut.clk, step)
        await FallingEdge(self.dut.clk)

    async def wait_busy(self):
        """Waits until a job has started and is well into its capture or search."""
        while self.dut.acq_busy.value != 1:
            await ClockCycles(self.dut.clk, 4)
        await ClockCycles(self.dut.clk, 40)
        await FallingEdge(self.dut.clk)

    async def quiet(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)

    # Logs

    def logs(self):
        dut = self.dut
        count = {name: to_int(getattr(dut, f"{name}_count"))
                 for name in ("push", "reacq", "capture", "done", "search", "restart", "event", "record")}
        bins = to_int(dut.bin_count)
        assert max(count.values()) < LOG_DEPTH and bins < BIN_LOG_DEPTH, f"bench logs overflowed: {count}"
        logs = {
            "push": [to_int(dut.log_push_cycle[n]) for n in range(count["push"])],
            "reacq": [to_int(dut.log_reacq_cycle[n]) for n in range(count["reacq"])],
            "capture": [{
                "cycle": to_int(dut.log_capture_cycle[n]),
                "sample": to_int(dut.log_capture_sample[n]),
                "freq": to_int(dut.log_capture_request[n]) >> 22,
                "stream": (to_int(dut.log_capture_request[n]) >> 20) & 3,
                "shift": (to_int(dut.log_capture_request[n]) >> 17) & 7,
                "length": to_int(dut.log_capture_request[n]) & 0x1FFFF,
            } for n in range(count["capture"])],
            "done": [{"cycle": to_int(dut.log_done_cycle[n]), "index": to_int(dut.log_done_index[n])}
                     for n in range(count["done"])],
            "search": [{
                "cycle": to_int(dut.log_search_cycle[n]),
                "job": JOB.unpack(to_int(dut.log_search_job[n])),
                "coherent": to_int(dut.log_search_shape[n]) >> 33,
                "total": (to_int(dut.log_search_shape[n]) >> 1) & MASK32,
                "cyclic": to_int(dut.log_search_shape[n]) & 1,
            } for n in range(count["search"])],
            "bins": [{
                "result": acq.BinResult(**BIN.unpack(to_int(dut.log_bin[n]))),
                "last": to_int(dut.log_bin_last[n]),
                "sample": to_int(dut.log_bin_sample[n]),
            } for n in range(bins)],
            "restart": [dict(RESTART.unpack(to_int(dut.log_restart[n])), cycle=to_int(dut.log_restart_cycle[n]))
                        for n in range(count["restart"])],
            "event": [dict(EVENT.unpack(to_int(dut.log_event[n])), cycle=to_int(dut.log_event_cycle[n]),
                           offered=to_int(dut.log_event_offered[n])) for n in range(count["event"])],
            "record": [],
        }
        for n in range(count["record"]):
            word = to_int(dut.log_record[n])
            words = [(word >> (64 * w)) & ((1 << 64) - 1) for w in range(8)]
            status = to_int(dut.log_record_capture[n])
            logs["record"].append({"record": acq.Record.from_words(words), "words": words,
                                   "cycle": to_int(dut.log_record_cycle[n]),
                                   "capture": (status >> 3, (status >> 2) & 1, status & 3)})
        return logs

    # Model replay

    def replay(self, logs, slot_copies=None):
        """Runs the job queue model through the bench's inputs and the design's job boundaries.

        Returns one expectation per job in start order. The design's own timing (capture sample,
        finish index, restart and record cycles) comes from the logs, and everything derived from
        it comes from the model.
        """
        queue = acq.JobQueue(SLOTS, SLOTS_PER_LANE, NUM_PE)
        if slot_copies:
            queue.slot_copy = list(slot_copies)
        memory = acq.CaptureMemory()
        assert [cycle for cycle, _ in self.pushes] == logs["push"], "push cycles differ from the log"
        assert [cycle for cycle, *_ in self.requests] == logs["reacq"], "request cycles differ from the log"

        # Restart notices as the harness makes them for bk_corr, with the generation it steps for every
        # restart: the cycle after a commit notice with start, and three cycles after a handoff is taken
        # A start that meets a handoff's write is written, and noticed, one cycle later.
        notices = []
        busy = set()
        for restart in logs["restart"]:
            notices.append((restart["cycle"] + acq.RESTART_NOTICE_DELAY, restart["slot"], False))
            busy.add(restart["cycle"] + acq.RESTART_NOTICE_DELAY)
        for cycle, slot, pair, start, copy in self.commits:
            if start:
                notice = cycle + 1
                while notice in busy:
                    notice += 1
                busy.add(notice)
                notices.append((notice, slot, pair))
        notices.sort()
        self.restart_notices = []
        counts = {}
        for cycle, slot, pair in notices:
            counts[slot] = (counts.get(slot, 0) + 1) & acq.GEN_MASK
            self.restart_notices.append((cycle, slot, pair, counts[slot]))

        def generation_in(slot, cycle):
            value = 0
            for notice_cycle, notice_slot, _, generation in self.restart_notices:
                if notice_slot == slot and notice_cycle <= cycle:
                    value = generation
            return value

        inputs = []
        for cycle, job in self.pushes:
            inputs.append((cycle, 0, "push", job))
        for cycle, slot, carr_freq, code_rate in self.requests:
            stamp = generation_in(slot, cycle - self.read_lead)
            inputs.append((cycle, 2, "request", (slot, carr_freq, code_rate, stamp)))
            inputs.append((cycle + acq.REQUEST_CHOICE_DELAY, 9, "wake", None))
        for cycle, slot, pair, start, copy in self.commits:
            inputs.append((cycle, 1, "commit", (slot, pair, start, copy)))
        for cycle, slot, pair, generation in self.restart_notices:
            inputs.append((cycle, 1, "notice", (slot, pair, generation)))
        # Settings and the LOST map are read when a job starts, so a change goes before a request
        for cycle, lost_map in self.lost_changes:
            inputs.append((cycle, -1, "lost", lost_map))
        for cycle, settings in self.settings_changes:
            inputs.append((cycle, -1, "settings", settings))
        for restart in logs["restart"]:
            inputs.append((restart["cycle"], 4, "handoff", restart["slot"]))
        # Notices up to and including the decision's cycle are seen by it
        for cycle in self.decisions:
            inputs.append((cycle, 3, "decision", None))
        ends = [entry["cycle"] for entry in logs["record"]]
        inputs.sort(key=lambda item: (item[0], item[1]))

        state = {"lost_map": 0, "running": None, "finished": 0}
        expectations = []
        captures = iter(logs["capture"])
        dones = iter(logs["done"])
        bins = list(logs["bins"])
        searches = iter(logs["search"])

        def start_job(cycle):
            if state["running"] is None:
                state["running"] = queue.start(state["lost_map"], cycle)

        def finish_before(cycle):
            # A job that ended before `cycle` makes room for the next, chosen from what waited then
            while state["running"] is not None and state["finished"] < len(ends) \
                    and ends[state["finished"]] < cycle:
                started = state["running"]
                expectations.append(self._finish(queue, started, captures, dones, bins, searches, memory))
                end = ends[state["finished"]]
                state["running"] = None
                state["finished"] += 1
                start_job(end)

        for position, (cycle, _, kind, value) in enumerate(inputs):
            finish_before(cycle)
            if kind == "push":
                queue.push(value, cycle)
            elif kind == "request":
                queue.request(value[0], value[1], value[2], cycle, value[3])
            elif kind == "commit":
                slot, pair, start, copy = value
                queue.commit(slot, pair, start, copy, cycle)
            elif kind == "notice":
                queue.restart_notice(value[0], value[1], value[2], cycle)
            elif kind == "lost":
                state["lost_map"] = value
            elif kind == "settings":
                queue.settings = value
            elif kind == "handoff":
                queue.handoff_taken(cycle)
            elif kind == "decision":
                queue.handoff_decided(cycle)
            # Everything taken in one cycle is seen together by the next choice
            if position + 1 == len(inputs) or inputs[position + 1][0] != cycle:
                start_job(cycle)
        finish_before(float("inf"))
        if state["running"] is not None:
            expectations.append({"started": state["running"], "job": state["running"].entry.job,
                                 "errors": ["the model has a job running that the design never finished"]})
        self.queue = queue
        return expectations

    def _finish(self, queue, started, captures, dones, bins, searches, memory):
        job = started.entry.job.effective()
        shape = acq.plan(job, NUM_PE)
        expectation = {"started": started, "job": job, "shape": shape, "errors": []}
        if started.capture:
            capture = next(captures, None)
            done = next(dones, None)
            if capture is None or done is None:
                expectation["errors"].append("the job did not capture")
                return expectation
            s0 = capture["sample"] + 1
            expectation["capture"] = capture
            expectation["s0"] = s0
            if done["index"] != s0:
                expectation["errors"].append(f"capture_index {done['index']}, expected {s0}")
            d_i, d_q = stream_samples(s0, acq.DECIMATION * shape.capture_length, job.stream,
                                      self.sample_seed, self.blank_enable)
            d_i, d_q = acq.decimate(d_i, d_q, job.shift, job.capture_freq)
            memory.store(d_i, d_q)
            queue.capture_done(s0)
        else:
            expectation["s0"] = queue.capture.s0
        search = next(searches, None)
        expectation["search"] = search
        job_bins = [bins.pop(0) for _ in range(min(job.bin_count, len(bins)))]
        expectation["bins"] = job_bins
        expected_bins = acq.search(memory, job, self.chips[:job.code_length], NUM_PE, started.capture_freq)
        expectation["expected_bins"] = expected_bins
        finish = job_bins[-1]["sample"] if job_bins else 0
        record, restart, events = acq.outcome(job, expected_bins, expectation["s0"], finish, started.number,
                                              started.reused, started.recaptured, started.entry.cancelled)
        expectation.update(record=record, restart=restart, events=events)
        capture = queue.capture
        expectation["capture_status"] = (int(capture.valid), int(capture.reacq), capture.stream)
        queue.finish()
        return expectation

    def check(self, logs, expectations, label=""):
        """Every job, restart and event against the replay; returns the list of records seen."""
        errors = []
        records = logs["record"]
        if len(records) != len(expectations):
            errors.append(f"{len(records)} records, expected {len(expectations)}")
        restarts = list(logs["restart"])
        events = list(logs["event"])
        for number, (seen, want) in enumerate(zip(records, expectations)):
            errors += [f"job {number}: {error}" for error in want["errors"]]
            job = want["job"]
            if "record" in want and seen["record"] != want["record"]:
                diff = {name: (value, want["record"].as_dict()[name])
                        for name, value in seen["record"].as_dict().items()
                        if value != want["record"].as_dict()[name]}
                errors.append(f"job {number}: record fields (seen, expected) {diff}")
            if "capture_status" in want and seen["capture"] != want["capture_status"]:
                errors.append(f"job {number}: capture valid, reacq and stream {seen['capture']} at its record, "
                              f"expected {want['capture_status']}")
            if seen["words"][7] != 0 or seen["words"][6] >> 16 or seen["words"][5] >> 48:
                errors.append(f"job {number}: unlisted record bits set")
            if seen["record"].handoff and seen["record"].cancelled:
                errors.append(f"job {number}: record marked both HANDOFF and CANCELLED")
            search = want.get("search")
            if search is None:
                errors.append(f"job {number}: no search request")
            else:
                # A reuse job searches against the word its capture was made with
                fields = dict(search["job"])
                wanted = replace(job, capture_freq=want["started"].capture_freq).as_dict()
                for name in ("center_freq", "bin_step", "capture_freq"):
                    fields[name] &= MASK32
                    wanted[name] &= MASK32
                fields.pop("shift")
                wanted.pop("shift")
                if fields != wanted:
                    diff = {name: (value, wanted[name]) for name, value in fields.items() if value != wanted[name]}
                    errors.append(f"job {number}: search job fields (seen, expected) {diff}")
                shape = want["shape"]
                if (search["coherent"], search["total"], search["cyclic"]) != (
                        shape.coherent_length, shape.total, int(shape.cyclic)):
                    shape_seen = (search["coherent"], search["total"], search["cyclic"])
                    errors.append(f"job {number}: search shape {shape_seen}")
            if "capture" in want:
                capture = want["capture"]
                wanted = (job.stream, job.shift, want["shape"].capture_length, job.capture_freq & MASK32)
                if (capture["stream"], capture["shift"], capture["length"], capture["freq"]) != wanted:
                    errors.append(f"job {number}: capture request {capture}, expected {wanted}")
            seen_bins = [entry["result"] for entry in want.get("bins", [])]
            if seen_bins != want.get("expected_bins"):
                errors.append(f"job {number}: bins {seen_bins}, expected {want.get('expected_bins')}")
            if want.get("restart") is not None:
                if not restarts:
                    errors.append(f"job {number}: no restart")
                else:
                    restart = restarts.pop(0)
                    wanted = want["restart"]
                    got = (restart["slot"], restart["generation"], restart["apply_index"],
                           restart["carr_freq"] & MASK32, restart["code_rate"])
                    expect = (wanted.slot, 0, wanted.apply_index, wanted.carr_freq, wanted.code_rate)
                    if got != expect:
                        errors.append(f"job {number}: restart {got}, expected {expect}")
            for kind, slot, detail in want.get("events", []):
                if not events:
                    errors.append(f"job {number}: event {kind} missing")
                    continue
                event = events.pop(0)
                if (event["kind"], event["slot"], event["detail"]) != (kind, slot, detail):
                    errors.append(f"job {number}: event {event['kind'], event['slot'], event['detail']}, "
                                  f"expected {kind, slot, detail}")
                # Both events of a job carry its finish index
                if event["index"] != want["record"].finish:
                    errors.append(f"job {number}: event index {event['index']}, expected the finish "
                                  f"index {want['record'].finish} (offered at {event['offered']}, "
                                  f"taken in cycle {event['cycle']})")
        if restarts:
            errors.append(f"restarts nobody expected: {restarts}")
        if events:
            errors.append(f"events nobody expected: {events}")
        dut = self.dut
        cancels = sum(1 for e in expectations for kind, *_ in e.get("events", []) if kind == acq.EV_HANDOFF_CANCEL)
        wanted_counts = (len(expectations), sum(1 for e in expectations if e.get("restart")), cancels)
        counts = (to_int(dut.job_count), to_int(dut.handoff_count), to_int(dut.cancel_count))
        if counts != wanted_counts:
            errors.append(f"job, handoff and cancel counts {counts}, expected {wanted_counts}")
        protocol = to_int(dut.protocol_errors)
        errors += [PROTOCOL[bit] for bit in PROTOCOL if (protocol >> bit) & 1]
        if (protocol >> 6) & 1:
            seen = to_int(dut.queue_seen)
            errors.append(f"first queue mismatch in cycle {to_int(dut.protocol_cycle)}: ready {seen >> 5}, "
                          f"full {(seen >> 4) & 1}, level {seen & 15}")
        self.errors += [f"{label}: {error}" for error in errors]
        return [entry["record"] for entry in records]

    def expect(self, condition, message):
        """Notes a failed check and goes on, so one fault does not hide the checks after it."""
        if not condition:
            self.errors.append(message)

    def verdict(self):
        # Event stamps last, so that other faults show first in a long list
        errors = sorted(self.errors, key=lambda text: "event index" in text)
        assert not errors, f"{len(errors)} failed checks: " + "; ".join(errors[:16])


# Shared by the job queue tests

def reacq_settings(**fields):
    settings = acq.Job(bin_count=1, bin_step=1 << 22, coherent=1, noncoherent=1, shift=1,
                       threshold=FAIL_ALL, ratio=0)
    return replace(settings, **fields)


def kinds(records):
    """Each record as ('R', target) for reacquisition or ('S', bin count) for a software job."""
    return [("R", r.target_slot) if r.reacq else ("S", r.bin_count) for r in records]


async def lost_slots(bench, slots, settings=None):
    """Commits a single's config to each slot and marks it LOST."""
    for slot in slots:
        await bench.commit(slot, slot_config(bench.rng, code_src=acq.CODE_SRC_MEMORY))
    bench.set_settings(settings or reacq_settings())
    await bench.set_lost(bench.lost_map | sum(1 << slot for slot in slots))


async def start_with_request(bench, slot, config):
    """A start committed to `slot` and a request for it, taken in the same cycle."""
    dut = bench.dut
    dut.commit.value = COMMIT.pack(slot=slot, pair=0, start=1, apply_index=to_int(dut.sample_index) + 3000,
                                   first=SLOT_CFG.pack(**config),
                                   second=SLOT_CFG.pack(**slot_config(bench.rng, role=ROLE_SLAVE)))
    dut.commit_taken.value = 1
    cycle = bench.now()
    await bench.request(slot, 0x0050_0000 + slot, (1 << 30) // 5)
    dut.commit_taken.value = 0
    bench.commits.append((cycle, slot, False, True, slot_copy_of(config)))


async def request_after(bench, slot, cycles):
    """A request for `slot` taken `cycles` cycles after the current one, where a restart was taken."""
    if cycles > 1:
        await bench.quiet(cycles - 1)
    return await bench.request(slot, 0x0050_0000 + slot, (1 << 30) // 5)


async def request_after_restart_run(bench, lead, delays, handoff_delays=None):
    """Requests taken `delays` cycles after a host start notice and `handoff_delays` (the same by
    default) after a handoff restart of their slot.

    The harness stamps each request with its generation of the slot `lead` cycles before it. A
    start's restart notice comes one cycle after its commit notice and a handoff's three cycles after
    it is taken, so a request stands from lead + 1 cycles after a start and lead + 3 after a handoff.
    """
    dut = bench.dut
    rng = bench.rng
    delays = list(delays)
    handoff_delays = delays if handoff_delays is None else list(handoff_delays)
    start_slots = list(range(len(delays)))
    handoff_slots = [len(delays) + number for number in range(len(handoff_delays))]
    assert handoff_slots[-1] < SLOTS, "too many delays for the slots"
    await lost_slots(bench, start_slots + handoff_slots)

    # Host starts, the request in the start's cycle or `delay` cycles after it
    for slot, delay in zip(start_slots, delays):
        config = slot_config(rng, code_src=acq.CODE_SRC_MEMORY)
        if delay == 0:
            await start_with_request(bench, slot, config)
        else:
            await bench.commit(slot, config, start=True)
            await request_after(bench, slot, delay)
        gap = bench.requests[-1][0] - bench.commits[-1][0]
        assert gap == delay, f"slot {slot}: the request came {gap} cycles after the start, not {delay}"
    start_stand = [slot for slot, delay in zip(start_slots, delays) if delay >= lead + 1]
    await bench.wait_records(len(start_stand))
    await bench.quiet(5000)
    bench.expect(to_int(dut.record_count) == len(start_stand),
                 f"{to_int(dut.record_count)} jobs ran after the starts, expected {len(start_stand)} for slots "
                 f"{start_stand}")

    # Handoff restarts of passing jobs, the request in the handoff's cycle or `delay` cycles after it
    done_before = to_int(dut.record_count)
    for number, (slot, delay) in enumerate(zip(handoff_slots, handoff_delays)):
        done = to_int(dut.record_count)
        await bench.push(small_job(stream=1, reuse=int(number > 0), target_valid=1, target_slot=slot))
        while dut.restart_valid.value != 1:
            await FallingEdge(dut.clk)
        handoff = bench.now()
        if delay == 0:
            await bench.request(slot, 0x0050_0000 + slot, (1 << 30) // 5)
        else:
            await bench.quiet(1)
            await request_after(bench, slot, delay)
        gap = bench.requests[-1][0] - handoff
        assert gap == delay, f"slot {slot}: the request came {gap} cycles after the handoff, not {delay}"
        await bench.wait_records(done + 1)
    handoff_stand = [slot for slot, delay in zip(handoff_slots, handoff_delays)
                     if delay >= lead + acq.RESTART_NOTICE_DELAY]
    total = done_before + len(handoff_slots) + len(handoff_stand)
    await bench.wait_records(total)
    await bench.quiet(5000)
    bench.expect(to_int(dut.record_count) == total, f"{to_int(dut.record_count)} jobs ran, expected {total}")

    logs = bench.logs()
    records = bench.check(logs, bench.replay(logs), f"requests after restarts, read lead {lead}")
    handoffs = [(restart["slot"], restart["cycle"]) for restart in logs["restart"]]
    bench.expect([slot for slot, _ in handoffs] == handoff_slots,
                 f"handoffs to {handoffs}, expected one to each of {handoff_slots}")
    order = kinds(records)
    wanted = [("R", slot) for slot in start_stand] + [("S", 1)] * len(handoff_slots) + \
        [("R", slot) for slot in handoff_stand]
    bench.expect(order == wanted, f"jobs ran in the order {order}, expected {wanted}")
    bench.verdict()

"""Driver, protocol checks and scoreboard of the loop bench, and channels closed around it."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge

from bk_model import loop as lm
from structs import Package
from tbutil import start_from_random_state

CLOCK_NS = 2
# Cycles after rst_n rises that the unit stays in reset (its registered reset stage)
RESET_STAGE_CYCLES = 1
SLOTS = 112
INDEX_MASK = (1 << 48) - 1

PACKAGE = Package()
DUMP = PACKAGE["bk_dump_t"]
OUT = PACKAGE["bk_loop_out_t"]


def dump_fields(slot, role=lm.ROLE_MASTER, generation=0, index=0, **values):
    """A complete bk_dump_t as a dict, zero where not given."""
    fields = {name: 0 for name in DUMP.offsets}
    fields.update(slot=slot, role=role, generation=generation, index=index & INDEX_MASK,
                  periods=1, samples=20460)
    unknown = set(values) - set(fields)
    if unknown:
        raise KeyError(f"bk_dump_t has no field {sorted(unknown)}")
    fields.update(values)
    return fields


@dataclass
class Job:
    dump: dict
    mode: int = lm.LOOP_TRACK
    rel_mode: int = lm.LOOP_TRACK
    pull_in_set: int = 0
    track_set: int = 1
    accept: bool = True
    not_before: int = 0
    expected: dict | None = None
    result: dict | None = None
    offered_at: int | None = None
    accepted_at: int | None = None
    taken_at: int | None = None
    lost: bool = False
    done: Event = field(default_factory=Event)

    @property
    def slot(self):
        return self.dump["slot"]


class ProtocolError(AssertionError):
    pass


class LoopBench:
    """Offers jobs, takes results and sends write-backs, one decision per clock cycle.

    Every decision is made at the falling edge, so inputs are stable for the next rising edge.
    The job and result handshakes are checked cycle by cycle against the timing rules, and every
    result is compared field by field with the bit-exact model, which sees each job when it is
    accepted and each write-back when it is sent.
    """

    def __init__(self, dut, seed=1, backpressure=0.0, writeback_delay=(0, 3)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = lm.LoopModel(SLOTS)
        self.coef = [[0] * lm.COEF_WORDS for _ in range(lm.NUM_SETS)]
        self.backpressure = backpressure
        self.writeback_delay = writeback_delay
        self.jobs = deque()
        self.held = deque()
        self.writebacks = []
        self.busy = set()
        self.cycle = 0
        self.total_cycles = 0
        self.reset_left = 5
        self.reset_request = None
        self.reset_writeback = None
        self.released_at = []
        self.presented = None
        self.mismatches = []
        self.accepted = []
        self.taken = []
        self.lost = []
        self.ready_ambiguous = 0
        self.first_cycle_faults = []

    # Start-up and reset

    async def start(self):
        dut = self.dut
        await start_from_random_state(dut, ["clk"], ["rst_n"])
        dut.job_valid.value = 0
        dut.out_ready.value = 0
        dut.wb_valid.value = 0
        dut.wb_slot.value = 0
        dut.wb_accept.value = 0
        dut.job_dump.value = 0
        dut.job_mode.value = 0
        dut.job_rel_mode.value = 0
        dut.job_pull_in_set.value = 0
        dut.job_track_set.value = 0
        self.load_coefficients()
        width = len(dut.out)
        if width != OUT.width:
            raise ProtocolError(f"out is {width} bits but bk_loop_out_t is {OUT.width}")
        if len(dut.job_dump) != DUMP.width:
            raise ProtocolError(
                f"job_dump is {len(dut.job_dump)} bits but bk_dump_t is {DUMP.width}")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self._engine())
        while not self.released_at:
            await RisingEdge(dut.clk)

    def load_coefficients(self):
        word = 0
        for number, words in enumerate(self.coef):
            for index, value in enumerate(words):
                word |= (value & 0xFFFFFFFF) << (32 * (number * lm.COEF_WORDS + index))
        self.dut.coef_sets.value = word

    def set_coefficients(self, number, words):
        self.coef[number] = list(words) + [0] * (lm.COEF_WORDS - len(words))
        self.load_coefficients()

    def reset(self, cycles=6, writeback=None):
        """Assert reset at the next falling edge, mid-cycle, for the given number of cycles."""
        self.reset_request = cycles
        self.reset_writeback = writeback

    async def _release(self):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    # Jobs

    def submit(self, job):
        self.jobs.append(job)
        return job

    async def run(self, job):
        """Result of one job, after its write-back has been sent."""
        self.submit(job)
        await job.done.wait()
        if job.lost:
            raise ProtocolError(f"job of slot {job.slot} was lost to a reset")
        return job.result

    async def drain(self):
        while self.jobs or self.held or self.writebacks or self.busy:
            await RisingEdge(self.dut.clk)

    def finish(self):
        if self.mismatches:
            lines = "\n".join(self.mismatches[:10])
            raise AssertionError(f"{len(self.mismatches)} results differ from the model:\n{lines}")

    # One cycle

    def _bit(self, handle, name):
        value = handle.value
        if not value.is_resolvable:
            raise ProtocolError(f"{name} is {value} in cycle {self.cycle}")
        return int(value)

    async def _engine(self):
        dut = self.dut
        in_reset = True
        stage_left = RESET_STAGE_CYCLES
        while True:
            await FallingEdge(dut.clk)
            self.total_cycles += 1
            if self.reset_request is not None:
                dut.rst_n.value = 0
                self.reset_left = self.reset_request
                self.reset_request = None
                self._lose_in_flight()
                in_reset = True
                stage_left = RESET_STAGE_CYCLES
                continue
            if in_reset:
                self._reset_cycle()
                if self.reset_left is not None:
                    self.reset_left -= 1
                    if self.reset_left <= 0:
                        self.reset_left = None
                        cocotb.start_soon(self._release())
                if int(dut.rst_n.value) and stage_left:
                    # The unit leaves reset one cycle after rst_n, behind its registered reset stage
                    stage_left -= 1
                    self._reset_cycle(held=True)
                    continue
                if int(dut.rst_n.value):
                    in_reset = False
                    self.cycle = 0
                    self.model.reset()
                    self.released_at.append(self.total_cycles)
                else:
                    continue
            self._cycle()
            self.cycle += 1

    def _lose_in_flight(self):
        for job in list(self.held):
            job.lost = True
            self.lost.append(job)
            job.done.set()
        for _, job in self.writebacks:
            job.lost = True
            self.lost.append(job)
            job.done.set()
        self.held.clear()
        self.writebacks.clear()
        self.busy.clear()
        self.presented = None

    def _reset_cycle(self, held=False):
        dut = self.dut
        if int(dut.rst_n.value) and not held:
            return
        for name in ("job_ready", "out_valid"):
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value):
                raise ProtocolError(f"{name} is {value} while the unit is in reset")
        # Offer a job and a write-back in reset, neither of which may be taken
        if self.jobs:
            self._drive_job(self.jobs[0])
        else:
            dut.job_valid.value = 0
        dut.out_ready.value = 1
        if self.reset_writeback is not None:
            slot, accept = self.reset_writeback
            dut.wb_valid.value = 1
            dut.wb_slot.value = slot
            dut.wb_accept.value = accept
        else:
            dut.wb_valid.value = 0

    def _drive_job(self, job):
        dut = self.dut
        dut.job_valid.value = 1
        dut.job_dump.value = DUMP.pack(**job.dump)
        dut.job_mode.value = job.mode
        dut.job_rel_mode.value = job.rel_mode
        dut.job_pull_in_set.value = job.pull_in_set
        dut.job_track_set.value = job.track_set

    def _idle_job(self):
        dut = self.dut
        dut.job_valid.value = 0
        dut.job_dump.value = self.rng.getrandbits(DUMP.width)
        dut.job_mode.value = self.rng.getrandbits(2)
        dut.job_rel_mode.value = self.rng.getrandbits(2)

    def _cycle(self):
        dut = self.dut
        cycle = self.cycle
        ready = self._bit(dut.job_ready, "job_ready")
        valid = self._bit(dut.out_valid, "out_valid")

        # Result port
        due = bool(self.held) and cycle >= self.held[0].accepted_at + lm.LATENCY
        if valid != due:
            oldest = self.held[0].accepted_at if self.held else None
            raise ProtocolError(
                f"out_valid is {valid} in cycle {cycle}, expected {int(due)} "
                f"(oldest held job accepted in cycle {oldest})")
        out_ready = int(self.rng.random() >= self.backpressure)
        take = valid and out_ready
        if valid:
            word = dut.out.value
            if not word.is_resolvable:
                raise ProtocolError(f"out holds unknown bits in cycle {cycle}")
            word = int(word)
            if self.presented is not None and word != self.presented:
                raise ProtocolError(f"out changed while it waited for out_ready, cycle {cycle}")
            self.presented = None if take else word
        dut.out_ready.value = out_ready

        # Job port: ready only in phase 0 with room, either way if a full unit frees a place now
        room = len(self.held) < lm.MAX_HELD
        if cycle % lm.INTERVAL == 0 and len(self.held) == lm.MAX_HELD and take:
            self.ready_ambiguous += 1
        else:
            # The first acceptance after a release is in cycle 16, on the phase grid
            expected = int(cycle % lm.INTERVAL == 0 and cycle >= lm.INTERVAL and room)
            if ready != expected:
                message = (f"job_ready is {ready} in cycle {cycle} (phase {cycle % lm.INTERVAL}, "
                           f"{len(self.held)} held), expected {expected}")
                # The first window after a release is judged by loop_reset alone, so that one
                # fault there does not stop every other test at its start
                if cycle >= lm.INTERVAL:
                    raise ProtocolError(message)
                self.first_cycle_faults.append(f"release {len(self.released_at)}: {message}")

        # Take the result
        if take:
            job = self.held.popleft()
            job.result = OUT.unpack(word)
            job.taken_at = cycle
            self.taken.append(cycle)
            self._compare(job)
            low, high = self.writeback_delay
            self.writebacks.append((cycle + self.rng.randint(low, high), job))

        # Write-back, at most one a cycle
        sent = None
        for position, (when, job) in enumerate(self.writebacks):
            if when <= cycle:
                sent = self.writebacks.pop(position)[1]
                break
        if sent is not None:
            dut.wb_valid.value = 1
            dut.wb_slot.value = sent.slot
            dut.wb_accept.value = int(sent.accept)
        else:
            dut.wb_valid.value = 0
            dut.wb_slot.value = self.rng.getrandbits(7)
            dut.wb_accept.value = self.rng.getrandbits(1)

        # Offer the next job once its slot's write-back has gone
        offer = None
        if self.jobs:
            head = self.jobs[0]
            if (head.slot not in self.busy and cycle >= head.not_before
                    and (sent is None or sent.slot != head.slot)):
                offer = head
        if offer is not None:
            self._drive_job(offer)
            if offer.offered_at is None:
                offer.offered_at = cycle
            if ready:
                self.jobs.popleft()
                offer.accepted_at = cycle
                self.accepted.append(cycle)
                offer.expected = self.model.job(
                    offer.dump, offer.mode, offer.rel_mode, offer.pull_in_set, offer.track_set,
                    self.coef)
                self.held.append(offer)
                self.busy.add(offer.slot)
        else:
            self._idle_job()

        if sent is not None:
            self.model.writeback(sent.slot, sent.accept)
            self.busy.discard(sent.slot)
            sent.done.set()

    def _compare(self, job):
        differences = []
        for name in OUT.offsets:
            if name not in job.expected:
                differences.append(f"{name} not modelled")
            elif job.result[name] != job.expected[name]:
                differences.append(f"{name} {job.result[name]} expected {job.expected[name]}")
        if differences:
            self.mismatches.append(
                f"slot {job.slot} accepted in cycle {job.accepted_at} (mode {job.mode}, "
                f"rel {job.rel_mode}): " + ", ".join(differences))
            if len(self.mismatches) >= 20:
                self.finish()


class Channel:
    """A single or a pair whose NCOs are closed through bk_loop and the correlator outputs."""

    def __init__(self, bench, slot, correlator, pair=True, pull_in_set=0, track_set=1,
                 generation=0):
        self.bench = bench
        self.slot = slot
        self.correlator = correlator
        self.pair = pair
        self.pull_in_set = pull_in_set
        self.track_set = track_set
        self.generation = generation

    def job(self, dump, mode, rel_mode, accept=True):
        fields = dump.fields()
        if not self.pair:
            fields["slave_i"] = fields["slave_q"] = 0
        return Job(
            dump_fields(
                self.slot,
                role=lm.ROLE_MASTER if self.pair else lm.ROLE_SINGLE,
                generation=self.generation,
                index=dump.index,
                periods=self.correlator.periods,
                samples=dump.samples,
                carr_freq=dump.carr_freq,
                code_rate=dump.code_rate,
                rel_freq=dump.rel_freq if self.pair else 0,
                **fields,
            ),
            mode=mode,
            rel_mode=rel_mode if self.pair else lm.LOOP_COAST,
            pull_in_set=self.pull_in_set,
            track_set=self.track_set,
            accept=accept,
        )

    async def step(self, mode, rel_mode, accept=True):
        """One dump through the loop; an accepted result becomes the NCOs' next update."""
        dump = self.correlator.next_dump()
        result = await self.bench.run(self.job(dump, mode, rel_mode, accept))
        if accept:
            self.correlator.update(
                carr_freq=result["carr_freq"],
                code_rate=result["code_rate"],
                rel_freq=result["rel_freq"] if self.pair else None,
                rel_phase_step=result["rel_phase_step"] if self.pair else 0,
            )
        return dump, result

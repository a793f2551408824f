"""Transaction-level model of the dump chain and the records, composed from the unit models."""

from dataclasses import dataclass, field, replace

from . import integ, lane, loop
from .records import band_entries, epoch_records

INDEX_MASK = (1 << 48) - 1
UPDATE_DELAY = 256
RECORD_DELAY = 256

# Cycles from a dump entering its lane FIFO to its update reaching bk_corr when nothing waits.
# Only the generation checks of the tail and the update writer look at it.
CHAIN_CYCLES = 200
# The tail reads the slot's generation this many cycles before the update writer does
TAIL_LOOKUP_LEAD = 5


def dump_fields(dump):
    return {name: getattr(dump, name) for name in lane.Dump.FIELDS}


def config_fields(config):
    return config.as_dict()


@dataclass
class Job:
    """One chain job as the model ran it."""

    dump: dict
    mode: int
    rel_mode: int
    loop_out: dict
    accepted: bool
    update: dict | None
    written: bool
    events: list
    master: object
    slave: object
    writer_cycle: int


@dataclass
class Epoch:
    index: int
    snapshots: list = field(default_factory=list)
    records: list = field(default_factory=list)
    verdict: int = 0
    built: bool = False


class ChainModel:
    """bk_corr, bk_loop, bk_lock and bk_integ with the update writer and the record builder."""

    def __init__(self, slots_per_lane=4, frame_cycles=16, lanes=lane.LANES, chain_cycles=CHAIN_CYCLES):
        self.slots_per_lane = slots_per_lane
        self.frame_cycles = frame_cycles
        self.lanes = lanes
        self.slots = lanes * slots_per_lane
        self.chain_cycles = chain_cycles
        self.corr = lane.Correlator(slots_per_lane, frame_cycles, lanes)
        self.loop = loop.LoopModel(self.slots)
        self.integ = integ.IntegModel(self.slots, lanes)
        self.coef_sets = [[0] * loop.COEF_WORDS for _ in range(loop.NUM_SETS)]
        self.commits = []
        self.jobs = []
        self.updates = []
        self.reacq = []
        self.events = []
        self.epochs = {}
        self.epoch_plan = None
        self.records = []
        self.dumps_done = 0
        self.reports_done = 0
        self.last_index = None

    # Tables, as software writes them

    def set_tap(self, entry, length, taps1, taps2, reset_count=0):
        self.corr.tap_table[entry] = lane.TapEntry(length, taps1, taps2, reset_count)

    def set_sec(self, entry, length, chips):
        self.corr.sec_table[entry] = lane.SecEntry(length, chips)
        self.integ.set_sec_entry(entry, length, chips)

    def write_code(self, lane_number, word, data):
        self.corr.code_ram[lane_number].write(word, data)

    def set_coef(self, number, words):
        self.coef_sets[number] = list(words) + [0] * (loop.COEF_WORDS - len(words))

    def set_thresholds(self, words):
        self.integ.set_thresholds(words)

    # Inputs with the cycle in which bk_corr took them

    def commit(self, cycle, slot, pair, start, apply_index, first, second=None):
        second = second if second is not None else lane.SlotConfig()
        self.corr.commit(cycle, slot, pair, start, apply_index, replace(first), replace(second))
        self.commits.append((cycle, {"slot": slot, "pair": int(bool(pair)), "start": int(bool(start)),
                                     "apply_index": apply_index & INDEX_MASK,
                                     "first": config_fields(first), "second": config_fields(second)}))

    def restart(self, cycle, slot, apply_index, carr_freq, code_rate):
        self.corr.restart(cycle, slot, apply_index, carr_freq, code_rate)

    def plan_epochs(self, first, period, last=None):
        """Epochs at first + k * period, up to and including last when it is given."""
        self.epoch_plan = (first & INDEX_MASK, period, last)

    def _is_epoch(self, index):
        if self.epoch_plan is None:
            return False
        first, period, last = self.epoch_plan
        offset = (index - first) & INDEX_MASK
        if offset >= 1 << 47 or offset % period:
            return False
        return last is None or (last - index) & INDEX_MASK < 1 << 47

    # Frames

    def frame(self, index, start_cycle, streams, blank=False):
        """One frame of all four streams; streams holds (I, Q) per stream."""
        index &= INDEX_MASK
        epoch = self._is_epoch(index)
        frame = lane.Frame(index, start_cycle, tuple(streams), int(bool(blank)), 0,
                           epoch_arm=int(epoch), epoch_index=index if epoch else 0)
        snapshots_before = len(self.corr.snapshots)
        self.corr.frame(frame)
        self._run_jobs()

        if epoch:
            self.integ.epoch_taken(index)
            self.epochs[index] = Epoch(index, list(self.corr.snapshots[snapshots_before:]))
        built = (index - RECORD_DELAY) & INDEX_MASK
        if built in self.epochs and not self.epochs[built].built:
            self._build(self.epochs[built])
        self.last_index = index

    def _run_jobs(self):
        # Each job runs to the end as soon as its dump is made. The chain is in order and a slot's
        # jobs are at least 512 samples apart, so this gives the tables of the pipelined chain.
        fresh = self.corr.dumps[self.dumps_done:]
        self.dumps_done = len(self.corr.dumps)
        for dump in sorted(fresh, key=lambda item: (item.push_cycle, item.lane)):
            self._config_copies(dump.push_cycle)
            self.job(dump)

    def _config_copies(self, cycle):
        # The chain copies a commit's fields in the cycle bk_corr takes it
        while self.commits and self.commits[0][0] < cycle:
            _, commit = self.commits.pop(0)
            self.integ.commit(commit)
        # bk_corr's channel-state parity reports set the slot's parity flag for its next job
        reports = self.corr.state_errors
        while self.reports_done < len(reports) and reports[self.reports_done].cycle < cycle:
            self.integ.state_error(reports[self.reports_done].slot)
            self.reports_done += 1

    def job(self, dump):
        fields_ = dump_fields(dump)
        head = self.integ.head(fields_)
        loop_out = self.loop.job(fields_, head.mode, head.rel_mode, head.pull_in_set, head.track_set,
                                 self.coef_sets)
        writer_cycle = dump.push_cycle + self.chain_cycles
        tail_generation = self.generation(fields_["slot"], writer_cycle - TAIL_LOOKUP_LEAD)
        outcome = self.integ.finish(head, loop_out, tail_generation)
        self.loop.writeback(fields_["slot"], outcome.accepted)

        written = False
        if outcome.update is not None:
            generation = self.generation(fields_["slot"], writer_cycle)
            update = self.integ.writer(outcome.update, generation)
            if update is not None:
                values = {name: value for name, value in update.items() if name != "seq"}
                written = self.corr.update(writer_cycle, lane.Update(**values))
                if written:
                    self.updates.append((writer_cycle, dict(update)))
        if outcome.reacq is not None:
            self.reacq.append(outcome.reacq)
        self.events += outcome.events
        self.jobs.append(Job(fields_, head.mode, head.rel_mode, loop_out, outcome.accepted,
                             outcome.update, written, outcome.events, outcome.master, outcome.slave,
                             writer_cycle))

    # Records

    def _build(self, epoch):
        # A marked slave is left out of the band stream, so its pair counts as not seen
        for slot, phase in band_entries(epoch.snapshots):
            self.integ.band_phase(slot, phase)
        epoch.verdict = self.integ.band_end()
        records = epoch_records(epoch.index, epoch.snapshots, self.integ.meas_status, epoch.verdict)
        epoch.records += records
        self.records += records
        epoch.built = True

    # Views for the tests

    def generation(self, slot, cycle):
        """The slot's current generation as a read in `cycle` sees it."""
        return self.corr.generation_at(slot, cycle)

    def dumps_of(self, slot):
        return [job.dump for job in self.jobs if job.dump["slot"] == slot]

    def jobs_of(self, slot):
        return [job for job in self.jobs if job.dump["slot"] == slot]

    def state_changes(self, slot):
        """(dump index, old state, new state) of the slot from the tail's STATE events."""
        changes = []
        for item in self.events:
            if item["kind"] == integ.EV_STATE and item["slot"] == slot:
                detail = item["detail"]
                changes.append((item["index"], (detail >> 4) & 7, detail & 7, (detail >> 8) & 0xF))
        return changes

"""Statistical runs for the slip and blockage targets."""

import random
from dataclasses import dataclass, field

from bk_model import integ as im
from bk_model import loop as lm
from bk_model import slips

PERIOD = 20460
EPOCH_LAG = 10000
MAX_START = 8000
INDEX_MASK = (1 << 48) - 1

# Loop sets: 0 and 1 pull-in and tracking for L1, 2 and 3 for L5
L1_PULL_IN, L1_TRACK, L5_PULL_IN, L5_TRACK = range(4)


def coefficient_sets():
    sets = [[0] * lm.COEF_WORDS for _ in range(lm.NUM_SETS)]
    for number, band in enumerate(("L1", "L5")):
        carrier, chip_rate, _ = slips.BANDS[band]
        words = lm.coefficient_set(lm.LoopDesign(chip_rate=chip_rate, carrier=carrier))
        sets[2 * number] = words
        sets[2 * number + 1] = lm.tracking_twin(words)
    return sets


# Every run loads the documented default threshold words
THRESHOLDS = im.DEFAULT_THRESHOLDS


def config(role, band, pull_in_set=0, track_set=0, periods=1):
    return {"role": role, "antenna": 0, "band": band, "code_src": 0, "code_index": 0,
            "code_length": 0, "lfsr1_init": 0, "lfsr2_init": 0, "boc": 0, "sec_enable": 0,
            "sec_index": 0, "periods": periods, "spacing": 8, "pull_in_set": pull_in_set,
            "track_set": track_set, "carr_freq": 0, "code_rate": 0, "rel_freq": 0}


def pair_commit(slot, band, pull_in_set, track_set):
    return {"slot": slot, "pair": 1, "start": 1, "apply_index": 0,
            "first": config(im.ROLE_MASTER, band, pull_in_set, track_set),
            "second": config(im.ROLE_SLAVE, band)}


@dataclass
class Pair:
    slot: int
    band: int
    channel: slips.PairChannel
    partner: "Pair | None" = None
    master_state: int = im.CH_OFF
    slave_state: int = im.SL_WAIT_MASTER
    valid_since: int | None = None
    first_valid: int | None = None
    clean_dumps: int = 0
    slips: list = field(default_factory=list)
    dump_index: int = 0

    @property
    def slave(self):
        return self.slot + 1

    @property
    def valid(self):
        return self.master_state == im.CH_TRACK and self.slave_state == im.SL_TRACK


@dataclass
class Fault:
    pair: Pair
    kind: str
    cycles: int
    round: int
    offset_before: int
    slip_round: int | None = None
    offset_after: int | None = None
    flagged_round: int | None = None
    rate: float = 0.0


class Run:
    """Satellites, rounds and bookkeeping of one statistical run.

    In each round every pair dumps once and the jobs go through the chain, and then an epoch is
    taken between that round's dumps and the next, with the between-band check on the relative
    phases after the epoch sample. What is measured comes from the backend's events and verdicts
    only, so a run works the same on the model alone and on the testbench.
    """

    def __init__(self, backend, satellites, cn0, seed, thresholds, yaw_rate=30.0):
        self.backend = backend
        self.rng = random.Random(seed)
        self.thresholds = thresholds
        self.round = 0
        self.pairs = []
        self.faults = []
        self.log = []
        for number in range(satellites):
            start = self.rng.randrange(0, MAX_START)
            geometry = {"heading": self.rng.uniform(0, 360), "azimuth": self.rng.uniform(0, 360),
                        "elevation": self.rng.uniform(15, 70), "yaw_rate": yaw_rate}
            sat_seed = seed * 1000 + number
            pair_l5 = Pair(slot=4 * number, band=0,
                           channel=slips.satellite("L5", cn0, sat_seed, start=start, **geometry))
            pair_l1 = Pair(slot=4 * number + 2, band=1,
                           channel=slips.satellite("L1", cn0, sat_seed + 500, start=start,
                                                   **geometry))
            pair_l5.partner, pair_l1.partner = pair_l1, pair_l5
            self.pairs += [pair_l5, pair_l1]
        self.by_slave = {pair.slave: pair for pair in self.pairs}
        self.by_master = {pair.slot: pair for pair in self.pairs}

    async def setup(self):
        backend = self.backend
        await backend.configure(self.thresholds.words(), coefficient_sets(),
                                slips.band_ratio_word(slips.L5_HZ, slips.L1_HZ))
        partners = {}
        for pair in self.pairs:
            if pair.band == 0:
                partners[pair.slot >> 1] = pair.partner.slot >> 1
        await backend.partners(partners)
        for pair in self.pairs:
            sets = (L5_PULL_IN, L5_TRACK) if pair.band == 0 else (L1_PULL_IN, L1_TRACK)
            await backend.commit(pair_commit(pair.slot, pair.band, *sets))

    # One round

    async def step(self, before_dump=None):
        dumps = []
        for pair in self.pairs:
            if before_dump is not None:
                before_dump(pair)
            dump = pair.channel.next_dump()
            dump.update(slot=pair.slot, role=im.ROLE_MASTER, generation=1, degraded=0,
                        sec_count=0, sec_sync=0, full_periods=0)
            pair.dump_index = dump["index"]
            dumps.append(dump)
        results = await self.backend.round(dumps)
        for dump, result in zip(dumps, results):
            self._apply_update(self.by_master[dump["slot"]], result)
        events = await self.backend.take_events()
        self._follow(events)

        epoch = (self.round + 1) * PERIOD + EPOCH_LAG
        phases = []
        for pair in sorted(self.pairs, key=lambda p: p.slave):
            phases.append((pair.slave, self._phase_after(pair.channel, epoch)))
        verdict = await self.backend.epoch(epoch, phases)
        for pair in self.pairs:
            if verdict >> pair.slave & 1:
                pair.slips.append((self.round, "verdict", im.CAUSE_BETWEEN_BAND))
        events = await self.backend.take_events()
        self._follow(events)
        self.round += 1

    def _apply_update(self, pair, update):
        if update is not None:
            pair.channel.update(update)

    @staticmethod
    def _phase_after(channel, epoch):
        """Relative NCO phase at sample epoch + 1, the value bk_meas streams."""
        rel = channel.rel_phase
        freq = channel.rel_freq
        k = channel.index
        target = epoch + 1
        pending = channel.pending
        if pending is not None and pending["apply_index"] < target:
            apply = pending["apply_index"]
            rel += freq * (apply - k) + pending["rel_freq"] * (target - apply) \
                + pending["rel_phase_step"]
        else:
            rel += freq * (target - k)
        return rel & INDEX_MASK

    def _follow(self, events):
        for ev in events:
            slot = ev["slot"]
            if ev["kind"] == im.EV_STATE:
                new = ev["detail"] & 0x7
                if slot in self.by_master:
                    self.by_master[slot].master_state = new
                elif slot in self.by_slave:
                    self.by_slave[slot].slave_state = new
            elif ev["kind"] == im.EV_SLIP and slot in self.by_slave:
                self.by_slave[slot].slips.append((self.round, "event", ev["detail"] & 3))
            self.log.append((self.round, ev))
        for pair in self.pairs:
            if pair.valid:
                if pair.first_valid is None:
                    pair.first_valid = self.round
                if pair.valid_since is None:
                    pair.valid_since = self.round
            else:
                pair.valid_since = None


# Runs


async def clean_run(backend, satellites, rounds, seed, cn0=40.0, settle=30):
    """Flags on clean dumps at the given C/N0.

    A dump is clean and counted when its slave had been valid for `settle` rounds before it.
    After a flag the slave counts again only once it has settled anew, so a re-seed that follows
    a flag is part of that flag.

    Each flag is judged against the truth: it is false when the rounded offset of the relative
    NCO against the truth is the same before the flag and after the slave is valid again.
    A change of that offset between two valid rounds with no flag in between is a missed slip.
    """
    run = Run(backend, satellites, cn0, seed, THRESHOLDS)
    await run.setup()
    history = {pair.slave: [] for pair in run.pairs}
    for _ in range(rounds):
        eligible = {pair.slave for pair in run.pairs
                    if pair.valid_since is not None and run.round - pair.valid_since >= settle}
        before = {pair.slave: len(pair.slips) for pair in run.pairs}
        await run.step()
        for pair in run.pairs:
            flags = pair.slips[before[pair.slave]:]
            if pair.slave in eligible:
                pair.clean_dumps += 1
            history[pair.slave].append({"round": run.round - 1, "eligible": pair.slave in eligible,
                                        "valid": pair.valid, "offset": pair.channel.offset(),
                                        "flags": flags})
    false_flags, true_flags, missed, open_flags = [], [], [], []
    for slave, rows in history.items():
        for number, row in enumerate(rows):
            if not row["eligible"]:
                continue
            for flag in row["flags"]:
                last = [r for r in rows[:number] if r["valid"]]
                later = [r for r in rows[number + 1:] if r["valid"]]
                if not last or not later:
                    open_flags.append((slave, row["round"], flag))
                    continue
                change = round(later[0]["offset"]) - round(last[-1]["offset"])
                (true_flags if change else false_flags).append((slave, row["round"], flag, change))
        previous = None
        flagged_since = False
        for row in rows:
            flagged_since = flagged_since or bool(row["flags"])
            if row["valid"] and row["eligible"]:
                if previous is not None and round(row["offset"]) != round(previous["offset"]) \
                        and not flagged_since:
                    missed.append((slave, row["round"]))
                previous, flagged_since = row, False
    dumps = sum(pair.clean_dumps for pair in run.pairs)
    never = [pair.slave for pair in run.pairs if pair.first_valid is None]
    return {"clean_dumps": dumps, "false_flags": false_flags, "true_flags": true_flags,
            "missed": missed, "open_flags": open_flags, "never_valid": never, "run": run}


async def slip_run(backend, satellites, rounds, seed, cn0=40.0, spacing=60, settle=40):
    """Injected slips and the epochs at which they were flagged.

    A fault goes on one band of a satellite whose two slaves have been valid for `settle`
    rounds. A jump moves the slave's relative phase register by whole cycles (a receiver-side
    fault). A ramp adds a relative frequency excursion of 0.12 to 0.45 cycle per dump to the
    secondary antenna's signal until it has moved by whole cycles, which the 10 Hz relative loop
    cannot follow. The slip's round is the first whose dump ends with the relative NCO half a
    cycle or more away from where it stood against the truth. A fault is closed once both slaves
    have been valid again for 5 rounds, and its slip is the change of the rounded offset.
    """
    run = Run(backend, satellites, cn0, seed, THRESHOLDS)
    await run.setup()
    rng = run.rng
    faults = []
    open_faults = []
    next_fault = {pair.slot: 0 for pair in run.pairs if pair.band == 0}

    def valid_for(pair, needed):
        return pair.valid_since is not None and run.round - pair.valid_since >= needed

    for _ in range(rounds):
        starting = []
        for pair0 in [p for p in run.pairs if p.band == 0]:
            pair1 = pair0.partner
            busy = any(f.pair in (pair0, pair1) for f in open_faults)
            if busy or run.round < next_fault[pair0.slot]:
                continue
            if not (valid_for(pair0, settle) and valid_for(pair1, settle)):
                continue
            target = pair0 if rng.random() < 0.5 else pair1
            kind = "jump" if rng.random() < 0.5 else "ramp"
            cycles = rng.choice((1, 2, 3)) * rng.choice((-1, 1))
            fault = Fault(pair=target, kind=kind, cycles=cycles, round=run.round,
                          offset_before=round(target.channel.offset()))
            if kind == "ramp":
                per_dump = rng.uniform(0.12, 0.45)
                length = int(abs(cycles) / per_dump * PERIOD)
                fault.rate = per_dump
                start = target.channel.index + rng.randrange(0, PERIOD)
                target.channel.ramps.append(slips.Ramp(start, length, float(cycles)))
            starting.append(fault)
            next_fault[pair0.slot] = run.round + spacing

        def inject(pair):
            for fault in starting:
                if fault.pair is pair and fault.kind == "jump":
                    pair.channel.jump(fault.cycles)

        open_faults += starting
        faults += starting
        await run.step(before_dump=inject)

        r = run.round - 1
        for fault in list(open_faults):
            pair = fault.pair
            offset = pair.channel.offset()
            if fault.slip_round is None and abs(offset - fault.offset_before) >= 0.5:
                fault.slip_round = r
            if fault.flagged_round is None:
                for when, _, _ in pair.slips:
                    if when >= fault.round:
                        fault.flagged_round = when
                        break
            if fault.slip_round is not None and valid_for(pair, 5) and valid_for(pair.partner, 5):
                fault.offset_after = round(offset)
                open_faults.remove(fault)
    return {"run": run, "faults": faults}


def slip_figures(result):
    """Counted slips (one cycle or more, closed) and those flagged within two epochs."""
    counted = [f for f in result["faults"]
               if f.offset_after is not None and abs(f.offset_after - f.offset_before) >= 1]
    detected = [f for f in counted
                if f.flagged_round is not None and f.flagged_round <= f.slip_round + 1]
    unresolved = [f for f in result["faults"] if f.offset_after is None]
    no_slip = [f for f in result["faults"]
               if f.offset_after is not None and f.offset_after == f.offset_before]
    return counted, detected, unresolved, no_slip


async def blockage_run(backend, satellites, rounds, seed, cn0=45.0, block_ms=50, first=50,
                       stagger=2):
    """A blockage of the secondary antenna on every satellite, staggered in time."""
    run = Run(backend, satellites, cn0, seed, THRESHOLDS)
    await run.setup()
    trials = []
    for number, pair0 in enumerate([p for p in run.pairs if p.band == 0]):
        begin_round = first + stagger * number
        trials.append({"pairs": (pair0, pair0.partner), "begin": begin_round,
                       "end": begin_round + block_ms, "blocked": None})

    per_slave = {}
    for _ in range(rounds):
        r = run.round
        for trial in trials:
            if r == trial["begin"]:
                for pair in trial["pairs"]:
                    # From the first sample of this round's integration for 50 ms
                    low = pair.channel.index
                    pair.channel.blockages.append((low, low + block_ms * PERIOD))
                    per_slave[pair.slave] = {"begin": r, "end": r + block_ms,
                                             "valid_before": pair.valid,
                                             "invalid_at": None, "relock_at": None}
        await run.step()
        for slave, info in per_slave.items():
            pair = run.by_slave[slave]
            if info["invalid_at"] is None and r >= info["begin"] and not pair.valid:
                info["invalid_at"] = r
            if r >= info["end"] and info["relock_at"] is None and pair.valid:
                info["relock_at"] = r
    return {"run": run, "trials": per_slave}

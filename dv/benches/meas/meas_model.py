"""Port structs, epoch timing and slot plans of the measurement bench; records come from bk_model."""

from bk_model.lane import Snapshot
from bk_model.records import band_entries, epoch_records

INDEX_BITS = 48
INDEX_MASK = (1 << INDEX_BITS) - 1
ROLE_OFF, ROLE_SINGLE, ROLE_MASTER, ROLE_SLAVE = range(4)
EV_EPOCH_SKIP = 12
BUILD_DELAY = 256

# Packed fields, most significant first, as in bk_pkg
SNAPSHOT_FIELDS = [
    ("slot", 7),
    ("role", 2),
    ("restarted", 1),
    ("chip", 14),
    ("chip_frac", 32),
    ("carr_phase", 64),
    ("carr_freq", 32),
    ("code_rate", 32),
    ("rel_phase", 48),
]
STATUS_FIELDS = [
    ("state", 3),
    ("generation", 4),
    ("valid", 1),
    ("phase_lock", 1),
    ("bit_sync", 1),
    ("sec_sync", 1),
    ("slip", 1),
    ("cn0", 16),
    ("slip_count", 32),
    ("locked", 1),
    ("lock_start", 48),
]
EVENT_FIELDS = [("kind", 4), ("slot", 7), ("detail", 24), ("index", 48)]


def width(fields):
    return sum(bits for _, bits in fields)


def pack(fields, values):
    word = 0
    for name, bits in fields:
        word = (word << bits) | (values.get(name, 0) & ((1 << bits) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, bits in reversed(fields):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def epoch_ahead(epoch, index):
    """An epoch counts as ahead when it is at least two samples past the index."""
    distance = (epoch - index) & INDEX_MASK
    return 2 <= distance < (1 << (INDEX_BITS - 1))


def first_epoch(next_value, period, index):
    epoch = next_value
    while not epoch_ahead(epoch, index):
        epoch = (epoch + period) & INDEX_MASK
    return epoch


def as_snapshot(snap):
    """A bench snapshot in the model package's form."""
    return Snapshot(snap["slot"], snap["role"], snap["chip"], snap["chip_frac"], snap["carr_phase"],
                    snap["carr_freq"], snap["code_rate"], snap["rel_phase"], snap["restarted"])


def record_value(words):
    value = 0
    for number, word in enumerate(words):
        value |= word << (64 * number)
    return value


def expected_records(epoch, snapshots, statuses, verdict):
    """(slot, record port value) of one epoch, from the model package's record builder."""
    bits = sum(1 << slot for slot in verdict)
    records = epoch_records(epoch, [as_snapshot(snap) for snap in snapshots.values()],
                            lambda slot: statuses[slot], bits)
    return [(record.slot, record_value(record.words())) for record in records]


def expected_band_stream(snapshots):
    return band_entries([as_snapshot(snap) for snap in snapshots.values()])


class SlotPlan:
    """Roles of every slot and the random state a correlator would snapshot."""

    def __init__(self, slots, rng, roles=None):
        self.slots = slots
        self.rng = rng
        self.roles = roles or self.random_roles()
        # Fixed marks and status fields, for tests that aim at the record rules
        self.restarted = set()
        self.status_fixed = {}
        self.verdict_slots = None

    def random_roles(self):
        roles = {}
        slot = 0
        while slot < self.slots:
            pick = self.rng.random()
            if pick < 0.45 and slot % 2 == 0 and slot + 1 < self.slots:
                roles[slot], roles[slot + 1] = ROLE_MASTER, ROLE_SLAVE
                slot += 2
                continue
            roles[slot] = ROLE_SINGLE if pick < 0.75 else ROLE_OFF
            slot += 1
        return roles

    def snapshot_table(self):
        rng = self.rng
        table = {}
        for slot in range(self.slots):
            role = self.roles[slot]
            snap = {name: 0 for name, _ in SNAPSHOT_FIELDS}
            snap["slot"] = slot
            snap["role"] = role
            if role in (ROLE_SINGLE, ROLE_MASTER):
                snap["chip"] = rng.randrange(1023)
                snap["chip_frac"] = rng.getrandbits(32)
                snap["carr_phase"] = rng.getrandbits(64)
                snap["carr_freq"] = rng.getrandbits(32)
                snap["code_rate"] = rng.getrandbits(30)
            elif role == ROLE_SLAVE:
                master = table[slot - 1]
                relative = rng.randrange(-(1 << 47), 1 << 47)
                for name in ("chip", "chip_frac", "carr_freq", "code_rate"):
                    snap[name] = master[name]
                snap["rel_phase"] = relative & ((1 << 48) - 1)
                snap["carr_phase"] = (master["carr_phase"] + relative) & ((1 << 64) - 1)
            if role != ROLE_OFF:
                snap["restarted"] = int(slot in self.restarted)
            table[slot] = snap
        return table

    def status_table(self, epoch):
        rng = self.rng
        table = {}
        for slot in range(self.slots):
            locked = rng.random() < 0.7
            table[slot] = {
                "state": rng.randrange(5),
                "generation": rng.randrange(16),
                "valid": rng.randrange(2),
                "phase_lock": rng.randrange(2),
                "bit_sync": rng.randrange(2),
                "sec_sync": rng.randrange(2),
                "slip": int(rng.random() < 0.2),
                "cn0": rng.getrandbits(16),
                "slip_count": rng.getrandbits(32),
                "locked": int(locked),
                "lock_start": (epoch - rng.randrange(0, 1 << 20)) & INDEX_MASK if locked
                else rng.getrandbits(48),
            }
            table[slot].update(self.status_fixed.get(slot, {}))
        return table

    def verdict(self, chance=0.3):
        if self.verdict_slots is not None:
            return set(self.verdict_slots)
        return {slot for slot, role in self.roles.items()
                if role == ROLE_SLAVE and self.rng.random() < chance}

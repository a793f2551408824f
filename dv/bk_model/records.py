"""Ring records of the AXI4 master: measurement records, symbol packets, acquisition results, ring indices."""

from dataclasses import dataclass, field, fields

from .lane import ROLE_OFF, ROLE_SLAVE

RECORD_BYTES = 64
RECORD_WORDS = 8
INDEX_MASK = (1 << 48) - 1

RING_MEAS = 0
RING_NAV = 1
RING_ACQ = 2


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Layout:
    """Fields of a record as (name, word, low bit, width, signed)."""

    def __init__(self, *entries):
        self.entries = entries
        self.names = [entry[0] for entry in entries]

    def pack(self, values):
        unknown = set(values) - set(self.names)
        if unknown:
            raise KeyError(f"no field {sorted(unknown)}")
        words = [0] * RECORD_WORDS
        for name, word, low, width, _ in self.entries:
            value = int(values.get(name, 0))
            words[word] |= (value & ((1 << width) - 1)) << low
        return words

    def unpack(self, words):
        values = {}
        for name, word, low, width, is_signed in self.entries:
            raw = (words[word] >> low) & ((1 << width) - 1)
            values[name] = _signed(raw, width) if is_signed else raw
        return values

    def spare_bits(self, words):
        """Bits that no field covers and that must read 0, per word."""
        used = [0] * RECORD_WORDS
        for _, word, low, width, _ in self.entries:
            used[word] |= ((1 << width) - 1) << low
        return [words[n] & ~used[n] & (2**64 - 1) for n in range(RECORD_WORDS)]


MEAS_LAYOUT = Layout(
    ("index", 0, 0, 48, False),
    ("slot", 0, 48, 7, False),
    ("role", 0, 56, 2, False),
    ("chip_frac", 1, 0, 32, False),
    ("chip", 1, 32, 14, False),
    ("carr_phase", 2, 0, 64, False),
    ("carr_freq", 3, 0, 32, True),
    ("code_rate", 3, 32, 32, False),
    ("rel_phase", 4, 0, 64, True),
    ("cn0", 5, 0, 16, False),
    ("slip_count", 5, 32, 32, False),
    ("lock_time", 6, 0, 48, False),
    ("valid", 7, 0, 1, False),
    ("slip", 7, 1, 1, False),
    ("phase_lock", 7, 2, 1, False),
    ("bit_sync", 7, 3, 1, False),
    ("sec_sync", 7, 4, 1, False),
    ("state", 7, 8, 3, False),
    ("generation", 7, 12, 4, False),
)

NAV_LAYOUT = Layout(
    ("index", 0, 0, 48, False),
    ("slot", 0, 48, 7, False),
    ("count", 0, 56, 8, False),
    ("packet", 1, 0, 16, False),
    ("dumps_per_symbol", 1, 16, 8, False),
    ("bit_sync", 1, 24, 1, False),
    ("sec_sync", 1, 25, 1, False),
    *((f"symbol{j}", 2 + j // 8, 8 * (j % 8), 8, True) for j in range(48)),
)

ACQ_LAYOUT = Layout(
    ("capture_start", 0, 0, 48, False),
    ("stream", 0, 48, 2, False),
    ("reused", 0, 50, 1, False),
    ("recaptured", 0, 51, 1, False),
    ("reacq", 0, 52, 1, False),
    ("passed", 0, 53, 1, False),
    ("handoff", 0, 54, 1, False),
    ("cancelled", 0, 55, 1, False),
    ("target_slot", 0, 56, 7, False),
    ("target_valid", 0, 63, 1, False),
    ("finish_index", 1, 0, 48, False),
    ("bin_count", 1, 48, 7, False),
    ("winner_hyp", 2, 0, 16, False),
    ("winner_bin", 2, 16, 7, False),
    ("winner_power", 2, 32, 32, False),
    ("second_hyp", 3, 0, 16, False),
    ("second_power", 3, 32, 32, False),
    ("winner_freq", 4, 0, 32, True),
    ("code_rate", 4, 32, 32, False),
    ("handoff_start", 5, 0, 48, False),
    ("job", 6, 0, 16, False),
)


# Bytes in memory

def words_to_bytes(words):
    return b"".join(int(word & (2**64 - 1)).to_bytes(8, "little") for word in words)


def bytes_to_words(data):
    if len(data) != RECORD_BYTES:
        raise ValueError(f"a record is {RECORD_BYTES} bytes, got {len(data)}")
    return [int.from_bytes(data[8 * n:8 * n + 8], "little") for n in range(RECORD_WORDS)]


# Measurement record

@dataclass
class MeasRecord:
    index: int
    slot: int
    role: int
    chip: int = 0
    chip_frac: int = 0
    carr_phase: int = 0
    carr_freq: int = 0
    code_rate: int = 0
    rel_phase: int = 0
    cn0: int = 0
    slip_count: int = 0
    lock_time: int = 0
    valid: int = 0
    slip: int = 0
    phase_lock: int = 0
    bit_sync: int = 0
    sec_sync: int = 0
    state: int = 0
    generation: int = 0

    def words(self):
        return MEAS_LAYOUT.pack({item.name: getattr(self, item.name) for item in fields(self)})

    def to_bytes(self):
        return words_to_bytes(self.words())

    @classmethod
    def from_words(cls, words):
        return cls(**MEAS_LAYOUT.unpack(words))

    @classmethod
    def from_bytes(cls, data):
        return cls.from_words(bytes_to_words(data))

    def differences(self, other):
        """Fields that differ, as name: (self, other)."""
        return {item.name: (getattr(self, item.name), getattr(other, item.name))
                for item in fields(self) if getattr(self, item.name) != getattr(other, item.name)}


def meas_record(index, snapshot, status, band_slip=0):
    """The record of one slot at epoch `index`.

    `snapshot` is the slot's state after the epoch sample (an object with the
    snapshot fields) and `status` its status as of its last dump at or before
    the epoch. A snapshot marked restarted clears VALID, and a marked slave
    also sets SLIP.
    """
    slave = snapshot.role == ROLE_SLAVE
    restarted = int(bool(snapshot.restarted))
    locked = status["locked"]
    return MeasRecord(
        index=index & INDEX_MASK, slot=snapshot.slot, role=snapshot.role,
        chip=snapshot.chip, chip_frac=snapshot.chip_frac, carr_phase=snapshot.carr_phase,
        carr_freq=_signed(snapshot.carr_freq, 32), code_rate=snapshot.code_rate,
        rel_phase=_signed(snapshot.rel_phase, 48) if slave else 0,
        cn0=status["cn0"], slip_count=status["slip_count"],
        lock_time=(index - status["lock_start"]) & INDEX_MASK if locked else 0,
        valid=status["valid"] & (1 - restarted),
        slip=int(bool(status["slip"]) or bool(band_slip) or (slave and bool(restarted))),
        phase_lock=status["phase_lock"], bit_sync=status["bit_sync"], sec_sync=status["sec_sync"],
        state=status["state"], generation=status["generation"])


def band_entries(snapshots):
    """(slot, relative phase) of the epoch's band stream: unmarked slaves in slot order."""
    return [(snapshot.slot, _signed(snapshot.rel_phase, 48))
            for snapshot in sorted(snapshots, key=lambda item: item.slot)
            if snapshot.role == ROLE_SLAVE and not snapshot.restarted]


def epoch_records(index, snapshots, status_of, verdict):
    """Records of one epoch, one per slot whose role is not OFF, in slot order.

    status_of(slot) gives a slot's status as of the epoch and `verdict` holds a
    bit per slot that the between-band check flagged.
    """
    return [meas_record(index, snapshot, status_of(snapshot.slot), (verdict >> snapshot.slot) & 1)
            for snapshot in sorted(snapshots, key=lambda item: item.slot) if snapshot.role != ROLE_OFF]


def nav_packet(values):
    return NAV_LAYOUT.pack(values)


def acq_result(values):
    return ACQ_LAYOUT.pack(values)


# Rings

@dataclass
class Ring:
    """Index rules of one ring as software and the DMA engine share them."""

    base: int = 0
    size: int = 0
    write_index: int = 0
    read_index: int = 0
    enabled: bool = False
    error: bool = False
    drops: int = 0
    written: list = field(default_factory=list)

    def address(self, index):
        return self.base + RECORD_BYTES * index

    def full(self):
        if self.size < 2:
            return True
        return (self.write_index + 1) % self.size == self.read_index

    def enable(self):
        self.enabled = True
        self.write_index = 0
        self.read_index = 0

    def offer(self, record):
        """A record reaches the ring: it is written at the write index, or dropped and counted."""
        if not self.enabled or self.error or self.full():
            self.drops += 1
            return None
        index = self.write_index
        self.written.append((index, record))
        self.write_index = (self.write_index + 1) % self.size
        return index

    def fail(self):
        """An error response on the record at the write index: the ring stops and the record is dropped."""
        self.error = True
        self.drops += 1

    def consume(self, count=None):
        """Software reads count records (all by default) and moves its read index."""
        available = (self.write_index - self.read_index) % self.size if self.size else 0
        count = available if count is None else min(count, available)
        self.read_index = (self.read_index + count) % self.size
        return count

    def pending(self):
        return (self.write_index - self.read_index) % self.size if self.size else 0

"""Codes, slot configurations and a stand-in for the loop's updates."""

from bk_model import code as codes
from bk_model import lane
from harness import FRAME_CYCLES, MAX_CODE_RATE, UPDATE_DELAY, rate_word

# Gold tap entries: (length, first register stages, second register stages, short-cycle count, code length)
GOLD_ENTRIES = {
    0: (7, [3, 7], [1, 2, 3, 7], 0, 127),
    1: (10, [3, 10], [2, 3, 6, 8, 9, 10], 0, 1023),
    2: (9, [4, 9], [3, 4, 6, 9], 0, 511),
    3: (10, [3, 10], [2, 3, 6, 8, 9, 10], 1000, 1100),
    4: (5, [2, 5], [2, 3, 4, 5], 0, 31),
    5: (14, [1, 3, 5, 14], [2, 7, 11, 14], 1500, 2000),
    6: (15, [1, 3, 5, 14], [6, 14], 0, 700),
    7: (0, [1, 2], [2], 0, 5),
}

# Secondary codes: (length, chips)
SECONDARY_ENTRIES = {
    0: (10, 0b1010110000),
    1: (20, 0b00101101110000011001),
    3: (1, 1),
    4: (0, 0),
}


def load_tables(model, rng):
    for entry, (length, stages1, stages2, reset_count, _) in GOLD_ENTRIES.items():
        width = min(max(length, 2), 14)
        model.tap_table[entry] = codes.TapEntry(length, codes.taps_from_stages(stages1, width),
                                                codes.taps_from_stages(stages2, width), reset_count)
    for entry in range(8, 16):
        model.tap_table[entry] = codes.TapEntry(rng.randrange(2, 16), rng.getrandbits(14),
                                                rng.getrandbits(14), rng.choice([0, 0, rng.randrange(1, 300)]))
    for entry, (length, chips) in SECONDARY_ENTRIES.items():
        model.sec_table[entry] = codes.SecEntry(length, chips)
    for entry in (2, 5, 6, 7):
        length = 128 if entry == 2 else rng.randrange(2, 129)
        model.sec_table[entry] = codes.SecEntry(length, rng.getrandbits(128))


def gold_length(entry):
    return GOLD_ENTRIES[entry][4] if entry in GOLD_ENTRIES else 300


def rate_for(length, samples):
    """Code rate word that takes `samples` samples per period, held under 0.75 chip per sample."""
    return min(rate_word(length / samples), MAX_CODE_RATE)


def random_primary(rng, memory_codes=None, gold=True):
    """Code fields of a single or master: a Gold entry or a loaded memory code."""
    if gold and (not memory_codes or rng.random() < 0.5):
        entry = rng.choice(sorted(GOLD_ENTRIES) + [8, 9])
        length = gold_length(entry)
        return dict(code_src=lane.CODE_SRC_GOLD, code_index=entry, code_length=length,
                    lfsr1_init=rng.getrandbits(14) | 1, lfsr2_init=rng.getrandbits(14) | 1)
    index, length = rng.choice(memory_codes)
    return dict(code_src=lane.CODE_SRC_MEMORY, code_index=index, code_length=length,
                lfsr1_init=rng.getrandbits(14), lfsr2_init=rng.getrandbits(14))


def random_single(rng, role=lane.ROLE_SINGLE, memory_codes=None, gold=True, samples=(520, 1400),
                  boc=None, secondary=None):
    primary = random_primary(rng, memory_codes, gold)
    target = rng.randrange(*samples)
    rate = rate_for(primary["code_length"], target)
    return lane.SlotConfig(
        role=role, antenna=rng.getrandbits(1), band=rng.getrandbits(1),
        boc=rng.getrandbits(1) if boc is None else boc,
        sec_enable=rng.getrandbits(1) if secondary is None else secondary,
        sec_index=rng.randrange(8), periods=rng.randrange(1, 5), spacing=rng.randrange(1, 17),
        pull_in_set=rng.randrange(8), track_set=rng.randrange(8),
        carr_freq=lane.wrap32(rng.randrange(-2**29, 2**29)), code_rate=rate,
        rel_freq=0, **primary)


def random_slave(rng, master):
    return lane.SlotConfig(role=lane.ROLE_SLAVE, antenna=1 - master.antenna, band=master.band,
                           rel_freq=lane.wrap32(rng.randrange(-2**22, 2**22)))


def load_memory_code(bench, lane_number, index, chips):
    for offset, word in enumerate(codes.pack_words(chips)):
        bench.code_write(lane_number, index * codes.WORDS_PER_CODE + offset, word)


def random_chips(rng, length):
    return [rng.getrandbits(1) for _ in range(length)]


class LoopStandIn:
    """Answers every dump with a loop update, as bk_loop would, at a random point before it falls due.

    The new words stay near the dump's, so the slots keep to sensible rates.
    """

    def __init__(self, bench, rng, late_chance=0.0, adjust_chance=0.2, min_wait=20,
                 max_wait=UPDATE_DELAY * FRAME_CYCLES // 2, skip=()):
        self.bench = bench
        self.rng = rng
        self.late_chance = late_chance
        self.adjust_chance = adjust_chance
        self.min_wait = min_wait
        self.max_wait = max_wait
        self.enabled = True
        self.skip = set(skip)
        self.sent = []
        self.last_start = 0
        bench.dump_listeners.append(self.on_dump)

    def on_dump(self, cycle, dump):
        if not self.enabled or dump["slot"] in self.skip:
            return
        rng = self.rng
        rate = dump["code_rate"] + rng.randrange(-2**20, 2**20)
        rate = max(1 << 24, min(rate, MAX_CODE_RATE))
        adjust = rng.random() < self.adjust_chance
        update = lane.Update(
            slot=dump["slot"], generation=dump["generation"],
            apply_index=(dump["index"] + UPDATE_DELAY) & lane.INDEX_MASK,
            carr_freq=lane.wrap32(dump["carr_freq"] + rng.randrange(-2**20, 2**20)),
            code_rate=rate,
            rel_freq=lane.wrap32(dump["rel_freq"] + rng.randrange(-2**16, 2**16)),
            rel_phase_step=lane.wrap32(rng.randrange(-2**24, 2**24)),
            epoch_adjust=rng.randrange(0, 4) if adjust else 0,
            sec_adjust=rng.randrange(0, 20) if adjust else 0,
            sec_sync=rng.getrandbits(1),
            full_periods=int(rng.random() < 0.6))
        wait = rng.randrange(self.min_wait, self.max_wait)
        if rng.random() < self.late_chance:
            wait = UPDATE_DELAY * FRAME_CYCLES + rng.randrange(FRAME_CYCLES, 40 * FRAME_CYCLES)
        # The update input is a queue, so start times only move forward
        self.last_start = max(self.last_start, cycle + wait)
        self.sent.append(update)
        self.bench.update(update, not_before=self.last_start)

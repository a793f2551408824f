"""Primary and secondary codes as the lanes see them: Gold registers, code RAM words and parity."""

from dataclasses import dataclass

MEM_CODES = 14
MEM_CODE_CHIPS = 4096
WORD_CHIPS = 32
WORDS_PER_CODE = MEM_CODE_CHIPS // WORD_CHIPS
WORDS_PER_LANE = MEM_CODES * WORDS_PER_CODE
NUM_TAP_ENTRIES = 16
NUM_SEC_ENTRIES = 8
SEC_MAX_LENGTH = 128
LFSR_BITS = 14


def parity(value):
    return bin(value).count("1") & 1


@dataclass
class TapEntry:
    length: int = 0
    taps1: int = 0
    taps2: int = 0
    reset_count: int = 0


@dataclass
class SecEntry:
    length: int = 0
    chips: int = 0

    def chip(self, index):
        return (self.chips >> index) & 1


# Gold registers
#
# Each register holds x[n-1:0], outputs x[0] and shifts right with the parity
# of x & taps entering x[n-1]. The chip of a step is taken before the shift.

def lfsr_step(state, taps, length):
    mask = (1 << length) - 1
    feedback = parity(state & taps & mask)
    return ((state & mask) >> 1) | (feedback << (length - 1))


class GoldGenerator:
    """Chip-serial Gold pair, reloaded at every code epoch like the lane's registers."""

    def __init__(self, entry, init1, init2):
        self.entry = entry
        self.init1 = init1
        self.init2 = init2
        self.reload()

    def reload(self):
        mask = (1 << self.entry.length) - 1
        self.state1 = self.init1 & mask
        self.state2 = self.init2 & mask
        self.count1 = 0

    def chip(self):
        return (self.state1 ^ self.state2) & 1

    def step(self):
        self.state1 = lfsr_step(self.state1, self.entry.taps1, self.entry.length)
        self.state2 = lfsr_step(self.state2, self.entry.taps2, self.entry.length)
        self.count1 += 1
        if self.entry.reset_count and self.count1 == self.entry.reset_count:
            self.state1 = self.init1 & ((1 << self.entry.length) - 1)
            self.count1 = 0


def gold_chips(entry, init1, init2, code_length):
    """One primary period of chip values (0 or 1), chip 0 first."""
    generator = GoldGenerator(entry, init1, init2)
    chips = []
    for _ in range(code_length):
        chips.append(generator.chip())
        generator.step()
    return chips


# Code RAM

def word_address(code, chip):
    return code * WORDS_PER_CODE + chip // WORD_CHIPS


def stored_word(chips32):
    """Word as held in the RAM: chips in bits 31:0 and even parity of each half in bits 32 and 33."""
    chips32 &= 0xFFFF_FFFF
    return chips32 | (parity(chips32 & 0xFFFF) << 32) | (parity(chips32 >> 16) << 33)


def word_parity_ok(stored):
    low_ok = parity(stored & 0xFFFF) == (stored >> 32) & 1
    high_ok = parity((stored >> 16) & 0xFFFF) == (stored >> 33) & 1
    return low_ok and high_ok


def pack_words(chips):
    """Pack chip values (0 or 1) into 32-chip words, chip k of a word in bit k."""
    words = []
    for start in range(0, len(chips), WORD_CHIPS):
        word = 0
        for offset, chip in enumerate(chips[start:start + WORD_CHIPS]):
            word |= (int(chip) & 1) << offset
        words.append(word)
    return words


class CodeRam:
    """One lane's code RAM, stored words with parity, as the lanes read it.

    The RAM is not reset, so a word holds an unknown value until it is written.
    """

    def __init__(self):
        self.words = [stored_word(0)] * WORDS_PER_LANE
        self.written = set()

    def write(self, address, data):
        self.words[address] = stored_word(data)
        self.written.add(address)

    def known(self, address):
        return address in self.written

    def read(self, address):
        stored = self.words[address]
        return stored & 0xFFFF_FFFF, not word_parity_ok(stored)

    def flip_bit(self, address, bit):
        self.words[address] ^= 1 << bit

    def load_code(self, code, chips):
        for offset, word in enumerate(pack_words(chips)):
            self.write(code * WORDS_PER_CODE + offset, word)

    def chip(self, code, chip):
        data, error = self.read(word_address(code, chip))
        return (data >> (chip % WORD_CHIPS)) & 1, error


# Maximal-length feedback masks in the register convention above, where a
# stage-k tap of the usual notation (stages 1..n, output at n) becomes bit n-k.

def taps_from_stages(stages, length):
    mask = 0
    for stage in stages:
        mask |= 1 << (length - stage)
    return mask

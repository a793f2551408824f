"""Bit-exact model of the sample ingress: fe word format, FIFO, frames, DC removal, blanking,
histograms, stuck bits and ingress events."""

from bisect import bisect_right
from dataclasses import dataclass, field

import numpy as np

FIFO_DEPTH = 16
PRIME_LEVEL = 8
NUM_STREAMS = 4
SAMPLE_INDEX_BITS = 48
COUNTER_BITS = 32
DC_ACC_BITS = 24
DC_FRACTION_BITS = 16


# fe word format

def pack_word(iq):
    """Pack samples of shape (4, 2) (I, Q per stream) into one fe_data word."""
    word = 0
    for stream in range(NUM_STREAMS):
        i_value, q_value = int(iq[stream][0]), int(iq[stream][1])
        word |= ((i_value & 0xF) << (8 * stream + 4)) | ((q_value & 0xF) << (8 * stream))
    return word


def unpack_word(word):
    """Return the samples of one fe_data word as a (4, 2) int array."""
    nibbles = np.array([(word >> (4 * n)) & 0xF for n in range(2 * NUM_STREAMS)], dtype=np.int64)
    nibbles = np.where(nibbles >= 8, nibbles - 16, nibbles)
    return np.stack([nibbles[1::2], nibbles[0::2]], axis=-1)


def pack_streams(iq):
    """Pack int samples of shape (4, N, 2) into N fe_data words (uint32)."""
    iq = np.asarray(iq, dtype=np.int64) & 0xF
    words = np.zeros(iq.shape[1], dtype=np.uint64)
    for stream in range(NUM_STREAMS):
        words |= (iq[stream, :, 0].astype(np.uint64) << np.uint64(8 * stream + 4))
        words |= (iq[stream, :, 1].astype(np.uint64) << np.uint64(8 * stream))
    return words.astype(np.uint32)


def unpack_streams(words):
    """Unpack N fe_data words into samples of shape (4, N, 2), int8."""
    words = np.asarray(words, dtype=np.uint64)
    iq = np.zeros((NUM_STREAMS, len(words), 2), dtype=np.int8)
    for stream in range(NUM_STREAMS):
        for component, shift in ((0, 8 * stream + 4), (1, 8 * stream)):
            nibble = ((words >> np.uint64(shift)) & np.uint64(0xF)).astype(np.int16)
            iq[stream, :, component] = np.where(nibble >= 8, nibble - 16, nibble)
    return iq


# Fixed-point helpers

def wrap_signed(value, bits):
    mask = (1 << bits) - 1
    value &= mask
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, low=-8, high=7):
    return max(low, min(high, value))


# DC removal

class DcRemoval:
    """Running-mean DC removal of the eight components (four streams, I and Q)."""

    def __init__(self, shift=0):
        self.shift = shift
        self.acc = [[0, 0] for _ in range(NUM_STREAMS)]

    def reset(self):
        self.acc = [[0, 0] for _ in range(NUM_STREAMS)]

    def step_component(self, stream, component, sample):
        acc = self.acc[stream][component]
        rounded_mean = (acc + (1 << (DC_FRACTION_BITS - 1))) >> DC_FRACTION_BITS
        output = sample if self.shift == 0 else saturate(sample - rounded_mean)
        update = ((sample << DC_FRACTION_BITS) - acc) >> self.shift
        self.acc[stream][component] = wrap_signed(acc + update, DC_ACC_BITS)
        return output

    def step(self, blank, iq):
        """Process one frame. Blank frames give zeros and leave the state alone."""
        if blank:
            return np.zeros((NUM_STREAMS, 2), dtype=np.int64)
        out = np.zeros((NUM_STREAMS, 2), dtype=np.int64)
        for stream in range(NUM_STREAMS):
            for component in range(2):
                out[stream, component] = self.step_component(stream, component,
                                                             int(iq[stream][component]))
        return out

    def step_word(self, blank, word):
        return 0 if blank else pack_word(self.step(False, unpack_word(word)))


def dc_remove_words(blanks, words, shift):
    """DC removal over a frame sequence given as blank flags and fe_data words."""
    model = DcRemoval(shift)
    return [model.step_word(bool(blank), int(word)) for blank, word in zip(blanks, words)]


# Frames

@dataclass
class Frame:
    index: int
    blank: bool
    word: int


def entry_sequence(valid, words):
    """What the fe side writes into the FIFO, one entry per fe_clk edge."""
    return [(not bool(v), int(w) if v else 0) for v, w in zip(valid, words)]


def align_frames(frames, entry_words, valid):
    """Map every non-blank frame to the fe entry it carries.

    entry_words must be unique among the valid entries, which test streams
    guarantee by numbering their words. Returns the entry index per frame
    (None for blank frames) and a list of frames that match no entry.
    """
    lookup = {}
    for k, (v, word) in enumerate(zip(valid, entry_words)):
        if v:
            if int(word) in lookup:
                raise ValueError(f"entry word {int(word):08x} is not unique")
            lookup[int(word)] = k
    mapping = []
    unknown = []
    for frame in frames:
        if frame.blank:
            mapping.append(None)
        elif frame.word in lookup:
            mapping.append(lookup[frame.word])
        else:
            mapping.append(None)
            unknown.append(frame)
    return mapping, unknown


def unique_words(count, seed=1):
    """count distinct 32-bit words that look random, so each entry can be recognised."""
    multiplier = 0x9E3779B1
    offset = (seed * 0x85EBCA77) & 0xFFFFFFFF
    index = np.arange(count, dtype=np.uint64)
    return ((index * np.uint64(multiplier) + np.uint64(offset)) & np.uint64(0xFFFFFFFF)).astype(np.uint32)


# Timed FIFO

@dataclass
class FifoResult:
    frames: list
    underflows: int
    overflows: int
    gap_entries: int
    dropped: list = field(default_factory=list)
    underflow_frames: list = field(default_factory=list)


def simulate_fifo(write_times, entries, frame_times, read_sees_write_after, write_sees_read_after,
                  depth=FIFO_DEPTH, prime=PRIME_LEVEL):
    """Event model of the elastic buffer.

    write_times and frame_times are increasing times in one unit. Each side
    sees the other's pointer only after the given delay, which stands for
    its synchronizer and is not fixed by the specification. A frame start
    reads the FIFO as it looked a moment before it. Returns the frames as
    (blank, word, entry index or None).
    """
    written_at = []
    popped_at = []
    fifo = []
    frames = []
    dropped = []
    underflow_frames = []
    primed = False
    underflows = overflows = gaps = 0
    w = f = 0
    written = popped = 0
    while f < len(frame_times):
        if w < len(write_times) and write_times[w] < frame_times[f]:
            now = write_times[w]
            popped_seen = bisect_right(popped_at, now - write_sees_read_after)
            if written - popped_seen >= depth:
                overflows += 1
                dropped.append(w)
            else:
                fifo.append((w, entries[w]))
                written += 1
                written_at.append(now)
            w += 1
            continue
        now = frame_times[f]
        written_seen = bisect_right(written_at, now - read_sees_write_after)
        level = written_seen - popped
        if not primed and level >= prime:
            primed = True
        if primed and level > 0:
            index, (blank, word) = fifo.pop(0)
            popped += 1
            popped_at.append(now)
            if blank:
                gaps += 1
            frames.append((blank, word if not blank else 0, index))
        else:
            if primed:
                underflows += 1
                underflow_frames.append(f)
                primed = False
            frames.append((True, 0, None))
        f += 1
    return FifoResult(frames, underflows, overflows, gaps, dropped, underflow_frames)



# An fe reset alone, as the core side sees it

# The core side reads the FIFO as empty from the second clk edge that samples fe_rst_n low, and the
# entry of frame n is popped in frame_cycle FRAME_CYCLES - 2 of frame n - 1.
FE_RESET_EMPTY_EDGE = 2
POP_CYCLE_FROM_END = 2


def first_blank_after_fe_reset(frame, frame_cycle, frame_cycles):
    """First blank frame when fe_rst_n falls in `frame_cycle` of `frame`: the first frame whose pop
    cycle starts at the empty edge or later. Its underflow is the only one counted for the reset."""
    pop_cycle = frame_cycles - POP_CYCLE_FROM_END
    empty_from = frame_cycle + FE_RESET_EMPTY_EDGE
    return frame + 1 if pop_cycle >= empty_from else frame + 2


# Blanking, histograms, stuck bits and ingress events, frame by frame

BLANK_COUNT_BITS = 32
WINDOW_BITS = 24
HIST_BINS = 16
HIST_COUNT_BITS = 24
STUCK_MIN_ENTRIES = 64
SEQUENCE_BITS = 16
FE_DATA_BITS = 32

EV_FE_UNDERFLOW = 0
EV_FE_OVERFLOW = 1
EV_FE_WINDOW = 2
EV_FE_GAP = 14
EV_FE_BLANK = 15

WINDOW_NEW_STUCK = 1 << 16
WINDOW_BIT_SHIFT = 17


def sample_power(i_value, q_value):
    return i_value * i_value + q_value * q_value


def fe_bit(stream, component, bit):
    """fe_data bit number of bit b of component 0 (I) or 1 (Q) of a stream."""
    return 8 * stream + (4 if component == 0 else 0) + bit


def window_event_detail(sequence, newly_stuck):
    detail = sequence & ((1 << SEQUENCE_BITS) - 1)
    if newly_stuck:
        lowest = (newly_stuck & -newly_stuck).bit_length() - 1
        detail |= WINDOW_NEW_STUCK | (lowest << WINDOW_BIT_SHIFT)
    return detail


@dataclass
class WindowResult:
    sequence: int
    end_index: int
    histogram: list
    entries: int
    stuck: int
    level: int
    newly_stuck: int


class IngressCore:
    """Core-side ingress after the FIFO: blanking, DC removal, histograms, stuck bits and events.

    step() takes one frame as the FIFO delivers it (blank flag and the fe_data
    word as written at the port) with its sample index, and returns the frame
    as the lanes see it. Settings are plain attributes that step() reads at
    every frame, as the hardware reads its registers at the frame boundary.
    """

    def __init__(self, dc_shift=0, thresholds=(0,) * NUM_STREAMS, holds=(0,) * NUM_STREAMS,
                 window=0, gap_events=True, blank_events=True):
        self.dc = DcRemoval(dc_shift)
        self.thresholds = list(thresholds)
        self.holds = list(holds)
        self.window = window
        self.gap_events = gap_events
        self.blank_events = blank_events
        self.reset()

    def reset(self):
        """Core reset."""
        self.dc.reset()
        self.hold_counters = [0] * NUM_STREAMS
        self.previous_blanked = [False] * NUM_STREAMS
        self.previous_gap = False
        self.blank_counts = [0] * NUM_STREAMS
        self.gap_count = 0
        self.gap_run_count = 0
        self.blank_run_count = 0
        self.events = []
        self.windows = []
        self.sequence = 0
        self.stuck_status = 0
        self.stuck_level = 0
        self.published = self._empty_histogram()
        self._restart_counts()

    @staticmethod
    def _empty_histogram():
        return [[[0] * HIST_BINS for _ in range(2)] for _ in range(NUM_STREAMS)]

    def _restart_counts(self):
        self.position = 0
        self.counting = self._empty_histogram()
        self.entries = 0
        self.seen_one = 0
        self.seen_zero = 0
        self.last_word = 0

    def restart_window(self, length=None):
        """A write of INGRESS_WINDOW: the window in progress is abandoned."""
        if length is not None:
            self.window = length & ((1 << WINDOW_BITS) - 1)
        self._restart_counts()

    def step(self, index, blank, word):
        """One frame. Returns (blank, blanked per stream, output word, frame blanked flag)."""
        word = int(word) & 0xFFFFFFFF
        iq = unpack_word(word) if not blank else np.zeros((NUM_STREAMS, 2), dtype=np.int64)

        # Blanking
        blanked = [False] * NUM_STREAMS
        for stream in range(NUM_STREAMS):
            threshold = self.thresholds[stream] & 0xFF
            hit = (not blank and threshold != 0
                   and sample_power(int(iq[stream][0]), int(iq[stream][1])) >= threshold)
            if hit:
                blanked[stream] = True
                self.hold_counters[stream] = self.holds[stream] & 0xFF
            elif self.hold_counters[stream] != 0:
                blanked[stream] = not blank
                self.hold_counters[stream] -= 1
            if blanked[stream]:
                self.blank_counts[stream] = (self.blank_counts[stream] + 1) % (1 << BLANK_COUNT_BITS)
                if not self.previous_blanked[stream]:
                    self.blank_run_count = (self.blank_run_count + 1) % (1 << COUNTER_BITS)
                    if self.blank_events:
                        self.events.append((EV_FE_BLANK, stream, index))
            self.previous_blanked[stream] = blanked[stream]

        # DC removal of the samples that are neither blank nor blanked
        out = np.zeros((NUM_STREAMS, 2), dtype=np.int64)
        if not blank:
            for stream in range(NUM_STREAMS):
                if blanked[stream]:
                    continue
                for component in range(2):
                    out[stream, component] = self.dc.step_component(stream, component,
                                                                    int(iq[stream][component]))
        out_word = pack_word(out)

        # Window counts
        if self.window != 0:
            if not blank:
                for stream in range(NUM_STREAMS):
                    if blanked[stream]:
                        continue
                    for component in range(2):
                        self.counting[stream][component][int(iq[stream][component]) + 8] += 1
                self.entries += 1
                self.seen_one |= word
                self.seen_zero |= ~word & 0xFFFFFFFF
                self.last_word = word
            self.position += 1
            if self.position == self.window:
                self._end_window(index)

        return blank, blanked, out_word, all(blanked)

    def step_entry(self, index, entry):
        """One frame from a FIFO result entry (blank, word, entry index or None).

        A popped gap entry has an entry index and blank set. Gap runs are
        followed over popped entries only, so an unprimed or underflow frame
        (entry index None) neither starts nor ends a run.
        """
        blank, word, popped = entry
        if popped is not None:
            if blank:
                self.gap_count = (self.gap_count + 1) % (1 << COUNTER_BITS)
                if not self.previous_gap:
                    self.gap_run_count = (self.gap_run_count + 1) % (1 << COUNTER_BITS)
                    if self.gap_events:
                        self.events.append((EV_FE_GAP, 0, index))
            self.previous_gap = bool(blank)
        return self.step(index, blank, word)

    def _end_window(self, index):
        self.sequence = (self.sequence + 1) % (1 << SEQUENCE_BITS)
        newly_stuck = 0
        stuck = self.stuck_status
        level = self.stuck_level
        if self.entries >= STUCK_MIN_ENTRIES:
            stuck = ~(self.seen_one & self.seen_zero) & 0xFFFFFFFF
            level = self.last_word
            newly_stuck = stuck & ~self.stuck_status
            self.stuck_status = stuck
            self.stuck_level = level
        self.published = self.counting
        self.windows.append(WindowResult(self.sequence, index, self.counting, self.entries, stuck,
                                         level, newly_stuck))
        self.events.append((EV_FE_WINDOW, window_event_detail(self.sequence, newly_stuck), index))
        self._restart_counts()


def event_source(event):
    """The holding register an ingress event waits in: one per type, and one per stream for FE_BLANK."""
    kind, detail, _ = event
    return (kind, detail) if kind == EV_FE_BLANK else (kind, 0)


def merge_held(events, held):
    """The events the queue takes when the event port is held not ready over sample ranges.

    `held` lists (first, last) sample indices, both included, over which no event is taken, with no
    event within a few frames of either end. An event waits from its frame until the queue takes it,
    wherever it is held, and a later event of its source that arises meanwhile merges into it and keeps
    nothing of its own. Returns the events taken, in occurrence order per source, and the merges of
    each type.
    """
    taken = []
    merges = {EV_FE_WINDOW: 0, EV_FE_GAP: 0, EV_FE_BLANK: 0}
    waiting = set()
    spans = sorted(held)
    for event in events:
        index = event[2]
        span = next((span for span in spans if span[0] <= index <= span[1]), None)
        if span is None:
            taken.append(event)
            continue
        source = (span, event_source(event))
        if source in waiting:
            merges[event[0]] += 1
        else:
            waiting.add(source)
            taken.append(event)
    return taken, merges


def histogram_words(histogram):
    """The 128 HISTOGRAM words in address order."""
    return [histogram[stream][component][bin_index]
            for stream in range(NUM_STREAMS) for component in range(2) for bin_index in range(HIST_BINS)]


def histogram_address(stream, component, bin_index, base=0x200):
    return base + 0x80 * stream + 0x40 * component + 4 * bin_index

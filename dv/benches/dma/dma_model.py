"""Ring protocol of the DMA engine, stepped once per clk cycle.

Written from the DMA rings section of the interface specification and the decision timing given in
the DMA engine document: a record taken in cycle T was decided in cycle T - 1, a write response
handshaken in cycle t acts on the ring from cycle t + 2, and an ERROR clear pulse in cycle k clears
the bit from cycle k + 1 unless a new error lands on the same edge.
"""

from collections import deque
from dataclasses import dataclass, field

NUM_RINGS = 3
RECORD_BYTES = 64
MAX_OUTSTANDING = 4
OKAY, EXOKAY, SLVERR, DECERR = range(4)


@dataclass
class Inputs:
    """Register inputs of one ring as they stand in one cycle."""

    base: int = 0
    size: int = 0
    read_index: int = 0
    enable: int = 0
    error_clear: int = 0


@dataclass
class Burst:
    ring: int
    index: int
    address: int
    record: int
    stale: bool = False


@dataclass
class Ring:
    number: int
    write_index: int = 0
    issue_index: int = 0
    error: bool = False
    clear_pending: bool = False
    inflight: deque = field(default_factory=deque)
    drops: int = 0
    advances: int = 0
    enable_before: int = 0


def wrap_next(index, size):
    bumped = index + 1
    return 0 if bumped >= size else bumped


class DmaModel:
    def __init__(self):
        self.rings = [Ring(r) for r in range(NUM_RINGS)]
        self.previous = [Inputs() for _ in range(NUM_RINGS)]
        self.response_stage = None
        self.expected_bursts = deque()
        self.issued = []
        self.events = []
        self.error_before = [False] * NUM_RINGS

    def outstanding(self):
        return sum(len(ring.inflight) for ring in self.rings)

    def reset(self):
        self.__init__()

    def step(self, cycle, inputs, take, response):
        """One cycle.

        inputs: list of Inputs per ring in this cycle; take: (ring, record) taken this cycle or None;
        response: (bid, bresp) handshaken this cycle or None. Returns what happened to the take.
        """
        outcome = None
        error_set = [False] * NUM_RINGS

        # The take, decided on last cycle's view and checked again on this one
        if take is not None:
            number, record = take
            ring = self.rings[number]
            seen = self.previous[number]
            now = inputs[number]
            drop = (
                not seen.enable
                or self.error_before[number]
                or seen.size < 2
                or wrap_next(ring.issue_index, seen.size) == seen.read_index
                or not now.enable
                or ring.error
            )
            if drop:
                ring.drops += 1
                outcome = ("drop", number, None)
                self.events.append((cycle, "drop", number))
            else:
                address = (seen.base + RECORD_BYTES * ring.issue_index) & ((1 << 40) - 1)
                burst = Burst(number, ring.issue_index, address, record)
                ring.inflight.append(burst)
                self.expected_bursts.append(burst)
                self.issued.append(burst)
                outcome = ("write", number, burst)
                if len(ring.inflight) > MAX_OUTSTANDING:
                    raise AssertionError(f"model: ring {number} has more than 4 bursts in flight")

        # The response handshaken last cycle acts in this one. In the cycle ENABLE rises it belongs
        # to the run that the rise ends, like every burst still in flight.
        if self.response_stage is not None:
            bid, bresp = self.response_stage
            ring = self.rings[bid]
            if not ring.inflight:
                raise AssertionError(f"model: response for ring {bid} with nothing in flight")
            burst = ring.inflight.popleft()
            if inputs[bid].enable and not ring.enable_before:
                burst.stale = True
                self.events.append((cycle, "response at rise", bid))
            if bresp in (SLVERR, DECERR):
                error_set[bid] = True
                ring.drops += 1
                for later in ring.inflight:
                    later.stale = True
                self.events.append((cycle, "error", bid))
            elif burst.stale:
                ring.drops += 1
                self.events.append((cycle, "stale", bid))
            else:
                ring.write_index = wrap_next(ring.write_index, inputs[bid].size)
                ring.advances += 1
                self.events.append((cycle, "advance", bid))
        self.response_stage = response

        for number, ring in enumerate(self.rings):
            now = inputs[number]
            rising = now.enable and not ring.enable_before
            if rising:
                for burst in ring.inflight:
                    burst.stale = True
                ring.clear_pending = True
                ring.issue_index = 0
            restart = ring.error and now.error_clear and not error_set[number]
            if restart:
                ring.issue_index = 0 if ring.clear_pending else ring.write_index
            if outcome is not None and outcome[0] == "write" and outcome[1] == number:
                ring.issue_index = wrap_next(ring.issue_index, now.size)
            if ring.clear_pending and not any(burst.stale for burst in ring.inflight):
                ring.write_index = 0
                ring.clear_pending = False
            self.error_before[number] = ring.error
            ring.error = error_set[number] or (ring.error and not now.error_clear)
            ring.enable_before = now.enable

        self.previous = [Inputs(**vars(value)) for value in inputs]
        return outcome

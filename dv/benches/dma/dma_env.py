"""Drivers, memory slaves and the cycle monitor of the DMA engine bench."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from cocotbext.axi.axi_channels import AxiAWSink, AxiBSource, AxiWSink

from dma_model import NUM_RINGS, OKAY, RECORD_BYTES, DmaModel, Inputs
from tbutil import start_from_random_state

CLOCK_PERIOD_NS = 2
ADDRESS_W = 40
INDEX_W = 16
RECORD_BITS = 512
WORD_BITS = 64
MEMORY_BYTES = 1 << 24
EV_RING_DROP = 13
EVENT_DETAIL_W = 24
SAMPLE_INDEX_W = 48


def pack(values, width):
    word = 0
    for position, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (position * width)
    return word


def field(word, position, width):
    return (word >> (position * width)) & ((1 << width) - 1)


def record_bytes(record):
    return record.to_bytes(RECORD_BYTES, "little")


def pauses(rng, chance):
    """Endless pause pattern with the given chance of a paused cycle."""
    while True:
        yield rng.random() < chance


class ErrorRam(AxiRamWrite):
    """The memory of the bench; writes into an error window fail and answer SLVERR."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.error_windows = []

    async def _write(self, address, data):
        for low, high in self.error_windows:
            if low <= address % self.size < high:
                raise ValueError("write into the error window")
        await super()._write(address, data)


class ReorderSlave:
    """Write slave that holds responses and returns them out of order across IDs.

    Responses of one ID keep their order, as AXI requires. The response code of a burst comes
    from `responses`, a dict of address to code, OKAY otherwise.
    """

    def __init__(self, bus, clock, reset, rng, hold=4, b_pause=0.0):
        self.aw = AxiAWSink(bus.aw, clock, reset, False)
        self.w = AxiWSink(bus.w, clock, reset, False)
        self.b = AxiBSource(bus.b, clock, reset, False)
        self.clock = clock
        self.rng = rng
        self.hold = hold
        self.memory = {}
        self.responses = {}
        self.waiting = {}
        self.reordered = 0
        self.sent = []
        self.arrivals = 0
        self.arrival_of = {}
        self.blocked = False
        self.allowance = 0
        if b_pause:
            self.b.set_pause_generator(pauses(rng, b_pause))
        cocotb.start_soon(self._collect())
        cocotb.start_soon(self._respond())

    async def _collect(self):
        while True:
            aw = await self.aw.recv()
            beats = []
            for _ in range(int(aw.awlen) + 1):
                beat = await self.w.recv()
                beats.append(int(beat.wdata))
            address = int(aw.awaddr)
            for number, value in enumerate(beats):
                self.memory[address + 8 * number] = value
            burst = (int(aw.awid), address)
            self.arrival_of[burst] = self.arrivals
            self.arrivals += 1
            self.waiting.setdefault(int(aw.awid), deque()).append(burst)

    def pending(self):
        return sum(len(queue) for queue in self.waiting.values())

    async def _respond(self):
        idle = 0
        while True:
            await RisingEdge(self.clock)
            ids = [key for key, queue in self.waiting.items() if queue]
            if not ids or (self.blocked and not self.allowance):
                idle = 0
                continue
            idle += 1
            if not self.blocked and self.pending() < self.hold and idle < 40:
                continue
            if self.blocked:
                self.allowance -= 1
            chosen = self.rng.choice(ids)
            ring, address = self.waiting[chosen].popleft()
            if any(self.arrival_of[queue[0]] < self.arrival_of[(ring, address)]
                   for queue in self.waiting.values() if queue):
                self.reordered += 1
            response = self.b._transaction_obj()
            response.bid = ring
            response.bresp = self.responses.get(address, OKAY)
            self.sent.append((ring, address))
            await self.b.send(response)
            idle = 0


class DmaEnv:
    def __init__(self, dut, seed, slave="ram", aw_pause=0.0, w_pause=0.0, b_pause=0.0, hold=4):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = DmaModel()
        self.slave_kind = slave
        self.pause_chances = (aw_pause, w_pause, b_pause)
        self.hold = hold
        self.errors = []
        self.cycle = 0
        self.queues = [deque() for _ in range(NUM_RINGS)]
        self.offered = [None] * NUM_RINGS
        self.gap_chance = [0.0] * NUM_RINGS
        self.taken = [[] for _ in range(NUM_RINGS)]
        self.expected_aw = deque()
        self.expected_w = deque()
        self.beat = 0
        self.max_outstanding = 0
        self.aw_count = 0
        self.events = []
        self.event_held = [False] * NUM_RINGS
        self.clear_pulse = [0] * NUM_RINGS
        self.base = [0] * NUM_RINGS
        self.size = [0] * NUM_RINGS
        self.read_index = [0] * NUM_RINGS
        self.enable = [0] * NUM_RINGS
        self.awcache = 3
        self.awprot = 0
        self.event_ready = 1
        self.sample_index = 0
        self.in_reset = True
        self.reset_cycles = []
        self.requests = deque()
        self.timed = []
        self.take_cycles = []
        self.release_cycles = []
        self.last_beats = []
        self.response_cycles = []

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.dut._log.error(message)

    # Start-up
    async def start(self):
        dut = self.dut
        await start_from_random_state(dut, ["clk"], ["rst_n"])
        self.drive_idle()
        Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
        bus = AxiWriteBus.from_prefix(dut, "m_axi")
        if self.slave_kind == "ram":
            self.ram = ErrorRam(bus, dut.clk, dut.rst_n, reset_active_level=False, size=MEMORY_BYTES)
            channels = (self.ram.aw_channel, self.ram.w_channel, self.ram.b_channel)
            for channel, chance in zip(channels, self.pause_chances):
                if chance:
                    channel.set_pause_generator(pauses(self.rng, chance))
        else:
            self.ram = ReorderSlave(bus, dut.clk, dut.rst_n, self.rng, self.hold, self.pause_chances[2])
        cocotb.start_soon(self.run_cycles())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def drive_idle(self):
        dut = self.dut
        dut.record_valid.value = 0
        dut.record.value = 0
        dut.sample_index.value = 0
        dut.event_ready.value = 1
        self.drive_registers()

    def drive_registers(self):
        dut = self.dut
        dut.ring_base.value = pack(self.base, ADDRESS_W)
        dut.ring_size.value = pack(self.size, INDEX_W)
        dut.ring_read_index.value = pack(self.read_index, INDEX_W)
        dut.ring_enable.value = pack(self.enable, 1)
        dut.ring_error_clear.value = pack(self.clear_pulse, 1)
        dut.dma_awcache.value = self.awcache
        dut.dma_awprot.value = self.awprot
        dut.event_ready.value = self.event_ready

    # Software side: requests are applied by the cycle loop at the next rising edge
    def configure(self, ring, base, size, enable=1):
        def action():
            self.base[ring] = base
            self.size[ring] = size
            self.read_index[ring] = 0
            self.enable[ring] = enable
        self.requests.append(action)

    def set_enable(self, ring, value):
        def action():
            if value and not self.enable[ring]:
                self.read_index[ring] = 0
            self.enable[ring] = value
        self.requests.append(action)

    def set_read_index(self, ring, value):
        def action():
            self.read_index[ring] = value
        self.requests.append(action)

    def at_cycle(self, cycle, action):
        """Runs a register change exactly in the given cycle."""
        self.timed.append((cycle, action))

    def clear_error(self, ring):
        def action():
            self.clear_pulse[ring] = 1
        self.requests.append(action)

    def set_dma_control(self, cache, prot):
        def action():
            self.awcache = cache
            self.awprot = prot
        self.requests.append(action)

    def consume(self, ring, count=None):
        """Software reads up to `count` records, up to the write index it sees."""
        def action():
            size = self.size[ring]
            written = int(self.dut.ring_write_index.value) >> (ring * INDEX_W) & 0xFFFF
            index = self.read_index[ring]
            for _ in range(size if count is None else count):
                if index == written:
                    break
                index = index + 1 if index + 1 < size else 0
            self.read_index[ring] = index
        self.requests.append(action)

    def push(self, ring, records):
        self.queues[ring].extend(records)

    def random_records(self, ring, count):
        return [self.rng.getrandbits(RECORD_BITS) for _ in range(count)]

    # Cycle loop: drive, then sample, then step the model
    async def run_cycles(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.sample_index += 1
            dut.sample_index.value = self.sample_index
            self.drive_producers()
            self.clear_pulse = [0] * NUM_RINGS
            while self.requests:
                self.requests.popleft()()
            for target, action in [item for item in self.timed if item[0] == self.cycle]:
                action()
            self.timed = [item for item in self.timed if item[0] > self.cycle]
            self.drive_registers()
            await ReadOnly()
            self.sample()

    def drive_producers(self):
        valid = 0
        data = []
        for ring in range(NUM_RINGS):
            if self.offered[ring] is None and self.queues[ring] and not self.in_reset:
                if self.rng.random() >= self.gap_chance[ring]:
                    self.offered[ring] = self.queues[ring].popleft()
            if self.offered[ring] is not None:
                valid |= 1 << ring
            data.append(self.offered[ring] or 0)
        self.dut.record_valid.value = valid
        self.dut.record.value = pack(data, RECORD_BITS)

    def sample(self):
        dut = self.dut
        reset_now = not int(dut.rst_n.value)
        if reset_now:
            self.check_reset_quiet()
            if not self.in_reset:
                self.reset_cycles.append(self.cycle)
            self.in_reset = True
            self.model.reset()
            self.expected_aw.clear()
            self.expected_w.clear()
            self.beat = 0
            self.event_held = [False] * NUM_RINGS
            return
        if self.in_reset:
            self.release_cycles.append(self.cycle)
        self.in_reset = False

        self.compare_state()

        ready = int(dut.record_ready.value)
        valid = int(dut.record_valid.value)
        take = None
        if ready:
            ring = ready.bit_length() - 1
            if ready & (ready - 1):
                self.fail(f"record_ready {ready:03b} grants more than one ring")
            if not valid >> ring & 1:
                self.fail(f"record_ready on ring {ring} without a record")
            elif self.offered[ring] is None:
                self.fail(f"ring {ring} took a record the bench did not offer")
            else:
                record = self.offered[ring]
                take = (ring, record)
                self.take_cycles.append(self.cycle)
                self.taken[ring].append(record)
                self.offered[ring] = None

        response = None
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            response = (int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value))
            self.response_cycles.append(self.cycle)

        self.check_aw()
        self.check_w()
        self.check_events()

        inputs = [
            Inputs(
                base=self.base[r],
                size=self.size[r],
                read_index=self.read_index[r],
                enable=self.enable[r],
                error_clear=self.clear_pulse[r],
            )
            for r in range(NUM_RINGS)
        ]
        outcome = self.model.step(self.cycle, inputs, take, response)
        if outcome is not None and outcome[0] == "write":
            burst = outcome[2]
            burst.cache = self.awcache
            burst.prot = self.awprot
            self.expected_aw.append(burst)
            self.expected_w.append(burst)
        self.max_outstanding = max(self.max_outstanding, self.model.outstanding())

    def check_reset_quiet(self):
        dut = self.dut
        for name in ("record_ready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready"):
            if int(getattr(dut, name).value):
                self.fail(f"{name} is high while rst_n is low")

    def compare_state(self):
        dut = self.dut
        write_index = int(dut.ring_write_index.value)
        drops = int(dut.ring_drop_count.value)
        error = int(dut.ring_error.value)
        for r, ring in enumerate(self.model.rings):
            if field(write_index, r, INDEX_W) != ring.write_index:
                self.fail(
                    f"ring {r} write index {field(write_index, r, INDEX_W)}, model {ring.write_index}"
                )
            if field(drops, r, 32) != ring.drops & 0xFFFFFFFF:
                self.fail(f"ring {r} drop count {field(drops, r, 32)}, model {ring.drops}")
            if (error >> r) & 1 != int(ring.error):
                self.fail(f"ring {r} ERROR {(error >> r) & 1}, model {int(ring.error)}")
        outstanding = int(dut.dma_outstanding.value)
        if outstanding != self.model.outstanding():
            self.fail(f"dma_outstanding {outstanding}, model {self.model.outstanding()}")

    def check_aw(self):
        dut = self.dut
        if not (int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value)):
            return
        self.aw_count += 1
        if not self.expected_aw:
            self.fail("burst address with no record taken for it")
            return
        burst = self.expected_aw.popleft()
        seen = {
            "awid": int(dut.m_axi_awid.value),
            "awaddr": int(dut.m_axi_awaddr.value),
            "awlen": int(dut.m_axi_awlen.value),
            "awsize": int(dut.m_axi_awsize.value),
            "awburst": int(dut.m_axi_awburst.value),
            "awlock": int(dut.m_axi_awlock.value),
            "awcache": int(dut.m_axi_awcache.value),
            "awprot": int(dut.m_axi_awprot.value),
        }
        expected = {
            "awid": burst.ring,
            "awaddr": burst.address,
            "awlen": 7,
            "awsize": 3,
            "awburst": 1,
            "awlock": 0,
            "awcache": burst.cache,
            "awprot": burst.prot,
        }
        if seen != expected:
            self.fail(f"burst address {seen}, expected {expected}")

    def check_w(self):
        dut = self.dut
        if not (int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value)):
            return
        if not self.expected_w:
            self.fail("data beat with no record taken for it")
            return
        burst = self.expected_w[0]
        data = int(dut.m_axi_wdata.value)
        word = field(burst.record, self.beat, WORD_BITS)
        if data != word:
            self.fail(f"ring {burst.ring} record {burst.index} beat {self.beat}: {data:#x}, expected {word:#x}")
        if int(dut.m_axi_wstrb.value) != 0xFF:
            self.fail("write strobes are not all set")
        last = int(dut.m_axi_wlast.value)
        if last != (self.beat == 7):
            self.fail(f"wlast {last} on beat {self.beat}")
        self.beat += 1
        if last:
            self.last_beats.append(self.cycle)
        if self.beat == 8:
            self.beat = 0
            self.expected_w.popleft()

    def check_events(self):
        dut = self.dut
        dropped = int(dut.ring_dropped.value)
        valid = int(dut.event_valid.value)
        if valid:
            event = int(dut.event_out.value)
            index = event & ((1 << SAMPLE_INDEX_W) - 1)
            detail = (event >> SAMPLE_INDEX_W) & ((1 << EVENT_DETAIL_W) - 1)
            kind = event >> (SAMPLE_INDEX_W + EVENT_DETAIL_W + 7)
            if kind != EV_RING_DROP or detail >= NUM_RINGS:
                self.fail(f"event type {kind} detail {detail}, expected RING_DROP of a ring")
            elif not self.event_held[detail]:
                self.fail(f"RING_DROP event of ring {detail} without a drop")
            elif int(dut.event_ready.value):
                self.events.append((detail, index))
                self.event_held[detail] = False
        for ring in range(NUM_RINGS):
            if dropped >> ring & 1 and not self.event_held[ring]:
                self.event_held[ring] = True

    # Waiting helpers
    async def wait_quiet(self, limit=20000):
        """Waits until every queued record was taken and every burst has its response."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            busy = any(self.queues) or any(value is not None for value in self.offered)
            if not busy and self.model.outstanding() == 0 and not self.expected_w:
                await ClockCycles(self.dut.clk, 4)
                return
        self.fail("the engine did not drain")

    def expected_memory(self):
        """Bytes the memory should hold: every burst the model issued, in order."""
        image = {}
        for burst in self.model.issued:
            if any(low <= burst.address < high for low, high in getattr(self.ram, "error_windows", [])):
                continue
            image[burst.address] = burst.record
        return image

    def check_memory(self, image=None):
        image = self.expected_memory() if image is None else image
        for address, record in image.items():
            if self.slave_kind == "ram":
                stored = self.ram.read(address % MEMORY_BYTES, RECORD_BYTES)
                if stored != record_bytes(record):
                    self.fail(f"memory at {address:#x} holds another record")
            else:
                words = [self.ram.memory.get(address + 8 * beat) for beat in range(8)]
                if words != [field(record, beat, WORD_BITS) for beat in range(8)]:
                    self.fail(f"memory at {address:#x} holds another record")

    def finish(self):
        if self.errors:
            shown = "\n".join(self.errors[:20])
            raise AssertionError(f"{len(self.errors)} mismatches, first ones:\n{shown}")

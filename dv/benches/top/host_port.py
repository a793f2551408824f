"""Cycle-level drivers and checkers for the AXI4-Lite slave and the AXI4 master at bk_top's pins."""

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from bk_model import regs

OKAY = 0
SLVERR = 2
FULL_STROBE = 0xF
LANES = 4

HEADER = regs.Header()


def as_int(value):
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


# Register rules

@dataclass
class Rule:
    kind: str
    mask: int = 0xFFFFFFFF
    reset: int = 0


class RegisterRules:
    """What a read or a write of any address answers, and what a write leaves behind.

    Kinds: rw (stored under its mask), epoch_period and slot_index (refused by their own rule), const
    (read only and fixed while the fe side is held in reset), reserved (reads 0, writes ignored),
    code (a code RAM word) and unmapped.
    """

    def __init__(self, slots):
        self.slots = slots
        self.registers = regs.register_map()
        self.by_address = {r.address: r for r in self.registers}
        self.reserved = set()
        for macro in ("BK_CFG_FIRST", "BK_CFG_SECOND"):
            self.reserved.add(HEADER.value(macro, 7))
        for entry in range(HEADER.value("BK_NUM_SEC_ENTRIES")):
            for word in (5, 6, 7):
                self.reserved.add(HEADER.value("BK_SEC_CHIPS", entry, word))
        first_spare = HEADER.value("BK_PARTNER", HEADER.value("BK_NUM_PARTNERS"))
        self.reserved.update(range(first_spare, 0x1600, 4))

    def rule(self, address):
        address &= ~3
        if address in self.reserved:
            return Rule("reserved")
        code_base = HEADER.value("BK_CODE_WORD", 0, 0)
        lane_bytes = HEADER.value("BK_CODE_WORD", 1, 0) - code_base
        if code_base <= address < code_base + LANES * lane_bytes:
            offset = (address - code_base) % lane_bytes
            return Rule("code") if offset < 4 * HEADER.value("BK_CODE_WORDS_PER_LANE") else Rule("unmapped")
        register = self.by_address.get(address)
        if register is None:
            return Rule("unmapped")
        if register.name == "EPOCH_PERIOD":
            return Rule("epoch_period", reset=register.reset)
        if register.name == "SLOT_STATUS_INDEX":
            return Rule("slot_index", mask=0x7F, reset=register.reset)
        if register.access == "RW":
            return Rule("rw", register.writable, register.reset)
        return Rule("const", reset=register.reset)

    def write(self, address, data, strobe, stored):
        """Response of a write and the value it leaves, given the value stored before it."""
        rule = self.rule(address)
        if rule.kind == "unmapped" or strobe != FULL_STROBE:
            return SLVERR, stored
        if rule.kind in ("rw", "code"):
            return OKAY, data & rule.mask
        if rule.kind == "epoch_period":
            outcome = regs.epoch_period_write(data)
            return (OKAY, outcome.stored) if outcome.accepted else (SLVERR, stored)
        if rule.kind == "slot_index":
            outcome = regs.slot_status_index_write(data, self.slots)
            return (OKAY, outcome.stored) if outcome.accepted else (SLVERR, stored)
        return OKAY, stored

    def read_response(self, address):
        return SLVERR if self.rule(address).kind == "unmapped" else OKAY

    def initial(self, address):
        rule = self.rule(address)
        return 0 if rule.kind in ("unmapped", "reserved") else rule.reset


# AXI4-Lite master at the pins

@dataclass
class Write:
    address: int
    data: int
    strobe: int = FULL_STROBE
    aw_at: int = 0
    w_at: int = 0
    aw_offer: int | None = None
    w_offer: int | None = None
    aw_cycle: int | None = None
    w_cycle: int | None = None
    b_first: int | None = None
    b_cycle: int | None = None
    bresp: int | None = None

    @property
    def present(self):
        """First cycle in which address and data were both offered."""
        return max(self.aw_offer, self.w_offer)


@dataclass
class Read:
    address: int
    ar_at: int = 0
    ar_offer: int | None = None
    ar_cycle: int | None = None
    r_first: int | None = None
    r_cycle: int | None = None
    rdata: int | None = None
    rresp: int | None = None


def always(_cycle):
    return True


class ReadyPattern:
    """bready or rready: random gaps, with now and then a hold low of many cycles."""

    def __init__(self, rng, high=0.6, hold_chance=0.02, hold=(20, 90)):
        self.rng = rng
        self.high = high
        self.hold_chance = hold_chance
        self.hold = hold
        self.low_until = -1

    def __call__(self, cycle):
        if cycle < self.low_until:
            return False
        if self.rng.random() < self.hold_chance:
            self.low_until = cycle + self.rng.randint(*self.hold)
            return False
        return self.rng.random() < self.high


@dataclass
class PortLog:
    errors: list = field(default_factory=list)
    cycles: int = 0


class HostPort:
    """Drives AW, W, AR, B ready and R ready cycle by cycle and checks the slave's side of the protocol.

    Inputs are driven after each falling edge and everything is sampled in the read-only phase before
    the next rising edge, so a handshake belongs to the cycle in which it was sampled. A request is
    offered from its own cycle on (or once the one before it on that channel is taken) and held until
    taken, as AXI asks of a master.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0

    def idle(self):
        dut = self.dut
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0

    async def run(self, writes, reads, bready=always, rready=always, limit=100_000):
        dut = self.dut
        log = PortLog()
        next_aw = next_w = next_b = 0
        next_ar = next_r = 0
        held_b = held_r = None
        start = self.cycle
        driven = {}

        # Only changes are written, because every handle access costs more than the simulated cycle
        def drive(name, value):
            if driven.get(name) != value:
                getattr(dut, f"s_axil_{name}").value = value
                driven[name] = value

        while next_b < len(writes) or next_r < len(reads):
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if cycle - start > limit:
                log.errors.append(f"accesses not complete after {limit} cycles: {len(writes) - next_b} write and "
                                  f"{len(reads) - next_r} read responses missing")
                break

            # Requests and ready
            aw = writes[next_aw] if next_aw < len(writes) and cycle >= writes[next_aw].aw_at else None
            w = writes[next_w] if next_w < len(writes) and cycle >= writes[next_w].w_at else None
            ar = reads[next_ar] if next_ar < len(reads) and cycle >= reads[next_ar].ar_at else None
            b_ready = bool(bready(cycle))
            r_ready = bool(rready(cycle))
            drive("awvalid", int(aw is not None))
            if aw is not None:
                drive("awaddr", aw.address)
            drive("wvalid", int(w is not None))
            if w is not None:
                drive("wdata", w.data)
                drive("wstrb", w.strobe)
            drive("arvalid", int(ar is not None))
            if ar is not None:
                drive("araddr", ar.address)
            drive("bready", int(b_ready))
            drive("rready", int(r_ready))

            await ReadOnly()
            if aw is not None and aw.aw_offer is None:
                aw.aw_offer = cycle
            if w is not None and w.w_offer is None:
                w.w_offer = cycle
            if ar is not None and ar.ar_offer is None:
                ar.ar_offer = cycle

            # Write response
            bvalid = int(dut.s_axil_bvalid.value)
            if held_b is not None and (not bvalid or as_int(dut.s_axil_bresp.value) != held_b):
                log.errors.append(f"cycle {cycle}: write response changed or dropped before bready")
            held_b = None
            if bvalid:
                bresp = as_int(dut.s_axil_bresp.value)
                accepted = min(next_aw, next_w)
                if next_b >= accepted:
                    log.errors.append(f"cycle {cycle}: bvalid with no write taken on both AW and W "
                                      f"({next_b} answered)")
                elif writes[next_b].b_first is None:
                    writes[next_b].b_first = cycle
                if b_ready and next_b < len(writes):
                    writes[next_b].bresp = bresp
                    writes[next_b].b_cycle = cycle
                    next_b += 1
                elif not b_ready:
                    held_b = bresp

            # Read response
            rvalid = int(dut.s_axil_rvalid.value)
            if held_r is not None and (not rvalid or (as_int(dut.s_axil_rdata.value),
                                                      as_int(dut.s_axil_rresp.value)) != held_r):
                log.errors.append(f"cycle {cycle}: read response changed or dropped before rready")
            held_r = None
            if rvalid:
                response = (as_int(dut.s_axil_rdata.value), as_int(dut.s_axil_rresp.value))
                if next_r >= next_ar:
                    log.errors.append(f"cycle {cycle}: rvalid with no read taken ({next_r} answered)")
                elif reads[next_r].r_first is None:
                    reads[next_r].r_first = cycle
                if r_ready and next_r < len(reads):
                    reads[next_r].rdata, reads[next_r].rresp = response
                    reads[next_r].r_cycle = cycle
                    next_r += 1
                elif not r_ready:
                    held_r = response

            # Address and data handshakes, after the responses so that a response never answers a
            # request taken in its own cycle
            if aw is not None and int(dut.s_axil_awready.value):
                aw.aw_cycle = cycle
                next_aw += 1
            if w is not None and int(dut.s_axil_wready.value):
                w.w_cycle = cycle
                next_w += 1
            if ar is not None and int(dut.s_axil_arready.value):
                ar.ar_cycle = cycle
                next_ar += 1

        await FallingEdge(dut.clk)
        self.idle()
        log.cycles = self.cycle - start
        return log

    async def read(self, address):
        access = Read(address, self.cycle + 1)
        log = await self.run([], [access])
        assert not log.errors, log.errors
        return access.rdata, access.rresp

    async def write(self, address, data, strobe=FULL_STROBE):
        access = Write(address, data, strobe, self.cycle + 1, self.cycle + 1)
        log = await self.run([access], [])
        assert not log.errors, log.errors
        return access.bresp


def check_order_rules(writes, reads, rules, stored, errors, strict=True):
    """Responses and read data against the register rules, for accesses that may overlap in time.

    Writes act one at a time in the order they were issued. A write acts somewhere between the cycle
    its address and data are both offered and its response, so a read may see any write of its address
    that overlaps its own span from offer to response. With strict set, a read offered in or after the
    cycle a write had address and data both offered must see that write, because a write and a read
    that wait together are performed write first. That part is applied only where every earlier write
    had been answered by then, as nothing orders a read against a write that waits behind another
    one's response. stored holds the values before the run and is brought up to date.
    """
    before_run = dict(stored)
    afters = []
    for write in writes:
        before = stored.get(write.address & ~3, rules.initial(write.address))
        response, after = rules.write(write.address, write.data, write.strobe, before)
        stored[write.address & ~3] = after
        afters.append(after)
        if write.bresp != response:
            errors.append(f"write 0x{write.address:05x} <- 0x{write.data:08x} strobe {write.strobe:x}: bresp "
                          f"{write.bresp}, expected {response}")
    if any(write.b_first is None for write in writes) or any(read.r_first is None for read in reads):
        errors.append("some accesses got no response, so read data is not checked")
        return

    for read in reads:
        address = read.address & ~3
        expected_resp = rules.read_response(address)
        if rules.rule(address).kind in ("unmapped", "reserved"):
            candidates = [0]
        else:
            value = before_run.get(address, rules.initial(address))
            overlapping = []
            for number, write in enumerate(writes):
                if write.address & ~3 != address:
                    continue
                if write.b_first < read.ar_offer:
                    value = afters[number]
                elif write.present <= read.r_first:
                    overlapping.append(number)
            candidates = [value] + [afters[number] for number in overlapping]
            if strict:
                for position, number in enumerate(overlapping):
                    write = writes[number]
                    alone = all(earlier.b_cycle < write.present for earlier in writes[:number])
                    if write.present <= read.ar_offer and alone:
                        candidates = [value] + [afters[n] for n in overlapping]
                        candidates = candidates[position + 1:]
        if read.rresp != expected_resp or read.rdata not in candidates:
            shown = " or ".join(f"0x{value:08x}" for value in candidates)
            errors.append(f"read 0x{address:05x} offered in cycle {read.ar_offer}, answered in {read.r_first}: "
                          f"0x{read.rdata:08x} resp {read.rresp}, expected {shown} resp {expected_resp}")


# AXI4 master monitor

@dataclass
class Burst:
    fields: dict
    offer: int
    taken: int | None = None
    beats: int = 0
    response: int | None = None


class DmaMonitor:
    """Watches the AXI4 write master cycle by cycle.

    Every burst is eight beats with wlast on the eighth only and all strobes set, AW and W hold their
    values while they wait, a beat is offered only once its burst's address has been offered, beats are
    offered in every cycle in which an offered address still has beats left (they never wait for
    AWREADY), and no more than four bursts are outstanding.
    """

    AW_NAMES = ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot")
    LIMIT = 4

    def __init__(self, dut, core_ps):
        self.dut = dut
        self.core_ps = core_ps
        self.bursts = []
        self.errors = []
        self.cycle = 0
        self.beats_done = 0
        self.responses = []
        self.most_outstanding = 0
        self.aw_waits = 0
        self.beats_while_aw_waits = 0
        self.task = cocotb.start_soon(self._run())

    def _error(self, text):
        if len(self.errors) < 50:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def _quiet(self):
        return not any(int(getattr(self.dut, f"m_axi_{name}").value) for name in ("awvalid", "wvalid", "bvalid"))

    async def _run(self):
        dut = self.dut
        held_aw = held_w = None
        accepted = 0
        while True:
            settled = len(self.responses) == accepted and self.beats_done == 8 * len(self.bursts)
            if settled and held_aw is None and held_w is None and self._quiet():
                # Nothing in flight, so sleep until the master moves
                await First(RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.m_axi_wvalid),
                            RisingEdge(dut.m_axi_bvalid))
            else:
                await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle = int(get_sim_time("ps")) // self.core_ps
            if not int(dut.rst_n.value):
                held_aw = held_w = None
                continue

            # Address channel
            awvalid = int(dut.m_axi_awvalid.value)
            if held_aw is not None:
                now = {name: as_int(getattr(dut, f"m_axi_{name}").value) for name in self.AW_NAMES} \
                    if awvalid else None
                if now != held_aw.fields:
                    self._error(f"AW changed or dropped while waiting: {held_aw.fields} then {now}")
            if awvalid:
                if held_aw is None:
                    beat = {name: as_int(getattr(dut, f"m_axi_{name}").value) for name in self.AW_NAMES}
                    held_aw = Burst(beat, self.cycle)
                    self.bursts.append(held_aw)
                if int(dut.m_axi_awready.value):
                    held_aw.taken = self.cycle
                    accepted += 1
                    held_aw = None
                else:
                    self.aw_waits += 1

            # Data channel
            wvalid = int(dut.m_axi_wvalid.value)
            offered = len(self.bursts)
            owed = offered * 8 - self.beats_done
            if wvalid:
                if owed <= 0:
                    self._error("W beat offered before its burst's address")
                now = (as_int(dut.m_axi_wdata.value), as_int(dut.m_axi_wstrb.value), int(dut.m_axi_wlast.value))
                if held_w is not None and now != held_w:
                    self._error(f"W changed while waiting: {held_w} then {now}")
                last = self.beats_done % 8 == 7
                if now[2] != int(last):
                    self._error(f"wlast {now[2]} on beat {self.beats_done % 8} of a burst")
                if now[1] != 0xFF:
                    self._error(f"wstrb 0x{now[1]:02x}")
                if int(dut.m_axi_wready.value):
                    self.beats_done += 1
                    if held_aw is not None:
                        self.beats_while_aw_waits += 1
                    held_w = None
                else:
                    held_w = now
            else:
                if held_w is not None:
                    self._error("wvalid dropped before wready")
                    held_w = None
                if owed > 0:
                    self._error(f"no W beat offered while {owed} beats of offered addresses are left")

            # Responses and the outstanding count
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.responses.append(self.cycle)
            outstanding = accepted - len(self.responses)
            self.most_outstanding = max(self.most_outstanding, outstanding)
            if outstanding > self.LIMIT:
                self._error(f"{outstanding} bursts outstanding")

    def stop(self):
        self.task.cancel()


def pause_pattern(rng, chance, long_chance=0.0, long=(30, 60)):
    """Pause generator for a cocotbext-axi channel: random pauses with now and then a long one."""
    while True:
        if long_chance and rng.random() < long_chance:
            for _ in range(rng.randint(*long)):
                yield True
        yield rng.random() < chance


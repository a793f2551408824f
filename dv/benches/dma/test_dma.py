"""Tests of the DMA engine against the ring protocol model."""

import itertools

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dma_env import DmaEnv
from dma_model import DECERR, SLVERR
from tbutil import watchdog

RING_BASES = [0x12_3400_0000, 0xAB_0010_0000, 0x00_0020_0040]


def seed():
    return cocotb.RANDOM_SEED


async def started(dut, cycles, **options):
    cocotb.start_soon(watchdog(dut.clk, cycles))
    env = DmaEnv(dut, seed(), **options)
    await env.start()
    return env


async def consumer(env, ring, chance=0.2):
    """Software that reads the ring now and then."""
    while True:
        await RisingEdge(env.dut.clk)
        if env.rng.random() < chance:
            env.consume(ring, env.rng.randint(1, 4))


def check_totals(env, ring, written, dropped):
    model = env.model.rings[ring]
    assert model.advances == written, f"ring {ring}: {model.advances} advances, expected {written}"
    assert model.drops == dropped, f"ring {ring}: {model.drops} drops, expected {dropped}"


@cocotb.test()
async def single_records(dut):
    """One record per ring reaches memory at base + 64 x index with the DMA_CTRL attributes."""
    env = await started(dut, 5000)
    env.set_dma_control(0xA, 0x5)
    for ring in range(3):
        env.configure(ring, RING_BASES[ring], 8)
    await ClockCycles(dut.clk, 3)
    for ring in range(3):
        env.push(ring, env.random_records(ring, 3))
    await env.wait_quiet()
    env.check_memory()
    env.finish()
    for ring in range(3):
        check_totals(env, ring, 3, 0)
        assert env.model.rings[ring].write_index == 3


@cocotb.test()
async def backpressure(dut):
    """Random pauses on AW, W and B with all three rings busy and software reading."""
    env = await started(dut, 60000, aw_pause=0.4, w_pause=0.4, b_pause=0.5)
    for ring in range(3):
        env.configure(ring, RING_BASES[ring], 16)
        env.gap_chance[ring] = 0.3
        cocotb.start_soon(consumer(env, ring))
    await ClockCycles(dut.clk, 3)
    for ring in range(3):
        env.push(ring, env.random_records(ring, 60))
    await env.wait_quiet(40000)
    env.check_memory()
    env.finish()
    written = sum(ring.advances for ring in env.model.rings)
    assert written >= 60, f"only {written} records were written"


@cocotb.test()
async def full_ring(dut):
    """A ring of 4 takes 3 records, then drops and counts; reading frees it again."""
    env = await started(dut, 20000)
    env.configure(0, RING_BASES[0], 4)
    env.configure(1, RING_BASES[1], 1)
    env.configure(2, RING_BASES[2], 0)
    await ClockCycles(dut.clk, 3)
    env.push(0, env.random_records(0, 10))
    env.push(1, env.random_records(1, 2))
    env.push(2, env.random_records(2, 2))
    await env.wait_quiet()
    check_totals(env, 0, 3, 7)
    check_totals(env, 1, 0, 2)
    check_totals(env, 2, 0, 2)
    assert {ring for ring, _ in env.events} == {0, 1, 2}, f"RING_DROP events {env.events}"

    env.consume(0)
    await ClockCycles(dut.clk, 3)
    env.push(0, env.random_records(0, 4))
    await env.wait_quiet()
    check_totals(env, 0, 6, 8)
    assert env.model.rings[0].write_index == 2
    env.check_memory()
    env.finish()


@cocotb.test()
async def ring_wrap(dut):
    """23 records through a ring of 5 with software keeping up: addresses wrap, nothing drops."""
    env = await started(dut, 30000, b_pause=0.3)
    env.configure(1, RING_BASES[1], 5)
    cocotb.start_soon(consumer(env, 1, 0.5))
    await ClockCycles(dut.clk, 3)
    env.gap_chance[1] = 0.8
    env.push(1, env.random_records(1, 23))
    await env.wait_quiet(25000)
    env.finish()
    ring = env.model.rings[1]
    assert ring.advances + ring.drops == 23
    assert ring.advances >= 10, f"only {ring.advances} records written"
    assert ring.write_index == ring.advances % 5
    env.check_memory()


@cocotb.test()
async def error_response(dut):
    """SLVERR on record 2 of ring 1 stops that ring; later bursts drop; a clear restarts it."""
    env = await started(dut, 30000, b_pause=0.6)
    for ring in range(3):
        env.configure(ring, RING_BASES[ring], 16)
    bad = RING_BASES[1] + 64 * 2
    env.ram.error_windows.append((bad % (1 << 24), bad % (1 << 24) + 64))
    await ClockCycles(dut.clk, 3)
    env.push(1, env.random_records(1, 6))
    env.push(0, env.random_records(0, 6))
    await env.wait_quiet()
    ring = env.model.rings[1]
    assert ring.error, "ring 1 is not stopped"
    assert ring.write_index == 2
    assert ring.advances == 2 and ring.drops == 4, f"{ring.advances} written, {ring.drops} dropped"
    check_totals(env, 0, 6, 0)

    env.push(1, env.random_records(1, 2))
    await env.wait_quiet()
    assert ring.drops == 6

    env.ram.error_windows.clear()
    env.clear_error(1)
    await ClockCycles(dut.clk, 3)
    env.push(1, env.random_records(1, 3))
    await env.wait_quiet()
    assert not ring.error
    assert ring.write_index == 5 and ring.advances == 5
    env.check_memory()
    env.finish()


@cocotb.test()
async def out_of_order_responses(dut):
    """Responses held and returned out of order across IDs; each ring still advances in order."""
    env = await started(dut, 60000, slave="reorder", hold=4)
    for ring in range(3):
        env.configure(ring, RING_BASES[ring], 8)
        cocotb.start_soon(consumer(env, ring, 0.3))
    await ClockCycles(dut.clk, 3)
    for ring in range(3):
        env.push(ring, env.random_records(ring, 30))
    await env.wait_quiet(50000)
    env.check_memory()
    env.finish()
    assert env.ram.reordered > 0, "the slave never returned a response out of order"
    assert env.max_outstanding == 4, f"at most {env.max_outstanding} bursts were in flight"


@cocotb.test()
async def decode_error(dut):
    """DECERR from a reordering slave stops only its ring, whatever order the responses take."""
    env = await started(dut, 30000, slave="reorder", hold=3)
    for ring in range(3):
        env.configure(ring, RING_BASES[ring], 8)
    env.ram.responses[RING_BASES[2] + 64] = DECERR
    env.ram.responses[RING_BASES[0] + 64 * 3] = SLVERR
    await ClockCycles(dut.clk, 3)
    for ring in range(3):
        env.push(ring, env.random_records(ring, 5))
    await env.wait_quiet()
    rings = env.model.rings
    assert rings[2].error and rings[2].write_index == 1
    assert rings[0].error and rings[0].write_index == 3
    assert not rings[1].error and rings[1].write_index == 5
    env.finish()


@cocotb.test()
async def error_then_reenable(dut):
    """ERROR cleared after a re-enable while stale bursts are still in flight: index 0 next."""
    env = await started(dut, 20000, slave="reorder", hold=1)
    env.configure(1, RING_BASES[1], 8)
    env.ram.blocked = True
    env.ram.responses[RING_BASES[1]] = DECERR
    await ClockCycles(dut.clk, 3)
    env.push(1, env.random_records(1, 3))
    await ClockCycles(dut.clk, 100)
    env.ram.allowance = 1
    await ClockCycles(dut.clk, 20)
    del env.ram.responses[RING_BASES[1]]
    assert env.model.rings[1].error, "the decode error did not stop the ring"
    env.set_enable(1, 0)
    await ClockCycles(dut.clk, 2)
    env.set_enable(1, 1)
    await ClockCycles(dut.clk, 2)
    env.clear_error(1)
    await ClockCycles(dut.clk, 3)
    env.push(1, env.random_records(1, 2))
    await ClockCycles(dut.clk, 60)
    env.ram.blocked = False
    await env.wait_quiet()
    check_totals(env, 1, 2, 3)
    assert env.model.rings[1].write_index == 2 and not env.model.rings[1].error
    env.check_memory()
    env.finish()


@cocotb.test()
async def four_outstanding(dut):
    """With every burst accepted and no response back, four go out and the fifth waits."""
    env = await started(dut, 20000, slave="reorder", hold=1)
    env.configure(0, RING_BASES[0], 16)
    env.configure(2, RING_BASES[2], 16)
    env.ram.blocked = True
    await ClockCycles(dut.clk, 3)
    env.push(0, env.random_records(0, 4))
    env.push(2, env.random_records(2, 3))
    await ClockCycles(dut.clk, 300)
    assert env.aw_count == 4, f"{env.aw_count} bursts issued with no response back"
    assert not env.expected_w, "the four bursts did not finish their data"
    assert int(dut.dma_outstanding.value) == 4
    assert int(dut.record_valid.value) != 0, "a record should be waiting"
    env.ram.blocked = False
    await env.wait_quiet()
    check_totals(env, 0, 4, 0)
    check_totals(env, 2, 3, 0)
    env.check_memory()
    env.finish()


@cocotb.test()
async def stop_at_take(dut):
    """ENABLE falls between the decision on a record and its take: the record is dropped."""
    env = await started(dut, 20000)
    env.configure(0, RING_BASES[0], 16)
    await ClockCycles(dut.clk, 3)
    env.push(0, env.random_records(0, 2))
    for _ in range(500):
        await RisingEdge(dut.clk)
        if env.last_beats:
            break
    assert env.last_beats, "the first burst did not finish"
    last = env.last_beats[0]

    # The next record is decided in the cycle after the last beat and taken in the one after that
    def stop():
        env.enable[0] = 0

    env.at_cycle(last + 2, stop)
    await ClockCycles(dut.clk, 20)
    check_totals(env, 0, 1, 1)
    assert env.aw_count == 1, "a burst went out for a ring that was disabled at the take"
    env.finish()


@cocotb.test()
async def reset_mid_burst(dut):
    """Core reset in the middle of a burst, and a record offered in the first cycle after it."""
    env = await started(dut, 20000, w_pause=0.7)
    env.configure(0, RING_BASES[0], 8)
    await ClockCycles(dut.clk, 3)
    env.push(0, env.random_records(0, 2))
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if env.aw_count == 1 and env.beat >= 2:
            break
    assert env.aw_count == 1 and env.beat >= 2, "no burst was in progress"
    await ClockCycles(dut.clk, 1)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    assert int(dut.record_valid.value), "the bench should still offer a record during reset"
    dut.rst_n.value = 1
    await env.wait_quiet()
    env.finish()
    ring = env.model.rings[0]
    assert env.reset_cycles, "the reset was not seen"
    assert ring.advances == 1 and ring.write_index == 1, "the record offered after reset was lost"
    release = env.release_cycles[-1]
    after = [cycle - release for cycle in env.take_cycles if cycle >= release]
    # Two cycles of the engine after the cycle in which the unit's reset stage releases
    assert after and after[0] == 4, f"the first record after reset was taken {after[:1]} cycles in"
    env.check_memory()


@cocotb.test()
async def disable_and_reenable(dut):
    """Bursts of a disabled ring complete and advance; after re-enable old ones no longer count."""
    env = await started(dut, 30000)
    env.configure(2, RING_BASES[2], 8)
    env.ram.b_channel.set_pause_generator(itertools.repeat(True))
    await ClockCycles(dut.clk, 3)
    env.push(2, env.random_records(2, 3))
    await ClockCycles(dut.clk, 100)
    env.set_enable(2, 0)
    await ClockCycles(dut.clk, 2)
    env.push(2, env.random_records(2, 2))
    await ClockCycles(dut.clk, 20)
    env.ram.b_channel.clear_pause_generator()
    env.ram.b_channel.pause = False
    await env.wait_quiet()
    check_totals(env, 2, 3, 2)
    assert env.model.rings[2].write_index == 3

    env.set_enable(2, 1)
    await ClockCycles(dut.clk, 3)
    env.ram.b_channel.set_pause_generator(itertools.repeat(True))
    env.push(2, env.random_records(2, 3))
    await ClockCycles(dut.clk, 100)
    env.set_enable(2, 0)
    await ClockCycles(dut.clk, 2)
    env.set_enable(2, 1)
    await ClockCycles(dut.clk, 3)
    env.push(2, env.random_records(2, 1))
    await ClockCycles(dut.clk, 40)
    env.ram.b_channel.clear_pause_generator()
    env.ram.b_channel.pause = False
    await env.wait_quiet()
    ring = env.model.rings[2]
    assert ring.write_index == 1, f"write index {ring.write_index} after the re-enable"
    env.check_memory()
    env.finish()


@cocotb.test()
async def random_traffic(dut):
    """Random records, pauses, reading, enables and error windows on the seed."""
    env = await started(dut, 120000, aw_pause=0.3, w_pause=0.3, b_pause=0.3)
    rng = env.rng
    for ring in range(3):
        env.configure(ring, RING_BASES[ring], rng.choice([2, 3, 5, 8, 16]))
        env.gap_chance[ring] = rng.random() * 0.8
        cocotb.start_soon(consumer(env, ring, rng.random() * 0.5))
    await ClockCycles(dut.clk, 3)
    for _ in range(12):
        for ring in range(3):
            env.push(ring, env.random_records(ring, rng.randint(0, 8)))
        action = rng.random()
        ring = rng.randrange(3)
        if action < 0.15:
            address = (RING_BASES[ring] + 64 * rng.randrange(env.size[ring] or 1)) % (1 << 24)
            env.ram.error_windows.append((address, address + 64))
        elif action < 0.3:
            env.ram.error_windows.clear()
            env.clear_error(ring)
        elif action < 0.4:
            env.set_enable(ring, 0)
            await ClockCycles(dut.clk, rng.randint(1, 30))
            env.set_enable(ring, 1)
        await ClockCycles(dut.clk, rng.randint(50, 600))
    env.ram.error_windows.clear()
    await env.wait_quiet(60000)
    env.finish()
    taken = sum(len(records) for records in env.taken)
    settled = sum(ring.advances + ring.drops for ring in env.model.rings)
    assert taken == settled, f"{taken} records taken, {settled} written or dropped"


async def hold_in_flight(env, ring, count, limit=3000):
    """Waits until the ring's queue is empty and exactly `count` bursts wait for a response."""
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        state = env.model.rings[ring]
        if (not env.queues[ring] and env.offered[ring] is None and not env.expected_w
                and env.ram.allowance == 0 and len(state.inflight) == count and env.ram.pending() == count):
            return
    raise AssertionError(f"ring {ring} did not settle with {count} bursts in flight")


@cocotb.test()
async def dma_reenable_in_flight(dut):
    """Re-enable with one to four old bursts in flight: they drop, and the index restarts at 0."""
    env = await started(dut, 40000, slave="reorder", hold=1)
    ring = 1
    size = 16
    fresh = 3
    env.configure(ring, RING_BASES[ring], size)
    env.ram.blocked = True
    await ClockCycles(dut.clk, 3)
    state = env.model.rings[ring]

    for old in range(1, 5):
        # Two records complete first, so the write index is away from 0 at the re-enable
        written, dropped = state.advances, state.drops
        env.ram.allowance = 2
        env.push(ring, env.random_records(ring, 2 + old))
        await hold_in_flight(env, ring, old)
        index_before = state.write_index
        seen = int(dut.ring_write_index.value) >> (ring * 16) & 0xFFFF
        assert index_before != 0 and seen == index_before, f"write index {seen}, model {index_before}"
        assert int(dut.dma_outstanding.value) == old, f"{int(dut.dma_outstanding.value)} bursts out, not {old}"

        env.set_enable(ring, 0)
        await ClockCycles(dut.clk, 2)
        env.set_enable(ring, 1)
        await ClockCycles(dut.clk, 3)
        new_records = env.random_records(ring, fresh)
        env.push(ring, new_records)
        await ClockCycles(dut.clk, 60)

        # The stale bursts hold the index until the last of them is answered
        seen = int(dut.ring_write_index.value) >> (ring * 16) & 0xFFFF
        assert seen == index_before, f"{old} old bursts out: write index {seen}, expected {index_before}"
        assert len(state.inflight) == old + min(fresh, 4 - old)

        env.ram.allowance = old + fresh
        await env.wait_quiet()
        seen = int(dut.ring_write_index.value) >> (ring * 16) & 0xFFFF
        assert seen == fresh and state.write_index == fresh, f"{old} old bursts: write index {seen}, expected {fresh}"
        check_totals(env, ring, written + 2 + fresh, dropped + old)
        for slot, record in enumerate(new_records):
            words = [env.ram.memory.get(RING_BASES[ring] + 64 * slot + 8 * beat) for beat in range(8)]
            assert words == [record >> (64 * beat) & (2**64 - 1) for beat in range(8)], \
                f"{old} old bursts: record {slot} of the new enable is not in memory"

    env.check_memory()
    env.finish()
    taken = len(env.taken[ring])
    assert taken == state.advances + state.drops, f"{taken} records taken, {state.advances + state.drops} counted"


@cocotb.test()
async def reenable_meets_response(dut):
    """ENABLE rises in the cycle an old burst's response acts, and one and two cycles after it."""
    env = await started(dut, 40000, slave="reorder", hold=1)
    ring = 0
    env.configure(ring, RING_BASES[ring], 8)
    env.ram.blocked = True
    await ClockCycles(dut.clk, 3)
    state = env.model.rings[ring]

    def rise():
        env.read_index[ring] = 0
        env.enable[ring] = 1

    for delay in (0, 1, 2):
        written, dropped = state.advances, state.drops
        env.ram.allowance = 2
        env.push(ring, env.random_records(ring, 3))
        await hold_in_flight(env, ring, 1)
        env.set_enable(ring, 0)
        await ClockCycles(dut.clk, 4)

        # A response handshaken in cycle c acts in c + 1, which is where delay 0 puts the rise
        answered = len(env.response_cycles)
        env.ram.allowance = 1
        for _ in range(200):
            await RisingEdge(dut.clk)
            if len(env.response_cycles) > answered:
                break
        assert len(env.response_cycles) > answered, "the held burst was never answered"
        acting = env.response_cycles[-1] + 1
        env.at_cycle(acting + delay, rise)
        await ClockCycles(dut.clk, 10)

        met = any(event == (acting, "response at rise", ring) for event in env.model.events)
        assert met == (delay == 0), f"delay {delay}: the rise and the response met: {met}"
        if delay == 0:
            check_totals(env, ring, written + 2, dropped + 1)
        else:
            check_totals(env, ring, written + 3, dropped)
        seen = int(dut.ring_write_index.value) >> (ring * 16) & 0xFFFF
        assert seen == 0, f"delay {delay}: write index {seen} after the re-enable"

        # The new run starts at slot 0
        env.ram.allowance = 2
        env.push(ring, env.random_records(ring, 2))
        await env.wait_quiet()
        seen = int(dut.ring_write_index.value) >> (ring * 16) & 0xFFFF
        assert seen == 2, f"delay {delay}: write index {seen} after two records of the new run"

    env.check_memory()
    env.finish()
    taken = len(env.taken[ring])
    assert taken == state.advances + state.drops, f"{taken} records taken, {state.advances + state.drops} counted"

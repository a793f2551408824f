"""Random ring traffic under the DMA ring ordering proof's properties, using the DMA bench's environment."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dma_env import DmaEnv
from tbutil import watchdog

RING_BASES = [0x12_3400_0000, 0xAB_0010_0000, 0x00_0020_0040]


async def reader(env, ring, chance):
    """Software that reads only what the current run has published, as the proof assumes."""
    books = env.dut.u_formal_checker.g_books[ring]
    while True:
        await RisingEdge(env.dut.clk)
        unread = int(books.unread.value)
        if unread and env.rng.random() < chance:
            env.consume(ring, min(unread, env.rng.randint(1, 4)))


async def run(dut, slave):
    cocotb.start_soon(watchdog(dut.clk, 60_000))
    env = DmaEnv(dut, cocotb.RANDOM_SEED, slave=slave, aw_pause=0.3, w_pause=0.3, b_pause=0.3)
    await env.start()
    rng = env.rng
    for ring in range(3):
        env.configure(ring, RING_BASES[ring], rng.choice([2, 3, 5, 8]))
        env.gap_chance[ring] = rng.random() * 0.5
        cocotb.start_soon(reader(env, ring, rng.random() * 0.5 + 0.1))
    await ClockCycles(dut.clk, 3)
    for _ in range(10):
        for ring in range(3):
            env.push(ring, env.random_records(ring, rng.randint(1, 8)))
        await ClockCycles(dut.clk, rng.randint(100, 400))
    await env.wait_quiet(30_000)
    env.finish()
    return env


@cocotb.test()
async def memory_in_order(dut):
    """Three busy rings against a memory that pauses every channel."""
    env = await run(dut, "ram")
    assert sum(len(records) for records in env.taken) >= 30, "too few records went through the checker"


@cocotb.test()
async def responses_reordered(dut):
    """Three busy rings against a memory that answers out of order across IDs."""
    env = await run(dut, "reorder")
    assert sum(len(records) for records in env.taken) >= 30, "too few records went through the checker"


async def ring_idle(env, ring):
    books = env.dut.u_formal_checker
    while int(books.queue_count.value) >> (3 * ring) & 7 or int(books.response_acting.value) >> ring & 1:
        await RisingEdge(env.dut.clk)


@cocotb.test()
async def errors_and_restarts(dut):
    """Error responses with their restarts, and rings disabled and enabled again once idle."""
    cocotb.start_soon(watchdog(dut.clk, 80_000))
    env = DmaEnv(dut, cocotb.RANDOM_SEED, slave="ram", aw_pause=0.2, w_pause=0.2, b_pause=0.2)
    await env.start()
    rng = env.rng
    for ring in range(3):
        env.configure(ring, RING_BASES[ring], rng.choice([2, 3, 5]))
        cocotb.start_soon(reader(env, ring, 0.3))
    await ClockCycles(dut.clk, 3)
    for _ in range(12):
        for ring in range(3):
            env.push(ring, env.random_records(ring, rng.randint(1, 6)))
        ring = rng.randrange(3)
        action = rng.random()
        if action < 0.4:
            address = (RING_BASES[ring] + 64 * rng.randrange(env.size[ring])) % (1 << 24)
            env.ram.error_windows.append((address, address + 64))
        elif action < 0.7:
            env.ram.error_windows.clear()
            env.clear_error(ring)
        else:
            env.set_enable(ring, 0)
            await ring_idle(env, ring)
            await ClockCycles(dut.clk, 2)
            env.set_enable(ring, 1)
        await ClockCycles(dut.clk, rng.randint(100, 400))
    env.ram.error_windows.clear()
    for ring in range(3):
        env.clear_error(ring)
    await env.wait_quiet(30_000)
    env.finish()
    errors = sum(int(dut.ring_drop_count.value) >> (32 * ring) & 0xFFFF_FFFF for ring in range(3))
    assert errors > 0, "no record was dropped, so no error or restart was exercised"

"""bk_top at the product size: update latency with all 112 slots dumping on one sample."""

import cocotb

from chain_env import latency_test

SLOTS_PER_LANE = 28
FRAME_CYCLES = 28


@cocotb.test()
async def update_latency(dut):
    """All 112 slots dump on one sample; every update reaches bk_corr before its apply sample."""
    await latency_test(dut, "top_full", SLOTS_PER_LANE, FRAME_CYCLES, cocotb.RANDOM_SEED)


@cocotb.test()
async def update_latency_short(dut):
    """The same with one dump sample and a short lead, so that the full size runs in every CI pass."""
    await latency_test(dut, "top_full", SLOTS_PER_LANE, FRAME_CYCLES, cocotb.RANDOM_SEED, periods=1, lead=1500,
                        result="update_latency_short.txt")

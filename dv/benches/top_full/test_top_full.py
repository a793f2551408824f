"""bk_top at the product size: update latency with all 112 slots dumping on one sample."""

import cocotb

from chain_env import latency_test

SLOTS_PER_LANE = 28
FRAME_CYCLES = 28


@cocotb.test()
async def update_latency(dut):
    """All 112 slots dump on one sample; every update reaches bk_corr before its apply sample."""
    await latency_test(dut, "top_full", SLOTS_PER_LANE, FRAME_CYCLES, cocotb.RANDOM_SEED)

"""Correlator scenarios rerun with the lane entry checkers bound in, each checked for what it exercised."""

import cocotb

import test_corr
from harness import LANES


def counts(dut):
    totals = {"updates": 0, "stale": 0, "restarts": 0, "pairs": 0}
    for number in range(LANES):
        books = dut.g_lane[number].u_lane.u_formal_checker
        totals["updates"] += int(books.updates_applied.value)
        totals["stale"] += int(books.stale_dropped.value)
        totals["restarts"] += int(books.restarts_applied.value)
        totals["pairs"] += int(books.pairs_applied.value)
    dut._log.info(f"checked: {totals}")
    return totals


@cocotb.test()
async def entries_random(dut):
    """Random singles and pairs with loop updates and restarts."""
    await test_corr.corr_random.func(dut)
    seen = counts(dut)
    assert seen["updates"] >= 30 and seen["restarts"] >= 8, f"too little was checked: {seen}"


@cocotb.test()
async def entries_update_after_restart(dut):
    """Updates stored before a restart are dropped, never applied."""
    await test_corr.corr_update_after_restart.func(dut)
    seen = counts(dut)
    assert seen["stale"] >= 1, f"no stale update was checked: {seen}"


@cocotb.test()
async def entries_pair_commit_offsets(dut):
    """Pair commits at every cycle offset around the dumps."""
    await test_corr.corr_pair_commit_offsets.func(dut)
    seen = counts(dut)
    assert seen["pairs"] >= 20, f"only {seen['pairs']} pair commits were checked"

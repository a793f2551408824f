"""Tests of the measurement unit against the record and epoch model."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from meas_env import MeasEnv
from meas_model import INDEX_MASK, ROLE_MASTER, ROLE_OFF, ROLE_SINGLE, ROLE_SLAVE
from tbutil import watchdog

FRAME = 16
PERIOD = 1024


def seed():
    return cocotb.RANDOM_SEED


async def started(dut, cycles, roles=None):
    cocotb.start_soon(watchdog(dut.clk, cycles))
    env = MeasEnv(dut, seed(), roles)
    await env.start()
    return env


async def until_index(env, index, limit=200000):
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        if int(env.dut.sample_index.value) >= index:
            return
    raise AssertionError(f"sample {index} was not reached")


def finish(env, records=None):
    env.check_builds()
    taken, skipped = env.check_epochs()
    if records is None:
        records = sum(len(build.records) for build in env.builds)
    env.check_counters(len(taken), len(skipped), records)
    env.check_skip_events(skipped)
    last = int(env.dut.epoch_last.value)
    if taken and last != taken[-1]:
        env.fail(f"epoch_last {last}, expected {taken[-1]}")
    env.finish()
    return taken, skipped


@cocotb.test()
async def epochs_and_records(dut):
    """Four epochs of mixed singles, pairs and OFF slots with back-pressure on every port."""
    env = await started(dut, 90000)
    env.set_epochs(next_value=400, period=PERIOD, enable=1)
    await env.wait_for_builds(4, 85000)
    taken, _ = finish(env)
    assert taken == [400 + k * PERIOD for k in range(len(taken))] and len(taken) >= 4
    slaves = [slot for slot, role in env.plan.roles.items() if role == ROLE_SLAVE]
    assert slaves, "the slot plan has no pair"
    assert any(build.verdict for build in env.builds), "no epoch had a between-band slip"


@cocotb.test()
async def every_role(dut):
    """A fixed plan with every role and a slave at the last slot; all slaves flagged by the check."""
    roles = {slot: ROLE_SINGLE for slot in range(16)}
    roles.update({0: ROLE_OFF, 2: ROLE_MASTER, 3: ROLE_SLAVE, 7: ROLE_OFF, 14: ROLE_MASTER,
                  15: ROLE_SLAVE, 8: ROLE_MASTER, 9: ROLE_SLAVE})
    env = await started(dut, 40000, roles)
    env.slip_chance = 1.0
    env.set_epochs(next_value=200, period=1500, enable=1)
    await env.wait_for_builds(2, 38000)
    finish(env)


@cocotb.test()
async def skipped_epoch(dut):
    """Records held back past the next epoch: that epoch is skipped, counted and reported."""
    env = await started(dut, 80000)
    env.record_hold = True
    env.event_ready_chance = 0.3
    env.set_epochs(next_value=300, period=PERIOD, enable=1)
    await until_index(env, 300 + PERIOD + 100)
    env.record_hold = False
    await env.wait_for_builds(2, 60000)
    taken, skipped = finish(env)
    assert skipped == [300 + PERIOD], f"skipped {skipped}"
    assert taken[:2] == [300, 300 + 2 * PERIOD], f"taken {taken}"


@cocotb.test()
async def skip_on_last_record(dut):
    """Only the last record of an epoch waits past the next epoch, which is still skipped."""
    env = await started(dut, 80000)
    env.hold_last_record = True
    env.set_epochs(next_value=300, period=PERIOD, enable=1)
    await until_index(env, 300 + PERIOD + 100)
    env.hold_last_record = False
    await env.wait_for_builds(2, 60000)
    taken, skipped = finish(env)
    assert skipped == [300 + PERIOD], f"skipped {skipped}"
    assert taken[:2] == [300, 300 + 2 * PERIOD], f"taken {taken}"


@cocotb.test()
async def passed_next_and_period_change(dut):
    """NEXT already passed at enable, a period change, and a reload at the next enable."""
    env = await started(dut, 120000)
    env.load_index(3000)
    await until_index(env, 3000)
    env.set_epochs(next_value=100, period=1100, enable=1)
    await ClockCycles(dut.clk, 2)
    first = 100 + 1100 * 3
    await env.wait_for_builds(1, 30000)
    env.set_epochs(period=1500)
    await env.wait_for_builds(3, 60000)
    taken = [build.epoch for build in env.builds]
    assert taken[:3] == [first, first + 1100, first + 2600], f"epochs {taken}"

    env.set_epochs(enable=0)
    await ClockCycles(dut.clk, 4 * FRAME)
    index = int(dut.sample_index.value)
    env.set_epochs(next_value=index + 2000, period=PERIOD, enable=1)
    await env.wait_for_builds(4, 40000)
    finish(env)
    assert env.builds[3].epoch == index + 2000


@cocotb.test()
async def index_wrap(dut):
    """Epochs, builds and lock times across the wrap of the 48-bit sample index."""
    env = await started(dut, 90000)
    start = (1 << 48) - 2000
    env.load_index(start)
    await ClockCycles(dut.clk, 2 * FRAME)
    env.set_epochs(next_value=(1 << 48) - 1500, period=PERIOD, enable=1)
    await env.wait_for_builds(3, 60000)
    taken, _ = finish(env)
    expected = [((1 << 48) - 1500 + k * PERIOD) & INDEX_MASK for k in range(3)]
    assert taken[:3] == expected, f"epochs {taken}"


@cocotb.test()
async def no_active_slot(dut):
    """Every slot OFF: epochs are taken and counted, no record is written."""
    env = await started(dut, 40000, {slot: ROLE_OFF for slot in range(16)})
    env.set_epochs(next_value=150, period=PERIOD, enable=1)
    await env.wait_for_builds(2, 38000)
    taken, _ = finish(env, records=0)
    assert len(taken) >= 2


@cocotb.test()
async def reset_mid_build(dut):
    """Core reset while records are being written; the unit starts over cleanly."""
    env = await started(dut, 80000)
    env.record_ready_chance = 0.05
    env.set_epochs(next_value=400, period=PERIOD, enable=1)
    for _ in range(40000):
        await RisingEdge(dut.clk)
        if env.builds and env.builds[0].records:
            break
    assert env.builds and env.builds[0].records, "no record came out before the reset"
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    env.record_ready_chance = 0.5
    await env.wait_for_builds(2, 60000)
    finish(env)
    assert env.reset_seen == 1
    assert [build.epoch for build in env.builds][:2] == [400, 400 + PERIOD]


def record_marks(value):
    """VALID and SLIP of a record port value."""
    word = (value >> (64 * 7)) & ((1 << 64) - 1)
    return word & 1, (word >> 1) & 1


@cocotb.test()
async def meas_mark_rule(dut):
    """Restarted and slipped slots beside clean ones in one epoch, then the same slots clean."""
    roles = {0: ROLE_SINGLE, 1: ROLE_SINGLE, 8: ROLE_SINGLE, 9: ROLE_OFF}
    for master in (2, 4, 6, 10, 12, 14):
        roles[master], roles[master + 1] = ROLE_MASTER, ROLE_SLAVE
    env = await started(dut, 60000, roles)
    plan = env.plan
    clean = {"valid": 1, "slip": 0, "state": 2}
    plan.status_fixed = {slot: dict(clean) for slot in roles}

    # Slot 1 and pair 2/3 restarted, slave 11 initialized alone, 7 and 8 slipped at their
    # dumps, 13 and 15 flagged by the between-band check
    plan.restarted = {1, 2, 3, 11}
    plan.status_fixed[7]["slip"] = 1
    plan.status_fixed[8]["slip"] = 1
    plan.verdict_slots = {13, 15}
    marks = {slot: (1, 0) for slot, role in roles.items() if role != ROLE_OFF}
    marks.update({1: (0, 0), 2: (0, 0), 3: (0, 1), 11: (0, 1), 7: (1, 1), 8: (1, 1), 13: (1, 1),
                  15: (1, 1)})

    env.set_epochs(next_value=200, period=1500, enable=1)
    await env.wait_for_builds(1, 25000)
    plan.restarted = set()
    plan.status_fixed = {slot: dict(clean) for slot in roles}
    plan.verdict_slots = set()
    await env.wait_for_builds(2, 30000)
    finish(env)

    first, second = env.builds[0], env.builds[1]
    active = sorted(marks)
    assert [slot for slot, _ in first.band] == [5, 7, 13, 15], f"band stream {first.band}"
    assert [slot for slot, _ in second.band] == [3, 5, 7, 11, 13, 15], f"band stream {second.band}"
    assert len(first.records) == len(active) == len(second.records)
    seen = {slot: record_marks(value) for slot, value in zip(active, first.records)}
    assert seen == marks, f"VALID and SLIP {seen}, expected {marks}"
    seen = {slot: record_marks(value) for slot, value in zip(active, second.records)}
    assert seen == {slot: (1, 0) for slot in active}, f"VALID and SLIP in the clean epoch {seen}"

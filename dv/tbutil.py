"""Start-up and watchdog helpers that every bench uses."""

from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Timer


async def start_from_random_state(dut, clocks, resets):
    """Parks the clocks low and puts the design into reset from its random power-up state.

    Call it first in every test. The simulator starts each input at a random value, and a clock that
    starts high can fire a clock edge, and every assertion on it, before the test drives anything. An
    asynchronous reset acts only on its falling edge here, so each reset is driven high and then low.
    The resets are left asserted, and the test must hold them through a rising edge of the core clock,
    at which a reset stage behind a synchronizer takes its reset level (dv/bk_reset_start.sv).
    """
    for name in clocks:
        getattr(dut, name).value = Immediate(0)
    for name in resets:
        getattr(dut, name).value = Immediate(1)
    await Timer(1, unit="ns")
    for name in resets:
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")


async def watchdog(clock, cycles, what="test"):
    """Fails the running test once `cycles` edges of `clock` have passed."""
    await ClockCycles(clock, cycles)
    raise AssertionError(f"watchdog: {what} still running after {cycles} cycles")

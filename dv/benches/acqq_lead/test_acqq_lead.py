"""Reacquisition requests whose generation the harness reads 5 cycles before the request."""

import cocotb

from acqq_env import AcqqBench, request_after_restart_run
from tbutil import watchdog

READ_LEAD = 5


@cocotb.test()
async def acqq_request_lagging_read(dut):
    """Requests taken 0 to 7 cycles after a host start notice and 1 to 8 after a handoff, tail read 5 cycles early.

    A request in c + 5 after a start notice in c, and in K + 7 after a handoff taken in K, carries
    the generation from before the restart and is dropped by the compare, where a fixed window of 5
    cycles would have kept the second. Requests stand from c + 6 and K + 8.
    """
    cocotb.start_soon(watchdog(dut.clk, 1_000_000))
    bench = AcqqBench(dut, cocotb.RANDOM_SEED, read_lead=READ_LEAD)
    await bench.start()
    await request_after_restart_run(bench, READ_LEAD, range(8), range(1, 9))

Test plan
=========

Every feature of the block is checked by at least one test at the top level, and the hardest units
also have benches of their own. Expected values come from the model package (``dv/bk_model``) or
from a reference written in the test. The tables below name each test by bench and test function,
so ``make test BENCH=<bench> TESTCASE=<test>`` runs it.

Unit benches
------------

Top level: acquisition, handoff and recovery
--------------------------------------------

Top level: tracking, slips and navigation symbols
-------------------------------------------------

Top level: events, interrupts, corner cases and run-time modes
--------------------------------------------------------------

These tests run bk_top at 4 slots per lane in the chain harness, which logs every frame, commit,
restart, dump and loop update that crosses the correlator's ports. The chain model is fed the frames
the stream file gives and the commits at the cycles the log shows, and every dump and update is
compared with it field by field. Register writes that must land on a given cycle are driven on the
AXI4-Lite pins directly.

.. list-table::
   :header-rows: 1
   :widths: 28 57 15

   * - Test
     - What it checks
     - Bench
   * - ``commit_at_dump_single``
     - Commits to a running single, taken by the correlator from 3 cycles before the read cycle of a
       dump visit to 9 cycles after it. Commits written before the read cycle apply at that dump and
       the others at the next one, in the model and in every dump.
     - ``top_events``
   * - ``commit_at_dump_pair``
     - The same offsets for pair commits, measured from the master's read cycle. Master and slave
       apply together at the dump the rule gives, seen in the master's spacing and the slave's
       antenna.
     - ``top_events``
   * - ``irq_host_and_acquisition``
     - ``COMMIT_ERROR``, ``PUSH_ERROR``, ``ACQ_DONE``, ``ACQ_RECORD``, ``EVENT`` and
       ``ACQ_RING_ERR`` each raised, held off ``irq`` while masked, driving ``irq`` once enabled and
       cleared by its own clear. Pushes into a full queue, empty event words, a pop of an empty queue,
       ``ACQ_DONE`` events in job order.
     - ``top_events``
   * - ``irq_epochs_and_rings``
     - ``EPOCH``, ``MEAS_RECORD``, ``RING_DROP``, ``EPOCH_SKIP`` and ``MEAS_RING_ERR`` the same way,
       with a disabled ring, an epoch skipped behind a stalled write address channel and a record that
       gets ``SLVERR``, and the epoch, record, skip and drop counts and events they give.
     - ``top_events``

Top level: ingress
------------------

Cover points
------------

Proofs
------

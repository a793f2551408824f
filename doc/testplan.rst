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
   * - ``restart_at_visit``
     - Restarts of a running single (commits with ``START``) due at a chosen sample, offered from 3
       cycles before that sample's read cycle to 9 after it. Those offered from the cycle before the
       read cycle to the fifth after it are held until the sixth. Those written before the read cycle
       apply at that sample and the others at the next one, seen in the model, in every dump and in
       the first dump after each restart.
     - ``top_events``
   * - ``slave_slot_start_at_dump``
     - A channel start committed to the slave's slot of a running pair, due one sample before, at and
       one sample after the pair's dump. The slave leaves at once and starts as a single. At the dump
       sample itself the master's part goes out as a lone master dump (role SINGLE, slave sums and
       relative frequency zero), one sample earlier the master dumps alone, one later the pair dump is
       whole.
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
   * - ``irq_nav_ring``
     - ``NAV_RECORD`` and ``NAV_RING_ERR`` the same way. A single and a pair master on one signal reach
       TRACK with one-period symbols, a restart of each closes its open packet, the first packet is
       written with its slot, number, symbol count and sync bit, and the second gets ``SLVERR``.
     - ``top_events``
   * - ``irq_fe_overflow``
     - ``FE_OVERFLOW`` the same way, with ``fe_clk`` run 1% fast so that the full FIFO drops a write
       about every 100 samples. One ``FE_OVERFLOW`` event per dropped write and no underflow.
     - ``top_events``
   * - ``parity_code_ram``
     - A chip bit of the tracked master's memory code flipped in the code RAM model for three code
       periods and then restored. Every lane read of the word gives a ``CODE_PARITY`` event until the
       queue is full, the dumps that read it are marked degraded, a host read of the word gets
       ``SLVERR`` with the flipped data, and ``EVENT_DROP`` is raised, masked and cleared. Dumps,
       records, counts and events against the model.
     - ``top_events``
   * - ``parity_state_reload``
     - The tracked slave's active config word flipped: ``STATE_PARITY`` with detail 0, reload from
       the shadow, re-seed with a slip and VALID again. A running single with its shadow and active
       config both flipped is turned OFF with detail bit 0 set. Dumps, records and events against the
       model.
     - ``top_events``
   * - ``reset_core_alone``
     - Core reset with records, a register write and write responses in flight while the fe side runs.
       Outputs quiet during reset, a register write offered in the first cycle after it taken at edge
       4, an error write response offered in that cycle ignored, every register at its reset value,
       then traffic again against the model.
     - ``top_events``
   * - ``reset_fe_alone``
     - fe reset for 24 sample periods while slots run. One underflow with its event and interrupt,
       blank frames on which every NCO keeps moving, the sample at fe edge 5 after the release as the
       first one taken, and every dump and record against the model.
     - ``top_events``
   * - ``mixed_modes``
     - All 16 slots active: singles and pairs on both bands and antennas, memory and Gold codes,
       BOC(1,1), secondary codes of 10 and 128 chips, integrations of 1 to 20 periods, eight
       coefficient sets and three spacings, with a config change and a restart in mid-run and random
       pauses on the record writes. Slots 7 and 8 must reach their 5- and 2-period integrations after
       secondary-code sync. Dumps,
       updates and records against the model, and the three invariants on every record: one sample
       index per epoch, a slave's code phase equal to its master's, and carrier phase equal to the sum
       of the frequency words applied since the slot left OFF (a slave's equal to its master's plus its
       relative phase).
     - ``top_events``
   * - ``fifo_gap_all_slots``
     - The same run with ``fe_valid`` low for 300 samples. Every slot has a dump across the gap and all
       of them match the model, ``GAP_COUNT`` grows by 300, one ``FE_GAP`` event marks the start and
       ``FE_GAP`` is raised, masked and cleared.
     - ``top_events``

Top level: ingress
------------------

These tests use the chain harness of the tracking tests and feed the ingress model
(``bk_model.ingress.IngressCore``) with the frames the stream file gives. Its output frames go on to
the chain model, so blanking is checked in every dump as well as in the counts.

.. list-table::
   :header-rows: 1
   :widths: 28 57 15

   * - Test
     - What it checks
     - Bench
   * - ``ingress_pulse_pair``
     - A pair on band 1 tracking through a pulse train of 20-sample pulses, blanked at threshold 80 with
       a hold of 3. Frames, dumps, updates and records against the models, ``BLANK_COUNT`` of each
       stream, ``FE_BLANK`` events and the ``FE_BLANK`` interrupt.
     - ``top_ingress``
   * - ``ingress_histograms``
     - Windows of 1,024 samples with slots running and a gap of 200 samples. Histograms read over
       AXI4-Lite during traffic with the sequence check, window ends, ``FE_WINDOW`` events and the
       interrupt, all against the model.
     - ``top_ingress``
   * - ``ingress_stuck_bit``
     - Bit 2 of stream 2's Q held at 1 at the fe port. ``STUCK_STATUS``, ``STUCK_LEVEL``, the
       ``FE_WINDOW`` event with ``NEW_STUCK`` and the bit, and the ``FE_STUCK`` interrupt, against the
       model.
     - ``top_ingress``
   * - ``ingress_reset_fe_mid_window``
     - fe reset in the middle of a window. The window ends on time and its histogram, which counts
       nothing for the blank frames, matches the model.
     - ``top_ingress``
   * - ``ingress_reset_core_mid_window``
     - Core reset in the middle of a window with blanking on. Every ingress register and histogram word
       reads its reset value, no window runs until ``INGRESS_WINDOW`` is written again, and the
       windows after that match the model.
     - ``top_ingress``

Cover points
------------

Proofs
------

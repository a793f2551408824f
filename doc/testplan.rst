Test plan
=========

Every feature of the block is checked by at least one test at the top level, and the hardest units
also have benches of their own. Expected values come from the model package (``dv/bk_model``) or
from a reference written in the test. The tables below name each test by bench and test function,
so ``make test BENCH=<bench> TESTCASE=<test>`` runs it.

Unit benches
------------

.. list-table::
   :header-rows: 1
   :widths: 28 57 15

   * - Test
     - What it checks
     - Bench
   * - ``acqq_request_after_restart``
     - A reacquisition request taken in the cycle of a host start's commit notice and 1 to 6
       cycles after it, and likewise after a handoff restart, with the generation the bench's
       stand-in for bk_integ read 4 cycles before. Requests that carry a generation older than
       the slot's are dropped, those taken before the restart notice are cleared by it, and the
       rest stand and run (after a start, those 5 and 6 cycles later; after a handoff, the one 6
       cycles later). Records, restarts and events against the job queue model.
     - ``acqq``
   * - ``acqq_cancel_during_handoff``
     - A commit to the target taken in the first and the 40th cycle of the handoff computation
       cancels the handoff. Both records have ``CANCELLED`` set and ``HANDOFF`` clear, the events
       are ``HANDOFF_CANCEL`` and no restart is offered. A commit in the cycle after a third job's
       restart is taken, with its record held back, leaves that record with ``HANDOFF`` set and
       ``CANCELLED`` clear. All against the model.
     - ``acqq``
   * - ``corr_restart_mark``
     - The ``restarted`` mark of dumps and snapshots. A single and a pair are started and restarted
       (once at an epoch sample), a pair's master is made SINGLE and re-paired, and a single is
       paired with an OFF slot at its dump. The first dump after each restart is marked for both
       parts and the next is not, snapshots between a restart and that dump are marked, an idle
       slave's snapshots are marked, and a slave initialized at its master's dump shows the mark
       from the next snapshot and in its first pair dump. Every dump and snapshot against the lane
       model.
     - ``corr``
   * - ``corr_restart_parity``
     - A running single gets a restart parked 2,000 samples ahead, and an update of its dump's
       generation written after the restart is discarded. One bit of the pending restart entry is
       then flipped through the RAM backdoor. The next visit reports table 4 and one
       ``STATE_PARITY`` event with detail 0, drops the entry and sets the generation back, which
       ``setback_valid`` announces 7 cycles after the visit's read and the status readback shows,
       with no pending restart. The next dump is degraded and keeps the generation, the update of
       that dump applies, and a later restart steps the generation again and runs. Dumps, events,
       state errors, counters, restart and set-back notices against the lane model.
     - ``corr``
   * - ``corr_restart_parity_pair``
     - The same on a pair's master through the restart port. The slave is not initialized and the
       degraded pair dump carries no ``slave_restarted``.
     - ``corr``
   * - ``corr_pair_and_own_shadow``
     - A pair commit and a commit of the odd slot alone, both pending. An OFF odd slot takes its
       own SINGLE commit, written after the pair's, at once and the pair's SLAVE config at the end
       of the master's dump visit, and ends as a slave. A running single whose own start waits
       for its apply index becomes a slave at once through a pair start that has fallen due, shows
       both its commit and its restart pending, and starts as a single at its own apply sample.
       An own commit written ahead of a pair commit, both at the pair's dump, leaves the odd slot
       on its own config. Dumps and status readback against the lane model.
     - ``corr``
   * - ``corr_odd_own_commit``
     - Own commits of odd slots under their own conditions beside pair commits: one taken in the
       master's read cycle and one written ahead of the pair commit (the odd slot ends on its own
       config and both slots dump as singles), a running slave's own start in mid-integration (it
       runs as a single from its apply sample), an own OFF commit that waits for the next pair
       dump, an OFF slot that takes its own config at once and the pair's at the end of the visit
       (a pair dump follows), and a pair start and an own start due in the same frame. Roles of
       the dumps and the status readback against the lane model.
     - ``corr``
   * - ``corr_state_generation_parity``
     - Two running singles and two running masters of pairs, one single and one master with a
       restart parked about 700 samples ahead. One bit of each state word's generation field is
       flipped through the RAM backdoor. Each visit reports table 0 and a ``STATE_PARITY`` event
       with detail 0, and no set-back is announced. The status readback keeps the current
       generation and the pending restart. The next dump is degraded, not marked restarted and
       carries the generation the slot had before the flip. An update of that dump applies where
       no restart is pending and is discarded where one is. The parked restart then runs with the
       next generation. A second flip before its first dump leaves that dump degraded and without
       the master's ``restarted`` mark, while the slave keeps its own, and an update of that dump
       applies. Dumps, events, state errors, counters and notices against the lane model.
     - ``corr``
   * - ``meas_mark_rule``
     - The record rule for restarted and slipped slots. In one epoch a single and a pair are
       marked restarted, a slave is marked alone, a single and a slave have ``slip`` set in their
       status, two slaves are flagged by the between-band verdict, and the other slots are clean,
       all with a valid status. Marked slots read ``VALID`` 0, marked slaves and slipped slots
       ``SLIP`` 1, clean slots ``VALID`` 1 and ``SLIP`` 0, and marked slaves are left out of the
       band stream. In the next epoch every slot is clean and every slave is streamed. Every
       record against the model package's record builder.
     - ``meas``
   * - ``acqq_reset``, ``acqq_request_after_restart`` on the four-state simulator
     - The bench's clock runs before its reset, so every assertion, the RAM wrappers' among them,
       meets unknown state before the reset. Run by ``make formal``.
     - ``acqq``
   * - ``controls_unknown_after_reset`` on the four-state simulator
     - The enable of the one-port RAM and the write enable of the 1R1W RAM are held unknown from
       power-up, through the reset and after it. Neither wrapper starts its first checks, and
       ``a_controls_known_after_reset`` of each fails from the 9th rising edge after the reset ends
       (8 settle cycles). No other assertion may fail. Run by ``make test-4state BENCH=ram``. On
       Verilator the enables read as 0, so the test fails there and is a known issue.
     - ``ram``
   * - ``loop_pullin_sweep``
     - Masters closed through bk_loop on the loop specification's pull-in sets, at -5 kHz,
       +2.46 kHz and +5 kHz on L1 and L5, at 1 ms and at the short-code period of 31.04 us, each
       started 100 Hz off at a random phase. Every result equals the model, and every master
       reaches TRACK by the lock detector's rule within the specification's dumps, with a mean
       Costas error against truth at most its figure over the next 200 dumps.
     - ``loop``
   * - ``loop_pullin_sweep_full``
     - The same from -5 kHz to +5 kHz in 500 Hz steps and at +2.46 kHz, 88 masters (long test).
     - ``loop``
   * - ``acqq_commit_around_decision``
     - A commit to a passing job's target offered in every cycle from 4 before the handoff decision
       D to 4 after the restart is taken, as single and pair, with and without start, and with the
       restart taken at once and held by a stalled ready. The bench lets each commit leave as
       bk_corr's port buffer does (never while ``restart_hold`` or a restart is up, nor in the
       cycle the restart waits in bk_corr's buffer) and gives its notice a cycle later. Every run
       starts from the same reset, so D and the restart fall in the same cycles. Commits offered
       before D cancel (``CANCELLED`` set, ``HANDOFF`` clear, ``HANDOFF_CANCEL``, no restart).
       Those offered from D until the cycle after the restart is taken leave two cycles after it,
       later ones in their own cycle, and the handoff stands. Records and events against the
       model.
     - ``acqq``
   * - ``acqq_request_lagging_read``
     - The request test with the harness reading the slot's generation 5 cycles before the request
       (``READ_LEAD`` = 5), one more than the product's tail. A request 5 cycles after a start
       notice and 6 after a handoff still carries the old generation and is dropped, and requests
       stand from 6 and 7 cycles. Records against the model.
     - ``acqq_lead``
   * - ``corr_generation_wrap``
     - Restarts of one slot offered back to back from just after a dump whose loop update is
       stored: 20 by commit with start, and 34 by handoff and alternating, enough to bring the
       generation round (a restart written right after a step replaces it), the alternating ones
       each offered once the one before is written. No restart leaves its port buffer while its
       slot has stepped in the current 32-sample block, each leaves within a frame of the block's
       end or of the cycle after it was taken, no block holds two steps, and the stored update is
       discarded and never applied. Dumps, events and counters against the lane model, which also
       counts restarts without the 4-bit wrap to catch a stale update.
     - ``corr``
   * - ``corr_commit_around_handoff``
     - A commit to a handoff's slot offered in every cycle from 4 before to 4 after the handoff
       restart is offered, as single and pair, with and without start. Both are taken into their
       port buffers at once, and no commit leaves its buffer from the restart's offer until the
       restart has left its own. One without start offered before the restart leaves at once, one
       offered while the restart waits leaves in the cycle after it, and a later one in its own
       cycle. One with start also waits for the 32-sample step limit, and its restart replaces the
       handoff's.
       Every commit is applied, with dumps, events and counters against the lane model.
     - ``corr``
   * - ``corr_epoch_adjust_periods``
     - Four singles on 127-chip Gold codes get epoch adjusts from the bench: a 4-period single
       adjusted by 1 when it switches to its integration, the 20-period example of the integrity
       specification adjusted by 7, a 4-period single adjusted by 3 two periods into a long
       integration, which wraps and makes it 5 periods long, and a 20-period single adjusted by 5
       fifteen periods in, whose 35-period integration reports 31. Every dump's sample and
       ``periods`` against a reference of the integration rule written in the test, and every dump
       against the lane model.
     - ``corr``
   * - ``integ_epoch_adjust_edge``
     - A 4-period single with data bits of 4 periods finds bit sync one period after an edge. The
       bench plays the lane, with one-period dumps until an update sets ``full_periods`` and then
       the configured periods less the update's epoch adjust, each dump reporting the periods it
       holds. The switching update carries the adjust of the bit phase (1 at seed 1), every later
       one 0, every integration after it ends on a bit edge, and every stored symbol has the sign
       of its bit. Jobs, updates and packets against the lock and integrity model
       (``bk_model.integ``). The bench plays the lane, so the test holds bk_lock to dumps that
       report the periods they integrated and does not exercise bk_corr's count of them.
     - ``integ``
   * - ``integ_epoch_interval``
     - An L5 and an L1 pair of one satellite on 1,024-sample dumps, with epochs one sample after
       each L1 dump and the L5 dumps 100 samples earlier, so every job reaches the tail after the
       epoch of its interval. Over 20 epochs the L5 slave has its seed slip, an innovation slip,
       an interval with no dump and its re-seed. Each slave's ``SLIP`` in its measurement status
       equals whether the model gave it a slip of its own among the jobs of that interval, so the
       flag clears in the next interval and reads 0 for an interval with no job. The between-band
       verdict is 0 in every epoch but the last, where a one-cycle jump of the L1 phase, after
       both slaves have been clean again for two intervals, flags both. Jobs, events and counters
       against the lock and integrity model.
     - ``integ``
   * - ``integ_odd_slot_commits``
     - Pair 12/13. A SINGLE commit to slot 13 (sets 3 and 4, one period, no secondary code) is
       followed by a pair commit 12/13 whose slave config has band 1, 4 periods, sets 2 and 7 and a
       secondary code. Every job of single 13 uses sets 3 and 4, and it reaches TRACK on one period.
       Then a pair commit 12/13 with its slave on band 1 is followed by an OFF commit to slot 13 on
       band 0, with pair 1 on band 0 as its partner. Over four epochs of L5 and L1 phases that agree
       and then a one-cycle jump on the L1 side, the verdicts are 0, 0, 0 and slaves 3 and 13, as the
       pair's band gives. Jobs, events and verdicts against the lock and integrity model.
     - ``integ``
   * - ``integ_degraded_noise``
     - A DEGRADED master or single needs phase lock to count a dump as good. The threshold words
       have ``PLI_SHIFT`` 1, ``DEV_SHIFT`` 3 and ``LOSS_DUMPS`` and ``RECOVER_DUMPS`` of 2. Seven
       dumps of noise go to a pair whose master has just reached TRACK, while its power test still
       waits, and to a single that passed its lock test on noise near zero phase and learnt its
       means there. Both must leave TRACK, go LOST after ``LOSS_DUMPS`` bad
       dumps, show no valid status from leaving TRACK on, ask for reacquisition and reach TRACK
       again after a restart. Jobs, updates, requests and events against the lock and integrity
       model.
     - ``integ``
   * - ``integ_degraded_fade``
     - A tracking master gets two faded dumps and then clean ones under the words above with
       ``LOSS_DUMPS`` 6. It leaves TRACK at the first faded dump on its PLI drop (reason 3), stays
       DEGRADED and invalid while its PLI average, which keeps running in DEGRADED, climbs back
       over ``PLI_LOCK`` at the third clean dump, and returns to TRACK (reason 9) at the fourth,
       with no LOST, no reacquisition request and ``lost_map`` clear. Its slave then seeds and
       returns to TRACK. Status reads, events, jobs and updates against the lock and integrity
       model.
     - ``integ``
   * - ``fe_reset_every_cycle``
     - ``fe_rst_n`` alone falls in the middle of each of the 16 core cycles of a frame in turn, each
       time with the FIFO primed, and is held for two to four ``fe_clk`` periods. For every fall
       the first blank frame is the one the interface gives for that cycle, exactly one underflow
       is counted, in that frame, and the core frames never restart. Every frame is replayed
       against the written samples and the DC model. A zero-delay simulation cannot show an
       asynchronous clear of the read side under core registers that the fe reset does not reset,
       because such a clear and the synchronized one differ there only in the cycle from which
       the FIFO reads empty, so the test checks that cycle and the count and cannot catch the
       hazard itself (see Known gaps).
     - ``fe``

Top level: acquisition, handoff and recovery
--------------------------------------------

These tests run bk_top at 4 slots per lane in the chain harness, with streams that the test makes
itself: one satellite per band on both antennas, a code of 32 chips at 1.023 Mcps (a 640-sample
period, so a job covers the whole period in 64 hypotheses half a chip apart), noise of 2 LSB per
component and 65 dB-Hz. Memory codes are random chips and Gold codes are the degree-7 pair of the
model, cut to 32 chips by the reload at every code epoch. Software pushes every job through the
job registers and reads results from the acquisition ring.

Each result record is compared field by field with ``acq.outcome`` of the model, whose bins come
from the exhaustive search over the capture that the model rebuilds from the stream file, starting
at the record's ``S0``. ``S0`` and the finish index are the design's, so the tests bound ``S0``
against the push and take the finish index as given. A handoff restart seen at the correlator must
equal the model's restart, and the chain model, fed with the commits and those restarts, must
match every dump, loop update and measurement record. Events are read through the event registers
and compared with the model's, in order.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - What it checks
     - Bench
   * - ``acq_handoff_memory``
     - Pair configured without a start, memory-code job with a target pushed through the registers.
       Record equal to the exhaustive model (winner, runner-up, bin, apply index), winner at the
       signal, handoff restart equal to the model's, ``HANDOFF`` and ``ACQ_DONE`` events, master and
       slave in TRACK and valid with no further write, dumps and records bit exact.
     - ``top_acq``
   * - ``acq_handoff_gold``
     - The same with a Gold code from the tap table on band 0.
     - ``top_acq``
   * - ``acq_no_signal_reuse``
     - A job on a stream with no signal fails its tests, writes its record and hands nothing off.
       A reuse job after a software capture runs on it (``REUSED``, same ``S0``, its own shift not
       used), and a reuse job after a capture of another stream captures again (``RECAPTURED``).
       ``ACQ_STATUS`` capture fields and counters.
     - ``top_acq``
   * - ``acq_tie_lowest``
     - A code whose two halves are equal, at 0 Hz, in a stream whose noise repeats every half
       period, searched in three bins with a zero bin step. Every bin then holds two equal peaks 32
       hypotheses apart. The record, the restart and the result register file equal the model, the
       lower hypothesis in bin 0 wins and the equal peak is the runner-up.
     - ``top_acq``
   * - ``acq_capture_if``
     - One satellite with the same code timing on the four streams at IF 0, +2.5, -2.5 and +4.5 MHz,
       each job capturing at its stream's IF (``JOB_CAPTURE_FREQ`` and ``JOB_CENTER_FREQ`` set from
       the IF) and pushed so that every capture starts at a code epoch. Records equal to the model,
       the same winner hypothesis and bin on every stream, each peak within 1 dB of the 0 Hz one,
       and handoff restarts equal to the model's and within half a bin of the absolute carrier. A
       fifth job at +2.5 MHz captured at word 0 matches the model, which loses 5 to 7 dB against
       the capture at the IF, so a design that ignored the word would fail the 1 dB check.
     - ``top_acq``
   * - ``acq_handoff_cancel``
     - A commit without start and a commit with start, each written after the push of a job that
       targets the slot, cancel the handoffs: ``CANCELLED`` records equal to the model,
       ``HANDOFF_CANCEL`` events and count, no restart at the correlator.
     - ``top_acq``
   * - ``acq_restart_generation_wrap``
     - Twenty commits with start to one running single, written back to back from just after its
       first dump, whose loop update is stored. Each is taken as the 32-sample step limit allows
       (never while the slot has stepped in the block, and within 64 cycles otherwise), the
       generation comes round within the burst and the stored update is never applied. Dumps,
       updates and records against the chain model.
     - ``top_acq``
   * - ``acq_commit_at_decision``
     - The same job is pushed again and again at one sample phase, so its handoff restart reaches
       the correlator in the same cycle K after each push, and each commit and restart is timed
       by the cycle it leaves the correlator's port buffer. The handoff's restart leaves in
       R = K + 1. Probe commits to an idle slot, offered one cycle earlier in each job, find the
       decision D as the first cycle whose probe waits until R + 1, and the test checks that the
       harness's ``restart_hold`` rose in D. Pair commits to the target offered in D - 1, D and
       D + 2 then give a cancelled job for the first (leaving at once) and standing handoffs for
       the others (leaving in R + 1).
       Records, events, restarts and the chain model's dumps and records, so every commit is
       applied.
     - ``top_acq``
   * - ``recovery_master_lost``
     - Antenna 0 shaded while antenna 1 keeps the signal. The master goes DEGRADED and LOST, its
       slave goes to WAIT_MASTER with reason master lost in the same job, the reacquisition job is
       built from the slot and the reacquisition registers and hands off, and the pair returns to
       TRACK. The correlator takes no commit after the pair tracks. Records, restarts and events
       against the models, and the path's events in order from the master leaving TRACK to the
       slave's return.
     - ``top_acq``
   * - ``restart_parity_recovery``
     - A tracked pair's master gets a software start with its apply sample 3,000 samples ahead. After
       the master's next dump, which applies the commit, one bit of the pending restart entry is
       flipped in the RAM model. The status readback then shows the generation of the master's
       dumps, no pending restart and one parity error. The first dump after the flip is degraded,
       no dump runs the dropped restart, the master goes LOST with reason 7 and its slave to
       WAIT_MASTER with reason master lost, and the reacquisition hands off with no register
       write. The pair returns to TRACK with the slave valid. Dumps, updates, records, job
       records, restarts and events against the models, and the path's events in order.
     - ``top_acq``
   * - ``parity_update_entry``
     - The same path for a stored loop update of the tracked master, flipped after the correlator
       took it and before it falls due. The entry is dropped with table 3 and the pair recovers
       through LOST and reacquisition, checked as above.
     - ``top_acq``
   * - ``state_generation_recovery``
     - The same path for one bit of the generation field in the tracked master's state word. The
       lane reports table 0 and rebuilds the generation, so the status readback and the first
       dump after the flip show the generation of the master's earlier dumps, and that dump is
       degraded and not marked restarted. The master goes LOST with reason 7, its reacquisition
       request is taken and hands off, and the pair returns to TRACK, checked as above.
     - ``top_acq``
   * - ``recovery_setting_satellite``
     - The tracked satellite sets. Its reacquisition fails and is asked again after
       ``REACQ_DELAY``, each reacquisition capture following a request of its own, and six software
       jobs queued meanwhile run in turn with the reacquisition jobs (checked against the choice
       rule at every job start). The run lasts until all six have written their records. Reuse jobs
       run on a software capture, and a reuse job right after a reacquisition capture captures
       again. The slot stays LOST.
     - ``top_acq``
   * - ``recovery_slave_blockage``
     - Antenna 1 blocked for 16 code periods under a tracking pair, from a code epoch so that no
       dump is partly blocked, with ``LOSS_DUMPS`` of 8. The slave leaves TRACK at its first
       blocked dump and its records are invalid, it goes LOST, the master never changes state, and
       the slave is back in TRACK within 30 dumps of the first clear one. Dumps, updates, records
       and events against the chain model.
     - ``top_acq``
   * - ``acq_handoff_long_integration``
     - A single set for 20 periods with a 20-chip secondary code, started by a handoff. It dumps
       every period until it is in TRACK with secondary sync, then dumps 20 periods, the first
       ending at a secondary-code epoch of the signal within 21 periods of the TRACK dump. Dumps
       and records bit exact.
     - ``top_acq``
   * - ``recovery_long_integration_short``
     - A single set for 20 periods with a 20-chip secondary code is shaded on exactly two of its
       20-period dumps, goes LOST at the second and is reacquired. After the start and after the
       handoff it dumps every period until it is in TRACK, then dumps 20 periods from a
       secondary-code epoch. Records, restarts, dumps and events against the models.
     - ``top_acq``
   * - ``recovery_long_integration``
     - The same with a shade that starts at no particular epoch and a longer run. A long test
       (``make test-long``), whose handoff once landed 4 chips late (below).
     - ``top_acq``
   * - ``recovery_master_blocked_at_track``
     - Antenna 0 loses the satellite at the first sample after the master's TRACK dump, for seven
       periods, while antenna 1 keeps it. Data bits of four periods, the short-code threshold words
       with ``PLI_SHIFT`` 1, ``PLI_DROP`` 4,096 and ``LOSS_DUMPS`` and ``RECOVER_DUMPS`` of 2, so the
       master reaches TRACK at its 20th dump while the power test still waits (32 dumps at
       ``DEV_SHIFT`` 5). The TRACK dump comes from a chain model run on the clear stream before the
       simulation. The master must go from TRACK through DEGRADED to LOST without returning to
       TRACK inside the blockage, none of its records from its exit from TRACK to the end of the
       blockage is valid, and it is reacquired and handed back with no register write. Dumps,
       updates, records, acquisition records, restarts and events against the models.
     - ``top_acq``
   * - ``recovery_master_fade``
     - Antenna 0 fades for six periods, starting two periods after the master's TRACK dump, while
       antenna 1 keeps the signal and the power test still waits. The words are those of
       ``recovery_master_blocked_at_track`` with ``LOSS_DUMPS`` 14, and the TRACK dump again comes
       from a model run of the clear stream. The master must leave TRACK on its PLI drop (reason 3)
       at a faded dump and return to TRACK (reason 9) after the fade, with no LOST and no
       reacquisition. Every master record between the two changes reads DEGRADED and invalid, and
       the pair ends in TRACK and valid. Dumps, updates, records and events against the chain model.
     - ``top_acq``
   * - ``slip_flag_one_interval``
     - A pair on a 128-chip memory code at 1/8 chip per sample (1,024-sample periods), with epochs
       every 1,024 samples from one sample after a dump, so every epoch interval holds one dump at
       its last sample but one and its job reaches the tail after that epoch. The slave's re-seed
       slip shows SLIP in the record of the next epoch and in none after it up to the slave's next
       slip, and its slip count does not move meanwhile. Dumps, updates, records and events
       against the chain model.
     - ``top_acq``

Both 20-period recovery tests load a ``DEV_SHIFT`` of 1. The power statistics start again when a
slot switches to 20 periods, and the power tests wait for ``2**DEV_SHIFT`` dumps, which at the
default of 5 is 32 dumps of 20 periods, or 410,000 samples of the short code. With the default
words a shade of two long dumps takes the slot nowhere. At seed 1 it reached TRACK at sample
25,966, dumped 20 periods from sample 38,767 on and stayed in TRACK through the shade, and the
chain model agreed. With a shift of 1 the tests judge the third long dump, so the shade starts
there. The shorter test is still about 137,000 samples long, because the slot needs two long dumps
before the shade and a pull-in and a long dump after the handoff.

The long test found a fault of the reacquisition handoff. Its slot's code rate had drifted just
below nominal, so the job's ``period_samples``, the ceiling of 128.00001, was 129 and the handoff
stepped by 645 samples against a true period of 640.0. Each of the 19 periods added to the apply
index added 5 samples, and the restart landed about 85 samples (4.2 chips) after the code epoch,
so the slot never left PULL_IN. The handoff now steps by the code period with 12 fraction bits
(``doc/acquisition.rst``, Handoff), and the test passes (``make test-long BENCH=top_acq
TESTCASE=recovery_long_integration``, 686 s). ``acqq_handoff_fine_period`` in the bk_acqq bench
holds the rule at rates just below and just above nominal against the exact code epochs.

Each acquisition and recovery rule is asserted at the top level by these tests:

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Rule
     - Test
     - Note
   * - A job pushed through the registers (code, Doppler window, coherent and noncoherent counts,
       target) writes the exhaustive model's winner and runner-up, and the target master pulls in
       to TRACK and its slave seeds and tracks with no further write
     - ``acq_handoff_memory``, ``acq_handoff_gold``
     - one test per code source
   * - Ties go to the lowest hypothesis and bin
     - ``acq_tie_lowest``
     - random stimuli almost never tie, so this one is built to tie
   * - A job on a stream with no signal fails, writes its record and hands nothing off
     - ``acq_no_signal_reuse``
     -
   * - A reuse job runs on a software capture, and captures again after a capture of another
       stream or a reacquisition capture
     - ``acq_no_signal_reuse``, ``recovery_setting_satellite``
     - the second gives the reacquisition case
   * - A commit and a restart to the target after the push cancel the handoff with an event
     - ``acq_handoff_cancel``
     -
   * - The capture is wiped at ``JOB_CAPTURE_FREQ`` before the 5-sample sum, so a satellite away
       from the stream's centre keeps its power, and the handoff carries the absolute carrier of the
       winning bin
     - ``acq_capture_if``
     - IF up to 4.5 MHz, and the loss without the wipe
   * - A reuse job's replay words are taken against the word its capture was made with
     - ``acq_no_signal_reuse``
     - the reuse job has a capture word of its own, 3 kHz away
   * - A master LOST while its slave has signal is reacquired and the pair returns to TRACK
       with no register write, events in order
     - ``recovery_master_lost``
     -
   * - A DEGRADED master counts a dump as good only with phase lock, so a master blocked while
       its power test waits goes LOST and is reacquired instead of returning to TRACK on noise
     - ``recovery_master_blocked_at_track``
     - the blockage starts at the TRACK dump that a model run of the clear stream gives
   * - A DEGRADED master keeps its PLI average running, so a master that leaves TRACK on a PLI drop
       during a short fade of its antenna returns to TRACK without going LOST
     - ``recovery_master_fade``
     - six faded periods under ``LOSS_DUMPS`` 14, ``RECOVER_DUMPS`` 2 and ``PLI_SHIFT`` 1
   * - A record's SLIP covers exactly the slot's dumps since the previous epoch, whenever their jobs
       reach the tail
     - ``slip_flag_one_interval``
     - epochs one sample after each dump of 1,024-sample periods
   * - A parity error on a tracked master's pending restart or stored loop update entry drops the
       entry, keeps the generation of its dumps current, and the pair recovers through LOST and
       reacquisition with no register write
     - ``restart_parity_recovery``, ``parity_update_entry``
     -
   * - A parity error on a generation bit of a tracked master's state word leaves no wrong
       generation behind, and the pair recovers through LOST and reacquisition with no register
       write
     - ``state_generation_recovery``
     -
   * - A failed reacquisition is retried after ``REACQ_DELAY`` while queued software jobs
       alternate with it
     - ``recovery_setting_satellite``
     - starts within 64 samples of a request are not judged and are counted
   * - A 20-period slot dumps every period until TRACK and returns to 20 periods at an aligned
       epoch
     - ``acq_handoff_long_integration``, ``recovery_long_integration_short``
     - ``recovery_long_integration`` too, a long test
   * - After a secondary-antenna blockage the slave is invalid from its first blocked dump and
       re-locks within 30 dumps
     - ``recovery_slave_blockage``, ``slave_relock`` (``top_chain``)
     - the 50 ms blockage of the target in the long test only (``make test-long``)

Measured on seed 1 (samples at 20.46 Msps):

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Behaviour
     - Figure
     - Test
   * - Handoff to TRACK, memory code
     - master in TRACK 12,799 samples (20 dumps) after the restart applied, slave 17,279
     - ``acq_handoff_memory``
   * - Handoff to TRACK, Gold code
     - master in TRACK 12,800 samples (20 dumps) after the restart applied, slave 20,480
     - ``acq_handoff_gold``
   * - Recovery of a shaded master
     - DEGRADED at the first shaded dump, LOST 4,480 samples later, reacquisition capture 12
       samples after that, restart applied 14,082 samples after LOST, master in TRACK 12,799 and
       slave 17,279 samples after the restart
     - ``recovery_master_lost``
   * - 20-period single started by a handoff
     - 20 one-period dumps to TRACK (12,799 samples after the restart applied), then dumps of 20
       periods, the first ending at a secondary-code epoch 12,800 samples later
     - ``acq_handoff_long_integration``
   * - Retry and alternation after a satellite sets
     - LOST 4,755 samples after the satellite set, requests every 8,320 samples (``REACQ_DELAY``
       of 8,000 rounded up to the next dump), jobs in the order S R S S R S S R S, every
       reacquisition failed, the software jobs after a reacquisition captured again
     - ``recovery_setting_satellite``
   * - 20-period single lost and recovered
     - DEGRADED at the first shaded 20-period dump (64,366), LOST at the second (77,166), handoff
       restart applied at 89,968, TRACK 12,799 samples (20 dumps) later, first 20-period dump
       ending at a secondary-code epoch 12,800 samples after that
     - ``recovery_long_integration_short``
   * - Ties
     - two peaks of power 74,048 at hypotheses 28 and 60 in each of three bins, winner 28 in
       bin 0, runner-up 60
     - ``acq_tie_lowest``
   * - Capture at the stream's IF
     - peaks +0.26, -0.01 and +0.45 dB from the 0 Hz one at +2.5, -2.5 and +4.5 MHz (limit 1 dB),
       winner hypothesis 0 in bin 1 on all four streams. Captured at word 0, the +2.5 MHz peak of
       the model is 6.03 dB down, and the design's record equals it
     - ``acq_capture_if``
   * - Secondary-antenna blockage of 16 periods, ``LOSS_DUMPS`` 8
     - slave DEGRADED at the first blocked dump, LOST 7 dumps later, SEED at the 5th clear dump and
       TRACK at the 12th (limit 30), master in TRACK throughout
     - ``recovery_slave_blockage``
   * - Primary-antenna fade of six periods, ``LOSS_DUMPS`` 14
     - master DEGRADED (3) at the first faded dump, back in TRACK 8 dumps later with four invalid
       DEGRADED records in between, slave in TRACK 5 dumps after its master
     - ``recovery_master_fade``

Each runs with ``make test BENCH=top_acq TESTCASE=<test>``. Under a load of about 30 on the
8-core machine, ``recovery_slave_blockage`` took 476 s of wall-clock time. ``acq_capture_if`` took
288 s under a load of about 14.

``slave_relock`` (``top_chain``), the 50 ms blockage of the target, runs as a long test and passes
at seeds 1 and 11 (its row below gives the figures). ``recovery_slave_blockage`` checks the same
rules, through slave LOST, within CI.

The capture itself is checked at the unit level in the acquisition path bench (bk_acqq with bk_snap
and bk_acq), whose frames carry random samples with about 3% blank or blanked frames. There every
replay sample bk_snap sends is compared with the model's replay of the model's capture, so a capture
fault shows sample for sample wherever the replay wipe does not hide it.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - What it checks
     - Bench
   * - ``acqq_capture_wipe``
     - Four software captures at random capture words with shifts of 0, 3, 5 and 7, a reuse job with
       a word of its own, and a reacquisition job. Every replay sample and segment word equal to the
       model, the capture word of each capture request, the search job's word (the recorded one
       for the reuse job, the request's carrier for the reacquisition job), records and bins. The
       capture NCO runs on over blank frames, and the wipe changes most decimated samples of the
       first capture. At seed 1, 8,069 replay samples in 26 segments, 86 blank or blanked frames in
       the first capture and 883 of its 1,052 decimated components changed by the wipe.
     - ``acqq``
   * - ``acq_winner_random``
     - Random jobs with random capture words in the bk_acq bench, where the capture is loaded
       directly, so the segment words are checked against ``5 x (f_b - F_cap)``.
     - ``acq``

The acquisition chain is also run at its product size, 512 PEs, in the bk_acq bench harness, with
every bin compared with the exhaustive model.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - What it checks
     - Bench
   * - ``acq_product_pass``
     - The target's passes per bin (512, 512, 512 and 510 hypotheses) and single-pass bins of 512 at
       1 ms. Every bin equal to the model, every bin-closing pass within 1,024 cycles of its last
       replayed sample and exactly at the pipeline's figure.
     - ``acq_product``
   * - ``acq_target_search``
     - The target search (2,046 hypotheses, 21 bins, 4 ms) timed from the search request to the last
       bin, under 1.5 million cycles, every bin equal to the model. A long test.
     - ``acq_product``

Measured at 512 PEs, seed 1:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Figure
     - Measured by
   * - Each pass within 1,024 cycles beyond its replayed samples
     - 590 cycles after a 510-hypothesis pass and 592 after a 512-hypothesis pass, the figures of
       the cycle budget in ``doc/acquisition.rst``
     - ``make test BENCH=acq_product TESTCASE=acq_product_pass``
   * - 2,046 hypotheses, 21 bins, 4 ms under 1.5 million cycles
     - 1,461,270 cycles from the search request to the last bin (84 passes, 1,460,676 replayed
       samples), Gold code, so no code copy, and without bk_acqq's own handling
     - ``make test BENCH=acq_product TESTCASE=acq_target_search``

A pass that does not close its bin hands its token to the next pass inside the chain, so its end
cannot be seen at the bench's ports. For those passes the bench sees only that the next segment
follows with no idle cycle.

Top level: tracking, slips and navigation symbols
-------------------------------------------------

These tests run bk_top at the test size in the chain harness (``top_track``), on the short codes of
the model's scenarios. Every test brings the pairs up through the registers as firmware would, runs
the chain model on the frames the correlator took and compares dumps, loop updates, measurement
records and the tail's ``SLIP`` and ``STATE`` events with it word for word. On top of that each test
checks its own rule against the scenario's truth. Slips are phase ramps on the secondary antenna's
carrier, written by the scenario's ``--slip`` option, because a whole-cycle step of the signal
itself is invisible to any discriminator.

A slip counts as flagged when one of the slave's records from the ramp's start up to the second
epoch after its half-cycle moment carries the slip flag. The bk_integ bench also counts a flag
from the fault's start. The innovation test fires at a quarter cycle of error, so a ramp of 0.3 cycle per dump is
often flagged in the epoch before its half-cycle moment. Such an early record counts only when the
slave's ``SLIP`` event comes from a dump at or after the ramp's start, so a flag from the clean dumps
before the ramp cannot pass for the slip.

A short code period is 635 samples (31 us), so 45 dB-Hz at 1 ms integration gives the same SNR per
dump as 60.1 dB-Hz here. The blockage test runs at that C/N0. The slip and blockage tests load the
integrity document's default threshold words. The slip test runs at 65 dB-Hz, like the other tests,
because at 55.1 dB-Hz (the equivalent of 40 dB-Hz) the model's pair took 30,000 to 60,000 samples
to pull in and re-locked after a slip only after tens of dumps, too long for a top-level run.

=============================  ===================================================================  =============
Test                           Checks                                                               Bench
=============================  ===================================================================  =============
``slip_sizes``                 slips of 0.5, 1, 2 and 3 cycles on a tracking pair, each flagged in  ``top_track``
                               the slave's record by the second epoch after its half-cycle moment,
                               and no flag in the clean epochs between them
``slip_limit``                 slips of exactly 1 cycle and of 1.25 cycles of both signs, the       ``top_track``
                               slip target's limit and just above it, each flagged within two
                               epochs, and a quarter-cycle step below the limit that is compared
                               with the model only. Own seed, band 1 at +2.46 kHz, short-code
                               pull-in sets of the loop specification, first slip at 45,000
``pull_in_doppler``            an L1 master at -5 kHz (a point of the loop bench's sweep) at        ``top_track``
                               60.1 dB-Hz on the short-code pull-in sets reaches TRACK within
                               100 dumps, and its slave is valid after that
``slip_master_antenna``        ramps of 1 and 2 cycles on the master's antenna: within two epochs   ``top_track``
                               the slave's record carries the slip flag or is invalid, and the
                               pair is valid again before the next ramp
``half_cycle_wrap``            relative phase held at 0.5 cycle for the whole run: the slave        ``top_track``
                               locks, stays valid, never slips and stays within 0.1 cycle of truth
``blockage_short``             a 1 ms blockage of antenna 1: the slave leaves TRACK by its first    ``top_track``
                               blocked dump and is back within 30 dumps of the first clear one
``slave_relock``               the same with the 50 ms blockage of the target, placed 20 dumps      ``top_chain``
                               after the slave's TRACK entry that the chain model gives for the
                               seed (long test). In
                               ``make test-long BENCH=top_chain TESTCASE=slave_relock`` the
                               slave left TRACK at its first fully blocked dump at both seeds and
                               was back at the 7th clear dump at seed 1 (sample 1,065,996)
                               and at the 14th at seed 11 (sample 1,066,570), at ``d98ba82``
``band_check_slip``            an L1 pair and an L5 pair of one satellite: a one-cycle slip on L5   ``top_track``
                               is flagged on L5 by its own innovation test, the L5 slave re-seeds
                               and returns to TRACK, and the L1 slave is never flagged and stays
                               in TRACK
``band_check_coast``           the L5 slave coasts through a blockage of its band, re-seeds and     ``top_track``
                               returns to TRACK, and the healthy L1 slave is never flagged and
                               stays in TRACK
``band_check_step``            a 0.4-cycle step on the L5 slave with the innovation and lock-drop   ``top_track``
                               tests turned off, so that only the between-band check can see it:
                               the check flags both slaves in the same epoch, within two epochs,
                               with a cause 2 ``SLIP`` event for each and no state change
``band_check_own_after_pair``  both pairs are joined by a pair commit followed by an OFF commit of  ``top_track``
                               the slave's slot on the other band, so each odd slot takes its own
                               config at once and the SLAVE config at its master's dump. Steps of
                               0.4 cycle on L1 and 0.2987 cycle on L5 at one moment keep the band
                               ratio, and no between-band slip is flagged. The test fails if the
                               recorded phases would pass with the two bands swapped. Records and
                               events against the model
``nav_bit_sync``               a data-modulated master with bits of 4 periods finds bit sync, and   ``top_track``
                               its packets in the navigation ring equal the model's and carry the
                               generator's bits
``nav_secondary_10``           the same with a software-loaded secondary code of 10 chips           ``top_track``
``nav_secondary_128_short``    the same with 128 chips: the restart is placed from the status's     ``top_track``
                               sync bit so that exactly one 128-period symbol ends before it, and
                               the packet must hold that symbol
``nav_secondary_128``          128 chips over 300,000 samples (long test)                           ``top_track``
``nav_long_integration``       a single set for 4 periods on data bits of 4 periods. A run of the   ``top_track``
                               chain model alone on the signal places the bit edges so that the
                               switching update carries epoch adjust 1 (an adjust of 0 fails the
                               test). The first long dump holds 4 periods less the adjust and
                               every later one 4, each ends on a bit edge of the generator's
                               geometry, every later adjust is 0, and the symbols are the
                               generator's bits in a row.
                               Dumps, updates, records, events and packets against the model
``relative_phase_long``        relative phase within 0.02 cycle RMS of truth over 1,000 dumps or    ``top_track``
                               more after the slave reaches TRACK, short code (long test)
``data_edge_in_integration``   data bits of 2 periods whose edges fall a quarter into a period:     ``top_track``
                               the pair stays in TRACK, never slips and stays within 0.1 cycle of
                               truth
``restart_mark_start``         a start of the tracking L5 master at a code epoch chosen so that an  ``top_track``
                               epoch falls before its next dump: those records have VALID 0 for
                               master and slave and SLIP 1 for the slave, the L1 partner slave is
                               neither flagged nor invalid, no between-band slip is queued, and
                               the next pair job takes the master to PULL_IN and the slave to
                               WAIT_MASTER with reason 2
``restart_mark_slave_init``    a tracking pair's slave turned OFF and re-paired without START,      ``top_track``
                               then its master made SINGLE and re-paired without START: the
                               slave's records from the re-pair (or from the SINGLE dump) to the
                               next pair dump have VALID 0 and SLIP 1, that job takes the slave to
                               WAIT_MASTER with reason 2 and leaves the master alone, and the
                               slave is not valid again before its re-seed slip (cause 3)
``restart_mark_sixteen``       16 starts of a tracking master about 100 samples apart between two   ``top_track``
                               of its dumps: the first dump after them carries the old
                               generation, and its job is a restart job (PULL_IN and WAIT_MASTER
                               with reason 2, lock rows and loop state from the dump's words as
                               in the model)
=============================  ===================================================================  =============

Each rule of the tracking part of the test plan is checked as below.

==========================================================  ==========================================
Rule                                                        Tests
==========================================================  ==========================================
Slips of half a cycle, one cycle and several cycles on the  ``slip_sizes``, ``slip_limit``
secondary antenna are flagged within two epochs
A clean stretch carries no flag                             ``slip_sizes``, ``slip_limit``,
                                                            ``slip_master_antenna``, ``half_cycle_wrap``
A slip on one band is flagged in that band's record         ``band_check_slip`` (own test),
                                                            ``band_check_step`` (between-band check)
A coasting band does not flag the healthy one               ``band_check_coast``
A slave is checked on the band of its pair commit           ``band_check_own_after_pair``
A re-seeded band does not flag the healthy one              ``band_check_slip``, ``band_check_coast``
Symbol packets equal the generator's bits and the model's   ``nav_bit_sync``, ``nav_secondary_10``,
packets, with bit sync and with secondary codes of 10 and   ``nav_secondary_128_short``,
128 chips                                                   ``nav_secondary_128``
A relative phase at the half-cycle wrap never slips         ``half_cycle_wrap``
A data-bit edge inside a master's integration               ``data_edge_in_integration``
Records from a restart or slave initialization to the next  ``restart_mark_start``,
dump are not valid, and a slave's slip                      ``restart_mark_slave_init``
Any number of restarts between two jobs gives a restart     ``restart_mark_sixteen``
job
==========================================================  ==========================================

A slip on the master's antenna moves the relative phase as much as one on the secondary antenna,
but the master's own tests may take it out of TRACK first, and a slave whose master leaves TRACK
goes invalid with no slip (integrity document, Validity). ``slip_master_antenna`` therefore accepts
either outcome, and the model decides which one is right.

Measured at seed 1, with sample indices as the core counts them. Each test runs with ``make test
BENCH=top_track TESTCASE=<test>``, and the last column gives the samples it simulates (16 core
cycles each).

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Test
     - Result
     - Samples
   * - ``slip_sizes``
     - the half-cycle step is flagged in the second epoch after it, and the ramps of -1, +2 and -3
       cycles each in the first, with the slave invalid there. 11 clean epochs (18 slave dumps in
       TRACK) carry no flag
     - 73,075
   * - ``slip_limit``
     - the ramps of +1.0 and +1.25 cycles are flagged by the innovation test in the epoch before
       their half-cycle moments (45,835 and 56,075 against 46,077 and 56,077), the -1.25 cycle ramp
       in the first epoch after it (66,315), and the quarter-cycle step in the second (76,555). 24
       clean epochs (39 slave dumps in TRACK) carry no flag
     - 93,000
   * - ``pull_in_doppler``
     - known issue. On the same bk_loop the master reaches TRACK after 10 dumps and 63 slave records
       after it are valid, so the test's own rule does not tell the two readings of the exponent
       apart, but the dumps differ from the chain model's from the master's second dump on
     - 80,000
   * - ``slip_master_antenna``
     - the 1-cycle ramp (half-cycle moment 26,077) is flagged in the second epoch after it (27,183),
       where the slave is also invalid, and the 2-cycle ramp (46,077) in the first (46,639). 38
       clean epochs (61 slave dumps in TRACK) carry no flag
     - 73,054
   * - ``band_check_slip``
     - the one-cycle slip on L5 (half-cycle moment 56,080) is flagged by the L5 slave's innovation
       test in the second epoch after it (57,457). The L5 slave re-seeds at 59,612 and is back in
       TRACK at 64,057. The L1 slave is never flagged or invalid, and no between-band ``SLIP``
       event is queued
     - 69,175
   * - ``band_check_coast``
     - the blockage of band 1 on the secondary antenna from 52,022 takes the L5 slave out of TRACK
       at 52,837 (innovation). It coasts, re-seeds at 65,537 and is back in TRACK at 69,982. The L1
       slave, in TRACK from 49,027, is never flagged or invalid, and no between-band ``SLIP`` event
       is queued
     - 82,059
   * - ``band_check_step``
     - both slaves are in TRACK by 22,954 and three epochs pass before the step at 72,022. The next
       epoch (86,055) carries the slip flag in both slaves' records, each slave queues one cause 2
       ``SLIP`` event (at 86,454), and neither leaves TRACK. The epoch after that is not compared,
       because both slaves are dirty from the fold
     - 110,821
   * - ``nav_secondary_10``
     - one packet of 10 symbols, closed short by the restart, equal to the model's, and every
       symbol carries the generator's bit
     - 100,044
   * - ``nav_secondary_128_short``
     - the status shows secondary-code sync at about 99,200, the restart lands 83,280 samples
       later, and the ring holds one packet of one 128-dump symbol (soft value 42, noted at
       179,852), equal to the model's. With one symbol the comparison with the generator's bit
       only fixes the common sign, which the Costas loop leaves open, so the model's packet is
       what checks it
     - 185,536

``slip_sizes``, ``slip_master_antenna`` and ``band_check_step`` were run on the current RTL
and gave the figures above, and there ``half_cycle_wrap`` and ``nav_bit_sync`` pass and
``blockage_short`` still fails as listed. The other rows come from runs on the RTL before the change that stops a LOST job's
reacquisition request once a restart is written to its slot, and its model. ``slip_limit`` was
run on the current RTL, whose bk_loop reads the coefficient exponent as signed. ``pull_in_doppler``
in its present form was run on the RTL before that change. The tests of the first table that have
no row here were not run for this table.

A master finds secondary-code sync only with a window of ``Ls`` phase-locked dumps that ends with
the code, so from its first locked dump a 128-chip code syncs after 128 to 255 more dumps, and the
first symbol ends 128 dumps after that. On the short code that is 163,000 to 243,000 samples. The
generator starts every scenario's secondary code at chip 0, so a pair started about 5,800 samples
in waits about 247 dumps for sync. ``nav_secondary_128_short`` therefore starts the code at chip
100 (``--secondary-offset``, with the data edges moved along) so that the pair syncs after about
145 dumps.

``nav_secondary_128`` simulates 300,000 samples (4.8 million core cycles). Once the chain
harness's benches were built with only the signals that the tests reach made public, it ran to its
end in 312 s and closed one packet of one 128-period symbol, equal to the model and to the data
bit (``make test-long BENCH=top_track TESTCASE=nav_secondary_128``, on the RTL before the capture
wipe and the timing registers). In CI, ``nav_bit_sync`` checks the symbol packets at the top and
``integ_bitexact`` the secondary-code sync of bk_lock, and ``nav_secondary_128_short`` is a long
test too.

``relative_phase_long`` (long test) measures the relative phase of a tracking pair over at least
1,000 dumps after the slave reaches TRACK on the short code, at 60.1 dB-Hz, which gives each
635-sample dump the energy of a 1 ms dump at 45 dB-Hz, with a 2 m baseline turning at 30 degrees
per second. It asserts the target's 0.02 cycle RMS against the truth of the scenario. At
``d98ba82`` it gave 0.0104 cycle RMS and a largest error of 0.0168 cycle over 1,080 dumps
(669 records) (``make test-long BENCH=top_track TESTCASE=relative_phase_long``). The relative loop runs at
50 Hz there, as in the loop specification's short-code set, so the loop averages over more
dumps than at 1 ms, and the loop bench's ``loop_rel_phase_accuracy`` remains the measurement of
the target.

``slip_limit`` runs on its own seed with the satellite's range rate held at -627.7 m/s, the
range rate that seed gives a run of 73,000 samples. There the master, on band 1 at +2.46 kHz, held
a Costas error of about 30 degrees for the whole run, below ``PLI_LOCK``, and the slave was never
valid, with the RTL and the chain model in agreement. 2.46 kHz on the -2.5 MHz IF turns the carrier
by only -0.0146 cycle per code period modulo the Costas half cycle, so the eight start epochs that
the bring-up chooses from span 0.1 cycle and the pair can start far off in phase. The test
therefore loads the short-code sets of the loop specification's pull-in rather than the benches'
default set and starts its first slip at sample 45,000, so that the pull-in and the slave's seed
fit before it. Its 93,000 samples change the other draws of the scenario, hence the
held range rate.

The relative loop takes tens of milliseconds to settle after its seed step, so these runs do not
measure the 0.02 cycle RMS accuracy target, which ``pair_track`` (``top_chain``) and the loop bench
do. A navigation packet is closed in these tests by a restart written through the registers, which
sends the open packet short.

A slip that the between-band check alone sees is one that the relative loop follows without an
innovation. On the short code the relative loop stays under about 60 Hz, so a whole-cycle ramp slow
enough for it takes several milliseconds of samples. ``band_check_step`` uses a fractional step
instead, with the innovation limit (``INNOV``) at 0x7FFF and ``PLI_DROP`` at -2.0, so the slave
tests can never fire, and with epochs of 16,384 samples, so the loop moves the L5 phase by more
than ``BAND_TOL`` (1,638, 0.025 cycle) between two epochs. The bk_integ bench checks the same rule
on phases fed directly (``integ_between_band_in_flight``).

Note that on the short code a master that finds secondary-code sync while in TRACK loses most of
the magnitude of its next dump. The update that turns the secondary wipe on applies 256 samples into that dump, so
when the period's secondary chip is -1 the first 256 of 635 samples add with the wrong sign and the
power test takes the master to DEGRADED for a few dumps. On a 1 ms code the same 256 samples are
1.3% of the dump. The model shows this on the scenario of ``nav_secondary_128``, which finds
sync in TRACK.

Top level: events, interrupts, corner cases and run-time modes
--------------------------------------------------------------

These tests run bk_top at 4 slots per lane in the chain harness, which logs every frame, commit,
restart, dump and loop update that crosses the correlator's ports. The chain model is fed the frames
the stream file gives and the commits at the cycles the log shows, and every dump and update is
compared with it field by field. Register writes that must land on a given cycle are driven on the
AXI4-Lite pins directly.

Where a row below names the invariants, the test reads the measurement ring back and checks three
things on every record. All records of an epoch carry one sample index, and a slave's code phase
equals its master's. The carrier phase of a single or master equals the sum of the frequency words
applied since it left OFF. Those are the words that cross the correlator's ports (restarts and loop
updates of the current generation), each counted from the sample at which it applied, and a slave's
carrier phase must equal its master's plus its own relative phase.

.. list-table::
   :header-rows: 1
   :widths: 28 57 15

   * - Test
     - What it checks
     - Bench
   * - ``commit_at_dump_single``
     - Commits to a running single, taken by the correlator from 3 cycles before the read cycle of a
       dump visit to 9 cycles after it. Commits written before the read cycle apply at that dump and
       the others at the next one, in the model and in every dump. Epochs run throughout, so the
       records and the invariants are checked across the 13 configuration updates.
     - ``top_events``
   * - ``commit_at_dump_pair``
     - The same offsets for pair commits, measured from the master's read cycle. Master and slave
       apply together at the dump the rule gives, seen in the master's spacing and the slave's
       antenna. Records and invariants as above.
     - ``top_events``
   * - ``restart_at_visit``
     - Restarts of a running single (commits with ``START``) due at a chosen sample, offered from 3
       cycles before that sample's read cycle to 9 after it. Each leaves the correlator's port buffer
       a cycle after it is taken at the earliest, and one that could leave from the cycle before the
       read cycle to the fifth after it is held until the sixth. Those written before the read cycle
       apply at that sample and the others at the next one, seen in the model, in every dump and in
       the first dump after each restart. The restarts switch the carrier between two frequencies,
       so the carrier phase in the records is checked across 13 restarts.
     - ``top_events``
   * - ``event_order_sources``
     - Within about 50 samples: gap runs of 1, 1, 2 and 5 samples, pulses on one, two and four
       streams, a window end, code parity errors of a memory-code single, a restart job, an epoch
       skipped behind a stalled write address channel, and an acquisition job whose record is
       dropped by the disabled ring. The events of each source, read through the event words, equal
       that source's model in the order they occurred. The sources are the event queue's, with each
       ingress condition (underflow, overflow, window, gap) and each stream's pulses as a source of
       its own. The order across sources is left free by the interface and is not checked, and the
       result file counts the pairs taken against their sample order. Gap, blank and code parity
       counts, no dropped event, the interrupt bits, dumps against the model and the invariants on
       every record.
     - ``top_events``
   * - ``irq_set_meets_clear``
     - ``FE_WINDOW`` set by a window end (cycle 4 of the window's last frame) while a write of 1 to
       ``IRQ_STATUS`` acts 2 and 1 cycles before, in the same cycle, and 1 and 2 cycles after. The
       set wins in the same cycle, ``irq`` is checked cycle by cycle against the rule that it
       follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later, and an ``IRQ_ENABLE`` write acting in the
       set cycle drives ``irq`` in the next one. Writes of 0 and of the other bits clear nothing.
     - ``top_events``
   * - ``event_pop_meets_push``
     - ``EVENT_POP`` writes offered so that they act from 2 cycles before to 2 cycles after the cycle
       in which a window's ``FE_WINDOW`` event enters the queue (seen through ``IRQ_STATUS.EVENT`` on
       ``irq``), with the previous window's event at the head. Every time the old event goes and the
       new one stays. Pops of the empty queue offered 6 to 2 cycles before an entry remove nothing
       until they act after it. The cycle in which a pop acts is not visible at the pins, so on the
       empty queue a pop in the entry's own cycle is not told apart from one a cycle later.
     - ``top_events``
   * - ``slave_slot_start_at_dump``
     - A channel start committed to the slave's slot of a running pair, due one sample before, at and
       one sample after the pair's dump. The slave leaves at once and starts as a single. At the dump
       sample itself the master's part goes out as a lone master dump (role SINGLE, slave sums and
       relative frequency zero), one sample earlier the master dumps alone, one later the pair dump is
       whole.
     - ``top_events``
   * - ``pair_commit_meets_own_off_slot``
     - Slot 3 of pair 2/3 is turned OFF by a commit of its own, and master 2 dumps alone. A pair
       commit 2/3 without ``START`` is then written for the master's dump at sample k, and a SINGLE
       commit to slot 3 is taken between slot 3's visit in frame k - 1 and the master's read cycle in
       frame k. Slot 3 takes its own config at once and the pair's SLAVE config at the end of the
       visit, so ``SLOT_STATUS_STATE`` of slot 3 reads ROLE 3 afterwards and pair dumps follow. The
       status reads (ROLE, GENERATION, CONFIG_PENDING, RESTART_PENDING), every dump and update and
       the records against the model.
     - ``top_events``
   * - ``pair_commit_meets_own_start``
     - Single 3 gets a start of its own due 200 samples ahead, and then a pair start 2/3 whose apply
       index has passed. Slot 3 becomes master 2's slave at once and reads ROLE 3 with
       CONFIG_PENDING and RESTART_PENDING set. At its apply sample its own config applies at once
       with the restart, it reads ROLE 1 with nothing pending, and its first dump comes a period
       later on its own carrier word while master 2 dumps alone. Status reads, dumps, updates and
       records against the model.
     - ``top_events``
   * - ``pair_commit_meets_own_loop_sets``
     - Coefficient set 0 has wide loops (PLL 200 Hz, FLL 50 Hz, DLL 10 Hz) and set 5 narrow ones (30,
       10 and 2 Hz). Single 3 on set 5 gets a second start of its own (carrier 5000, due 150 samples
       ahead, written at least 300 samples before its next dump), and then a pair start 2/3 whose
       apply index has passed and whose slave config names set 0. Slot 3 is master 2's slave until
       its own start applies and then runs as a single on set 5. Its carrier frequency and code rate
       words at four epochs after the restart, every dump, update and record, and the status reads
       against the model.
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
       records, the invariants, counts and events against the model.
     - ``top_events``
   * - ``parity_state_reload``
     - The tracked slave's active config word flipped: ``STATE_PARITY`` with detail 0, reload from
       the shadow, re-seed with a slip and VALID again. A running single with its shadow and active
       config both flipped is turned OFF with detail bit 0 set. Dumps, records, the invariants and
       events against the model.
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
   * - ``range_checked_writes``
     - Every register that range-checks its written field (``RING_READ_INDEX`` of each ring with a
       size of 100, ``SLOT_STATUS_INDEX``, ``EPOCH_PERIOD`` and ``COMMIT``) is written with reserved
       bits set around a legal field and with illegal fields, with and without reserved bits
       (``EPOCH_PERIOD`` has none). A legal field gets ``OKAY`` and reads back alone (``COMMIT``
       reads 0), an illegal one gets ``SLVERR`` and leaves the register as it was, and a refused
       commit reports its lowest reason in ``COMMIT_STATUS``, all from the model's write rules. ``COMMIT_COUNT`` and ``COMMIT_REJECT_COUNT`` must match.
     - ``top_chain``

Measured on seed 1, each with ``make test BENCH=top_events TESTCASE=<test>``:

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Behaviour
     - Figure
     - Test
   * - Commit offered to commit taken by the correlator
     - 4 cycles
     - ``commit_at_dump_single``
   * - Records checked against the model and the invariants
     - 62 records, 31 carrier phases (single), 93 and 62 (pair), 42 and 21 across 13 restarts
     - ``commit_at_dump_single``, ``commit_at_dump_pair``, ``restart_at_visit``
   * - Records and carrier phases with all 16 slots active
     - 352 records over 22 epochs, 325 carrier phases (317 with the gap)
     - ``mixed_modes``, ``fifo_gap_all_slots``
   * - Events within the storm (from 64 samples before it to 128 after)
     - 18 events from six units (ingress, correlator, chain tail, acquisition, measurement, DMA), and
       6 pairs of events of different sources taken against their sample order, such as a chain
       tail event of sample 9,038 read after ingress events of samples 9,039 and 9,042
     - ``event_order_sources``
   * - Write offered to its action, ``IRQ_STATUS`` clear and ``IRQ_ENABLE``
     - 4 cycles each
     - ``irq_set_meets_clear``
   * - ``EVENT_POP`` on the empty queue, offered before the entry of a new event
     - removes nothing when offered 4 or more cycles before, removes the new event when offered 3 or
       fewer
     - ``event_pop_meets_push``

The required corner cases and invariants are covered at the top as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requirement
     - Tests
   * - Shadowed write in the cycle of that slot's dump, single and pair commit
     - ``commit_at_dump_single``, ``commit_at_dump_pair`` (restarts: ``restart_at_visit``,
       ``slave_slot_start_at_dump``)
   * - FIFO gap skipped identically by every slot, all 16 active
     - ``fifo_gap_all_slots``
   * - Mixed run-time modes with every slot active
     - ``mixed_modes``, ``fifo_gap_all_slots``
   * - One sample index per epoch, slave code phase equal to the master's, carrier phase equal to the
       sum of applied increments
     - ``commit_at_dump_single``, ``commit_at_dump_pair`` (across configuration updates),
       ``restart_at_visit`` (across restarts), ``mixed_modes`` and ``fifo_gap_all_slots`` (both),
       ``parity_code_ram``, ``parity_state_reload``, ``event_order_sources``
   * - Parity error of a code or state RAM word flipped by the testbench
     - ``parity_code_ram`` (code RAM), ``parity_state_reload`` (active and shadow config tables),
       ``restart_parity_recovery``, ``parity_update_entry`` and ``state_generation_recovery`` in
       ``top_acq`` (restart, update and state tables, the state table in its generation field only)
   * - Event queue read through the registers, order across sources
     - every test here reads its events through the event words, ``event_order_sources`` for the
       order, ``event_pop_meets_push`` for a pop meeting a new event

Each interrupt bit is raised by its source, kept off ``irq`` while masked with ``IRQ_STATUS`` still
set and ``IRQ_PENDING`` clear, drives ``irq`` once enabled and is cleared by its own clear, in the
test below.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Name
     - Test
   * - 0
     - ``EVENT``
     - ``irq_host_and_acquisition``
   * - 1
     - ``EVENT_DROP``
     - ``parity_code_ram``
   * - 2
     - ``MEAS_RECORD``
     - ``irq_epochs_and_rings``
   * - 3
     - ``NAV_RECORD``
     - ``irq_nav_ring``
   * - 4, 5
     - ``ACQ_RECORD``, ``ACQ_DONE``
     - ``irq_host_and_acquisition``
   * - 6, 7, 8
     - ``EPOCH``, ``EPOCH_SKIP``, ``RING_DROP``
     - ``irq_epochs_and_rings``
   * - 9, 10
     - ``COMMIT_ERROR``, ``PUSH_ERROR``
     - ``irq_host_and_acquisition``
   * - 11
     - ``FE_UNDERFLOW``
     - ``reset_fe_alone``
   * - 12
     - ``FE_OVERFLOW``
     - ``irq_fe_overflow``
   * - 13
     - ``FE_GAP``
     - ``fifo_gap_all_slots``
   * - 14
     - ``FE_STUCK``
     - ``ingress_stuck_bit`` (``top_ingress``)
   * - 15
     - ``FE_BLANK``
     - ``ingress_pulse_pair`` (``top_ingress``)
   * - 16
     - ``MEAS_RING_ERR``
     - ``irq_epochs_and_rings``, cleared through ``RING_STATUS``
   * - 17
     - ``NAV_RING_ERR``
     - ``irq_nav_ring``, cleared through ``RING_STATUS``
   * - 18
     - ``ACQ_RING_ERR``
     - ``irq_host_and_acquisition``, cleared through ``RING_STATUS``
   * - 19
     - ``FE_WINDOW``
     - ``ingress_histograms`` (``top_ingress``), and ``irq_set_meets_clear`` for a set meeting a
       clear or an enable

The interface gives an order across sources only for events offered in the same cycle (lower type
first), and that cycle is not visible at the top. So ``event_order_sources`` checks the order within
each source exactly and nothing across sources. Software orders events across sources by their
sample indices, and those are checked in the comparison of each source with its model.

A gap or blank event that arises while the previous one of its source still waits for the queue is
merged into it. ``GAP_RUN_COUNT`` and ``BLANK_RUN_COUNT`` count every run start whatever became of
its event, so the events taken plus those merged, dropped or turned off add up to the counts. A
merge needs the queue to pass over the ingress events for a whole frame, which no top-level test
makes, so merges are made in the fe bench by ``run_counts_merged``. It holds the event port not
ready over four bursts of gap runs and pulse runs, one stream's pulses to a burst, and checks the
counters against the runs of the stimulus and the model, and the events taken against the model's
prediction of the merges. At seed 1 it saw 25 gap runs and 28 pulse runs, of which 5 and 8 came
out as events and 20 and 20 merged. At the top,
``ingress_run_counts`` fills the queue so that events are dropped and turns the events off for a
second burst.

A window end merges in the same way into the ``FE_WINDOW`` event that still waits, and
``SEQUENCE`` then steps over the merged windows. The fe bench holds its event port not ready for
both kinds of merge and predicts the events taken with the ingress model.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - What it checks
     - Bench
   * - ``run_counts_merged``
     - Gap runs and pulse runs in four held bursts, as above. Run counters against the stimulus and
       the model, events taken and merges against the counts.
     - ``fe``
   * - ``window_events_held_back``
     - Windows of 10 frames under a hold of 40 frames, then windows of 64 frames under a hold over
       four of them, with one bit held at one level in the third, fifth and seventh. The
       ``FE_WINDOW`` events taken equal the model's merge in order, each ``SEQUENCE`` step is one
       plus the windows merged in between, and every window is published with its status, stuck
       registers, histogram and the pulse that sets ``FE_STUCK``. At seeds 1, 2 and 3
       (``make test BENCH=fe TESTCASE=window_events_held_back SEED=1``), 15 windows gave events for
       windows 1, 2, 6 to 9 and 13 to 15, the others merged, and two newly stuck windows (10 and 12)
       merged while a third (14) set ``NEW_STUCK`` in its event.
     - ``fe``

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
   * - ``ingress_run_counts``
     - Gap runs of 1 to 3 samples and pulse runs of 1 or 2 samples on one to four streams, 100 runs
       in a first burst and 30 in a second with ``GAP_EVENT_OFF`` and ``BLANK_EVENT_OFF`` set.
       ``GAP_RUN_COUNT`` and ``BLANK_RUN_COUNT`` read over AXI4-Lite equal the runs of the stimulus
       and the model, the first burst fills the queue, the events read are each source's first
       events of the model, and the events read plus ``EVENT_DROP_COUNT`` equal the first burst's
       runs. Frames against the model. At seed 1, 65 gap runs and 163 pulse runs, 64 events read
       and 120 dropped.
     - ``top_ingress``
   * - ``ingress_reset_core_mid_window``
     - Core reset in the middle of a window with blanking on. Every ingress register and histogram word
       reads its reset value, no window runs until ``INGRESS_WINDOW`` is written again, and the
       windows after that match the model.
     - ``top_ingress``
   * - ``ingress_fe_reset_every_cycle``
     - ``fe_rst_n`` alone falls once in each of the 16 core cycles of a frame, under a pair and
       three singles, each held until the third falling edge of ``fe_clk``. The first blank frame is
       the one the interface gives for that cycle (``bk_model.ingress.first_blank_after_fe_reset``),
       ``UNDERFLOW_COUNT`` grows by exactly one and the ``FE_UNDERFLOW`` event carries that frame,
       the frames before it and from the refill on are the stream's in order, and a write offered
       in the first core cycle after the release is taken. Dumps, updates and records against the
       chain model. In a zero-delay simulation an asynchronous clear of the read side and the
       synchronized fall differ only in the cycle from which the FIFO reads empty, so the test
       checks that cycle and cannot show a hazard of a clear under core registers that the fe
       reset does not reset.
     - ``top_ingress``

Top level: host port
--------------------

These tests run in the ``top`` bench, and their checks look only at the pins of the AXI4-Lite slave
and the AXI4 master, so they stay valid whatever the register block and the DMA engine do inside. The AXI4-Lite
channels are driven cycle by cycle, and on every access the slave's side of the protocol is checked
as well: a response comes only in a cycle after its request was taken (AW and W both, for a write),
it keeps its value while ``bready`` or ``rready`` is low, and every request gets exactly one.
Responses and read data are expected from the register map of the model package and the write
rules of the interface specification. The fe side is held in reset, so every frame is blank and
the registers that the tests read change only through the tests' own writes.

A read may return any value its register held between the cycle the read was offered and its
response, because a write acts somewhere between the cycle its address and data are both up and its
own response. Where a write had address and data both up in or before the cycle the read was
offered, and every earlier write had been answered, the read must return the written value. That is
the interface's rule for a write and a read that wait together.

.. list-table::
   :header-rows: 1
   :widths: 28 57 15

   * - Test
     - What it checks
     - Bench
   * - ``axil_write_read_same_cycle``
     - Every writable global register (``CONTROL``, ``SCRATCH``, ``INGRESS_CTRL``, ``BLANK_CTRL``,
       ``INGRESS_WINDOW``, ``BLANK_HOLD``, ``IRQ_ENABLE`` and the four epoch registers) and 14 more
       from the DMA, staging, acquisition, slot status, table and code RAM windows, each written
       while a read of the same register is offered in the cycle that address and data are both up.
       The address or the data also go up 1 to 4 cycles ahead, the read also 1 and 3 cycles behind,
       and once ``bready`` is held low for 40 cycles. The read returns the written value under the
       register's mask, or the old value with ``SLVERR`` for a refused write (``EPOCH_PERIOD`` below
       1,024, ``SLOT_STATUS_INDEX`` of 16 or more, strobes other than ``4'b1111``).
     - ``top``
   * - ``axil_random_traffic``
     - 24 batches of 20 to 40 writes and 20 to 40 reads over four writable and two fixed addresses
       each (``ID``, ``BUILD_CONFIG``, reserved and unmapped words), with random address bits [1:0],
       random gaps, AW and W in either order, and random ``bready`` and ``rready`` with holds of 20
       to 90 cycles. Every fourth batch runs back to back with both ready signals high. Read data
       under the rule above, every response (``SLVERR`` for refused, partial-strobe and unmapped
       writes) and a final read of every address.
     - ``top``
   * - ``axil_address_decode``
     - Every word from 0x00000 to 0x023FC, the first and last two words of each code RAM, a sample
       of each code RAM's unmapped tail and a sample of the gaps up to 0xFFFFC, read back to back.
       Registers read their reset values with ``OKAY``, reserved words 0 with ``OKAY`` and all other
       words 0 with ``SLVERR``. Every reserved and unmapped word of the sweep is then written with
       all ones (``OKAY`` and ``SLVERR``), and a second sweep must read exactly as the first.
     - ``top``
   * - ``dma_records_backpressure``
     - 16 singles on Gold codes with random carrier and code rate words run on blank frames for five
       epochs of 16 records into ring 0, while the memory pauses ``AWREADY``, ``WREADY`` and
       ``BVALID`` at random and holds each low for 20 to 90 cycles now and then. Each burst's
       address, ID, length, size, type and ``DMA_CTRL`` attributes, eight beats with all strobes
       and ``wlast`` on the eighth alone, AW and W held while they wait, no beat before its address
       is offered and a beat in every cycle in which an offered address still has beats left, at
       most four bursts outstanding, ``RING_WRITE_INDEX`` read during traffic between the responses
       taken before and after the read, and every record in memory against the chain model. The
       ring is then disabled, which keeps both indices, and enabled again, which clears them. The
       test also fails if four bursts were never outstanding or fewer than eight beats went out
       while their address waited.
     - ``top``
   * - ``ring_registers_enabled``
     - Each ring in turn, with no records. Base, size and read index are written while it is
       disabled, and ``FULL`` follows the registers for read indices 0, 1, 2 and size - 1. Enabling
       clears the read index. While enabled, writes of ``RING_BASE_LO``, ``RING_BASE_HI`` and
       ``RING_SIZE`` get ``SLVERR`` and change nothing, even when they carry the value held, the
       read index still takes values below the size and refuses the rest, and the next ring's base
       stays writable. Disabling keeps the read index, and sizes 1 and 0 read ``FULL``.
     - ``top``

Measured on seed 1, each with ``make test BENCH=top TESTCASE=<test>``:

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Behaviour
     - Figure
     - Test
   * - Write and read pairs offered together
     - 229 pairs, 225 over 25 registers and 4 partial-strobe writes of ``SCRATCH``
     - ``axil_write_read_same_cycle``
   * - Accesses in random traffic
     - 719 writes and 712 reads, 434 of the reads overlapping a write of their address
     - ``axil_random_traffic``
   * - Addresses swept
     - 2,678 addresses read twice, 1,846 of them written as reserved or unmapped
     - ``axil_address_decode``
   * - Bursts under pauses
     - 80 bursts, 4 outstanding at most, 87 beats taken while their address waited, 776
       ``RING_WRITE_INDEX`` reads during traffic
     - ``dma_records_backpressure``

The order of a read and a write that waits behind an earlier write's held response is not checked,
because the interface says nothing of it. Only ring 0 carries records in ``dma_records_backpressure``,
so the round robin between rings is not checked at the pins, and the ``AWID`` of rings 1 and 2 is
checked only in the DMA bench. No error response is given under pauses here. ``dma_error`` in
``top_chain`` gives one without pauses, and the DMA bench's ``random_traffic`` gives them with
pauses.

Cover points
------------

The cover points are SVA cover properties in ``dv/cover/``, bound into the units they watch, and
``make coverage-report`` fails when a run of ``make test COVERAGE=1`` leaves one of them unreached.
They name the states and meetings that a test must reach, for example every transition of the
channel and slave state machines (``bk_cover_integ_tail.sv``), a start or a handoff held 16 cycles
by the generation step limit, and a commit taken while the job queue holds its handoff decision,
which then waits in the correlator's port buffer (``bk_cover_corr_restart.sv``).

Proofs
------

``formal/README.rst`` lists every proof with its properties. The rows below are the ones whose scope
changed with the latest fixes.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Proof
     - What it covers
     - Run
   * - ``integ_events``
     - The event queue with all eight sources free, the front end's handshake port included, and
       one skid entry per handshake source. Order, occupancy, drops, accounting, the ready rule and
       the type priority are its properties. They are proved complete by k-induction at depth 4,
       with lemmas that tie the queue's skid entries and storage to the harness's copy.
     - ``make formal``
   * - ``acq_queue``
     - The job queue with the handoff unit replaced by a stand-in of any latency. Eight properties
       are proved by PDR with induction lemmas, and the other five hold to depth 30, which holds a
       job with its handoff, a commit during a handoff computation, and a request dropped after a
       restart of its slot.
     - ``make formal``
   * - ``corr_entries``
     - ``a_pair_together`` runs in simulation only, in the ``formal_corr_entries`` bench, because
       bmc reached depth 25 and its first check is at cycle 26.
     - ``make formal``

Continuous integration
----------------------

CI runs every test of this plan except the long tests below, and ``make test-long`` runs those
too. A test moves to the long list only where a CI test shows the same feature or target at a
smaller size and no cover point depends on it, and the tests that found a fault stay in CI.
``acq_commit_at_decision`` stays for its cover point (a commit held while the job queue decides).
``pull_in_doppler`` and ``slip_limit`` failed until bk_loop took negative coefficient exponents, so
they stay. The long test
``recovery_long_integration`` found two handoff faults. Its CI-sized form,
``recovery_long_integration_short``, stays in CI, and so do the unit tests that now hold the two
rules (``acqq_request_after_restart`` and ``acqq_handoff_fine_period``). A planted fault always runs
its own named test, long or not.

Long tests
~~~~~~~~~~

The last column gives the commit of the test's latest run, whose figures the README and the result
rows of this plan give.

.. list-table::
   :header-rows: 1
   :widths: 26 12 42 20

   * - Test
     - Bench
     - What it measures
     - Last run
   * - ``acq_target_search``
     - ``acq_product``
     - the target search of 2,046 hypotheses, 21 bins and 4 ms in under 1.5 million cycles
     - ``433b39f``
   * - ``loop_pullin_sweep_full``
     - ``loop``
     - pull-in from -5 kHz to +5 kHz in 500 Hz steps and at +2.46 kHz, 88 masters
     - ``0f172ee``
   * - ``integ_blockage_40``
     - ``integ``
     - the 50 ms blockage at 40 dB-Hz, for information
     - ``d222b79``
   * - ``integ_false_flags_45``
     - ``integ``
     - false flags at 45 dB-Hz, for information
     - ``d222b79``
   * - ``update_latency``
     - ``top_full``
     - update latency at the product size over four dump samples
     - ``d98ba82``
   * - ``slave_relock``
     - ``top_chain``
     - the 50 ms blockage of the target end to end, 1.1 million samples
     - ``d98ba82``
   * - ``pair_track``
     - ``top_chain``
     - relative phase of a pair end to end, from the measurement ring
     - ``d98ba82``
   * - ``recovery_long_integration``
     - ``top_acq``
     - a 20-period single shaded at no particular epoch, lost and reacquired
     - ``d98ba82``
   * - ``acq_handoff_long_integration``
     - ``top_acq``
     - a 20-period single started by a handoff, back to 20 periods at a secondary-code epoch
     - ``d98ba82``
   * - ``acq_capture_if``
     - ``top_acq``
     - acquisition at IF 0, +2.5, -2.5 and +4.5 MHz, and the loss without the capture wipe
     - ``d98ba82``
   * - ``recovery_setting_satellite``
     - ``top_acq``
     - reacquisition retries after ``REACQ_DELAY`` alternating with software jobs
     - ``d98ba82``
   * - ``relative_phase_long``
     - ``top_track``
     - relative phase over 1,000 dumps after TRACK on the short code
     - ``d98ba82``
   * - ``nav_secondary_128``
     - ``top_track``
     - one 128-period symbol over 300,000 samples
     - ``d98ba82``
   * - ``nav_secondary_128_short``
     - ``top_track``
     - one 128-period symbol, the restart placed from the sync bit
     - ``d98ba82``
   * - ``nav_secondary_10``
     - ``top_track``
     - symbol packets of a 10-chip secondary code
     - ``d98ba82``
   * - ``band_check_step``
     - ``top_track``
     - a step that only the between-band check sees
     - ``d98ba82``
   * - ``band_check_coast``
     - ``top_track``
     - a coasting L5 slave beside a healthy L1 slave
     - ``d98ba82``
   * - ``slip_master_antenna``
     - ``top_track``
     - slips on the master's antenna
     - ``d98ba82``
   * - ``half_cycle_wrap``
     - ``top_track``
     - a relative phase held at the half-cycle wrap end to end
     - ``d98ba82``
   * - ``data_edge_in_integration``
     - ``top_track``
     - data-bit edges inside a master's integration end to end
     - ``d98ba82``
   * - ``restart_mark_start``
     - ``top_track``
     - records after a start of a tracking master
     - ``d98ba82``
   * - ``restart_mark_sixteen``
     - ``top_track``
     - 16 starts between two jobs of a master
     - ``d98ba82``
   * - ``slip_sizes``
     - ``top_track``
     - slips of 0.5, 1, 2 and 3 cycles on a tracking pair end to end
     - ``d98ba82``
   * - ``acq_handoff_gold``
     - ``top_acq``
     - acquisition and handoff of a Gold-code pair end to end
     - ``d98ba82``

CI tests of each feature and target
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every feature keeps an end-to-end test at the top level in CI, and every target the test that
measures it at the smallest size that shows it.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature or target
     - CI test at the top
     - CI test in a unit bench
   * - Sample ingress, DC removal, histograms, blanking, gaps, overflow, stuck bits
     - ``top_ingress`` (every test), ``dc_removal``, ``fe_gaps``, ``fe_overflow``
     - ``fe`` bench
   * - Capture and replay with the Doppler wipe
     - ``acq_handoff_memory``, ``acq_no_signal_reuse``
     - ``acqq_capture_wipe``, ``acqq_reuse``
   * - Acquisition array, winner and ties
     - ``acq_handoff_memory``, ``acq_tie_lowest``
     - ``acq_winner_random``, ``acq_ties``
   * - Acquisition pass within 1,024 cycles
     -
     - ``acq_product_pass``
   * - Job queue, tests, handoff and cancel
     - ``acq_handoff_memory``, ``acq_handoff_cancel``, ``acq_commit_at_decision``,
       ``recovery_master_lost``
     - ``acqq_order``, ``acqq_pass_tests``, ``acqq_reacq_retry``, ``acqq_commit_around_decision``
   * - Code generators: Gold, memory, BOC(1,1), secondary code
     - ``acq_handoff_memory``, ``mixed_modes``
     - ``corr_gold``, ``corr_memory``, ``corr_boc``, ``corr_secondary``
   * - Correlator lanes, roles and dumps
     - ``top_pair_dumps``, ``mixed_modes``
     - ``corr_random``, ``corr_roles``, ``corr_epoch_adjust_periods``
   * - Loop processor, discriminators and write-back
     - ``mixed_modes``, ``slip_limit``
     - ``loop_bitexact``, ``loop_modes``
   * - Relative phase within 0.02 cycle RMS
     -
     - ``loop_rel_phase_accuracy``
   * - Pull-in from 100 Hz off
     - ``pull_in_doppler``
     - ``loop_pullin_sweep``
   * - CORDIC phase error within 1/4096 cycle
     -
     - ``loop_cordic_accuracy``
   * - Update latency within 256 samples
     - ``update_latency`` (``top_chain``, test size), ``update_latency_short`` (``top_full``)
     -
   * - Lock indicator, C/N0, bit and secondary-code sync, symbols
     - ``nav_bit_sync``, ``recovery_long_integration_short``
     - ``integ_cn0_accuracy``, ``integ_bitexact``, ``integ_symbol_saturation``,
       ``integ_epoch_adjust_edge``
   * - Slips flagged within two epochs, false flags
     - ``slip_limit``
     - ``integ_slip_rate``
   * - Between-band check
     - ``band_check_slip``
     - ``integ_between_band_in_flight``, ``integ_between_band_coast``, ``integ_epoch_interval``,
       ``integ_odd_slot_commits``
   * - Blockage and re-lock within 30 dumps
     - ``recovery_slave_blockage``, ``blockage_short``
     - ``integ_blockage``
   * - Parity, loss of lock, re-seed, handoff to reacquisition
     - ``parity_code_ram``, ``parity_state_reload``, ``recovery_master_lost``, ``band_check_slip``
     - ``integ_parity_reload``, ``integ_states``, ``integ_reseed``, ``integ_reacq_handoff``,
       ``integ_degraded_noise``, ``integ_degraded_fade``
   * - 20-period integration after a handoff and after a loss
     - ``recovery_long_integration_short``
     - ``acqq_handoff_fine_period``
   * - Restart marks and re-paired slaves
     - ``restart_mark_slave_init``
     - ``corr_restart_mark``
   * - Event queue and interrupts
     - ``event_order_sources``, ``irq_host_and_acquisition``, ``irq_epochs_and_rings``
     - ``integ_events``
   * - Measurement records and the invariants
     - ``mixed_modes``, ``commit_at_dump_single``
     - ``epochs_and_records``
   * - Registers, shadowed configuration, DMA rings
     - ``reg_access_types``, ``range_checked_writes``, ``commit_at_dump_pair``, ``dma_backpressure``,
       ``dma_full_ring``, ``axil_write_read_same_cycle``, ``axil_random_traffic``,
       ``axil_address_decode``, ``dma_records_backpressure``, ``ring_registers_enabled``
     - ``dma`` bench
   * - Each reset alone in mid-traffic, and an access in the first cycle after it
     - ``reset_core_alone``, ``reset_fe_alone``, ``core_reset_alone``, ``axil_after_reset``,
       ``ingress_reset_core_mid_window``, ``ingress_reset_fe_mid_window``,
       ``ingress_fe_reset_every_cycle``, ``dma_reset_mid_burst``
     - ``corr_reset``, ``loop_reset``, ``integ_reset``, ``acqq_reset``, ``fe_reset_mid_traffic``,
       ``fe_reset_every_cycle``
   * - A master losing lock while its slave has signal
     - ``recovery_master_lost``
     - ``integ_master_lost``
   * - A relative phase at the half-cycle wrap
     -
     - ``loop_rel_half_wrap``, ``corr_rel_half_wrap``
   * - A data-bit edge inside an integration
     -
     - ``loop_bit_edge``
   * - A shadowed write on the cycle of its slot's dump
     - ``commit_at_dump_single``, ``commit_at_dump_pair``
     - ``corr_commit_at_dump``
   * - A FIFO gap that every slot skips identically
     - ``fifo_gap_all_slots``
     - ``corr_gaps``

Known gaps
----------

The job queue bench starts its sample index at 0 and runs about 54,000 samples, so no handoff sum
carries into bit 24 of the sample index. The carry selects of the handoff's start sample are
therefore checked only where a test runs past that point, and no CI test does. A bench test that
starts the sample index just below 2^24 would close this.

A zero-delay simulation cannot show an fe reset that clears the FIFO's read side part-way through
a ``clk`` period, which is why the core side takes that reset on a ``clk`` edge. The fe bench's
``fe_reset_every_cycle`` checks the first blank frame and the single underflow for a fall in every
cycle of a frame, but it sees the reset only at the edges, as the hardware would with no delays.

The lane model knows the outcome of a parity error in a state word only where every flipped bit
lies in the generation field (``corr_state_generation_parity`` and ``state_generation_recovery``
flip those bits). A flipped restart mark of a slave, which the tracking specification's Bad state
words section also covers, is not modelled and no test flips it.

Lock detector and integrity manager (bk_lock, bk_integ)
=======================================================

Every dump of a single or of a master and slave pair is one job of the dump
chain. bk_integ takes the job from the correlator, looks up the slot's channel
state and picks the loop modes, and hands the job to bk_loop. When the loop is
done, bk_lock measures the phase-lock indicator, the C/N0, frequency lock, bit
and secondary-code sync and collects navigation symbols. bk_integ then gives
the job its verdict: it moves the channel state machines, detects slips, writes
the status table, queues events and reacquisition requests, and its update
writer turns the loop output into the loop update that goes back to the lane.
Beside the chain, bk_integ runs the between-band check for the measurement
unit, answers slot status reads and holds the event queue.

All arithmetic below is exact integer arithmetic on the stated widths, so a
model written from this page matches the RTL bit for bit. ``>>`` on a signed
value is an arithmetic shift (floor), ``clamp(v, lo, hi)`` limits ``v`` to the
closed range, ``abs`` is the exact absolute value and ``mod`` gives a result in
``0 .. n - 1``. Sample indices are 48 bits and compared modulo 2^48: ``a`` is
*at or before* ``b`` when ``(b - a) mod 2**48`` is below 2^47.

Job flow
--------

A job passes five places in order, and jobs never overtake each other.

=========  ====================================================================
Place      Work
=========  ====================================================================
head       bk_integ takes the dump, reads the status entries and pending flags
           of the slot (and of its slave for a pair), picks the loop modes and
           coefficient sets, and offers the job to bk_loop
loop       bk_loop computes discriminators and new NCO words (see the loop
           processor document)
lock       bk_lock reads its lock rows, computes the lock results, writes the
           rows back and collects symbols
tail       bk_integ reads the status entries again, runs the state machines,
           writes the status entries and their epoch copies, queues events and
           reacquisition requests and sends the loop write-back
writer     the update writer checks the generation and offers the loop update
           to bk_corr
=========  ====================================================================

In the cycle after bk_loop accepts a job, the head pushes the job's context
(the dump fields and head decisions that the later places need) into bk_lock,
which keeps them in a four-entry queue in step with the jobs held by bk_loop.
bk_lock takes a loop result and the oldest context together. The three units connect
as below, and a bench of the integrity manager builds the same chain.

=====================================  =====================================
From                                   To
=====================================  =====================================
bk_corr ``dump_valid``, ``dump``       bk_integ ``dump_valid``, ``dump``
bk_integ ``dump_ready``                bk_corr ``dump_ready``
bk_integ ``loop_job_*``                bk_loop ``job_*`` (``job_valid`` ...)
bk_loop ``job_ready``                  bk_integ ``loop_job_ready``
bk_integ ``ctx_valid``, ``ctx``        bk_lock ``ctx_valid``, ``ctx``
bk_loop ``out_valid``, ``out``         bk_lock ``loop_valid``, ``loop_out``
bk_lock ``loop_ready``                 bk_loop ``out_ready``
bk_lock ``result_valid``, ``result``   bk_integ ``lock_valid``, ``lock_result``
bk_integ ``lock_ready``                bk_lock ``result_ready``
bk_integ ``loop_wb_*``                 bk_loop ``wb_valid``, ``wb_slot``,
                                       ``wb_accept``
bk_integ ``update_valid``, ``update``  bk_corr ``update_valid``, ``update``
bk_corr ``update_ready``               bk_integ ``update_ready``
=====================================  =====================================

A job reads each table at its place and writes it back at the end of that
place. Two jobs of one slot are at least 512 samples apart, far longer than the
chain, so no job ever sees another's partial state. The chain is the only
writer of the status table and the lock rows. Everything else that must change
a slot's status (the between-band check and the correlator's parity reports)
sets a per-slot pending flag that the slot's next job folds in.

Every place accepts a job at least once every 16 cycles. The head accepts a
dump in the first cycle after reset. From a dump taken at the head to the loop
update offered by the writer the chain takes bk_loop's 60 cycles plus the
figures of `Timing`_, and less than 200 cycles in all when nothing waits.

Ports of bk_lock
----------------

bk_lock takes ``parameter bk_pkg::bk_cfg_t CFG`` and the type parameters
``ctx_t`` (default ``bk_integ_pkg::bk_ctx_t``), ``loop_out_t``
(``bk_pkg::bk_loop_out_t``), ``result_t`` (``bk_integ_pkg::bk_lock_result_t``),
``record_t`` (``bk_pkg::bk_record_t``) and ``sec_entry_t``
(``bk_pkg::bk_sec_entry_t``).

==================  ===  ========================  =============================================
Port                Dir  Width or type             Meaning
==================  ===  ========================  =============================================
``clk``             in   1                         core clock
``rst_n``           in   1                         core reset, active low, asynchronous
``ctx_valid``       in   1                         a job entered bk_loop; push its context
``ctx``             in   ``ctx_t``                 the job's context from the head
``loop_valid``      in   1                         bk_loop ``out_valid``
``loop_ready``      out  1                         to bk_loop ``out_ready``
``loop_out``        in   ``loop_out_t``            bk_loop ``out``
``result_valid``    out  1                         a lock result is offered to the tail
``result_ready``    in   1                         the tail takes it
``result``          out  ``result_t``              context, loop output and lock results
``thresholds``      in   ``logic [15:0][31:0]``    threshold words
``sec_table``       in   ``sec_entry_t [8]``       secondary-code table
``nav_valid``       out  1                         a navigation packet is offered
``nav_ready``       in   1                         the DMA engine takes it (ring 1)
``nav_packet``      out  ``record_t``              the packet, words as in the interface
``nav_drop_count``  out  32                        packets dropped because the packet queue was full
``parity_count``    out  32                        lock rows that failed their parity check
==================  ===  ========================  =============================================

``ctx_valid`` has no ready. It must be high exactly in the cycle after each
cycle in which bk_loop accepts a job, so the queue never holds more than four
contexts. bk_loop gives a result no sooner than 60 cycles after it accepts the
job, so the context is always queued first. ``loop_ready`` is a register. It is
high while the queue holds a context, a job entry is free for the result and
no slave part is being issued, and it is low in the first cycle after reset.
The result port is valid and ready, ``result_valid`` does not depend on
``result_ready``, and ``result`` comes from a register that drives nothing but
the port.

Ports of bk_integ
-----------------

bk_integ takes ``CFG`` and the type parameters ``dump_t``, ``loop_out_t``,
``update_t``, ``event_t``, ``commit_t``, ``meas_status_t``
(``bk_pkg::bk_meas_status_t``), ``slot_status_t``
(``bk_pkg::bk_slot_status_t``), ``reacq_t`` (``bk_pkg::bk_reacq_t``), ``ctx_t``
and ``result_t``. ``SLOTS`` is ``CFG.lanes * CFG.slots_per_lane``, ``PAIRS``
is ``SLOTS / 2`` and ``LANES`` is ``CFG.lanes``.

=================================  ====  =======================  ==============================================
Port                               Dir   Width or type            Meaning
=================================  ====  =======================  ==============================================
``clk``, ``rst_n``                 in    1                        core clock and reset
``sample_index``                   in    48                       current sample index (``frame.index``)
**chain**
``dump_valid``                     in    1                        bk_corr dump offered
``dump_ready``                     out   1                        dump taken
``dump``                           in    ``dump_t``               single or pair dump
``loop_job_valid``                 out   1                        to bk_loop ``job_valid``
``loop_job_ready``                 in    1                        bk_loop ``job_ready``
``loop_job_dump``                  out   ``dump_t``               to bk_loop ``job_dump``
``loop_job_mode``                  out   ``bk_loop_mode_e``       to bk_loop ``job_mode``
``loop_job_rel_mode``              out   ``bk_loop_mode_e``       to bk_loop ``job_rel_mode``
``loop_job_pull_in_set``           out   3                        to bk_loop ``job_pull_in_set``
``loop_job_track_set``             out   3                        to bk_loop ``job_track_set``
``ctx_valid``                      out   1                        to bk_lock ``ctx_valid``
``ctx``                            out   ``ctx_t``                to bk_lock ``ctx``
``lock_valid``                     in    1                        bk_lock ``result_valid``
``lock_ready``                     out   1                        to bk_lock ``result_ready``
``lock_result``                    in    ``result_t``             bk_lock ``result``
``loop_wb_valid``                  out   1                        to bk_loop ``wb_valid``
``loop_wb_slot``                   out   7                        to bk_loop ``wb_slot``
``loop_wb_accept``                 out   1                        to bk_loop ``wb_accept``
``update_valid``                   out   1                        loop update offered to bk_corr
``update_ready``                   in    1                        bk_corr took it
``update``                         out   ``update_t``             the update
**correlator status and parity**
``corr_status_slot``               out   7                        to bk_corr ``status_slot``
``corr_status_role``               in    2                        bk_corr ``status_role``
``corr_status_generation``         in    4                        bk_corr ``status_generation``
``corr_status_config_pending``     in    1                        bk_corr ``status_config_pending``
``corr_status_restart_pending``    in    1                        bk_corr ``status_restart_pending``
``state_error_valid``              in    ``LANES``                bk_corr channel-state parity reports
``state_error_slot``               in    ``LANES`` x 7            slot of each report
``commit_taken``                   in    1                        bk_corr ``commit_written_valid``
``commit``                         in    ``commit_t``             bk_corr ``commit_written``
**reacquisition**
``reacq_valid``                    out   1                        reacquisition request offered
``reacq_ready``                    in    1                        bk_acqq took it
``reacq``                          out   ``reacq_t``              slot, sample index, carrier and code words,
                                                                  generation
``reacq_delay``                    in    32                       ``REACQ_DELAY`` register
``lost_map``                       out   ``SLOTS``                bit s is 1 while slot s is a LOST master or
                                                                  single
**measurement**
``epoch_taken``                    in    1                        bk_meas took an epoch (pulse)
``epoch_last``                     in    48                       sample of that epoch
``band_valid``                     in    1                        bk_meas offers a slave phase or the end
``band_ready``                     out   1                        taken
``band_slot``                      in    7                        the slave slot
``band_phase``                     in    48                       its relative phase after the epoch sample
``band_end``                       in    1                        end of the epoch's phases
``verdict_valid``                  out   1                        the check is done (pulse)
``verdict_slip``                   out   ``SLOTS``                slaves flagged by the check
``meas_status_req_valid``          in    1                        bk_meas asks for a slot's epoch status
``meas_status_req_ready``          out   1                        taken
``meas_status_req_slot``           in    7                        the slot
``meas_status_rsp_valid``          out   1                        response (pulse, in request order)
``meas_status_rsp``                out   ``meas_status_t``        status as of the epoch
``band_ratio``                     in    32                       ``BAND_RATIO``
``partner_enable``                 in    56                       ``PARTNER`` ENABLE bits
``partner_pair``                   in    56 x 6                   ``PARTNER`` pair fields
**host**
``thresholds``                     in    ``logic [15:0][31:0]``   threshold words
``host_status_req_valid``          in    1                        host asks for a slot's status (pulse)
``host_status_req_slot``           in    7                        the slot
``host_status_rsp_valid``          out   1                        response (pulse)
``host_status_rsp``                out   ``slot_status_t``        the status words' fields
**events**
``fe_underflow``                   in    1                        bk_fe ``underflow_pulse``
``fe_overflow``                    in    1                        bk_fe ``overflow_pulse``
``corr_event_valid``               in    1                        bk_corr event offered
``corr_event_ready``               out   1                        taken by the queue
``corr_event``                     in    ``event_t``              the event
``acq_event_valid``                in    1                        bk_acqq event offered
``acq_event_ready``                out   1                        taken by the queue
``acq_event``                      in    ``event_t``              the event
``meas_event_valid``               in    1                        bk_meas event offered
``meas_event_ready``               out   1                        taken by the queue
``meas_event``                     in    ``event_t``              the event
``dma_event_valid``                in    1                        bk_host_dma event offered
``dma_event_ready``                out   1                        taken by the queue
``dma_event``                      in    ``event_t``              the event
``event_valid``                    out   1                        the queue holds an entry
``event_head``                     out   ``event_t``              the head entry
``event_pop``                      in    1                        remove the head entry
``event_pushed``                   out   1                        an entry entered the queue in the cycle before
                                                                  (pulse)
``event_dropped``                  out   1                        an event was dropped in the cycle before
                                                                  (pulse)
**counters**
``event_drop_count``               out   32                       events dropped
``slip_count``                     out   32                       slips flagged, all slots
``parity_count``                   out   32                       status entries, epoch copies and loop states
                                                                  that failed their parity check, up to three
                                                                  cycles behind the failed checks
``discard_count``                  out   32                       updates dropped by the writer
=================================  ====  =======================  ==============================================

All valid and ready ports follow the usual rules: a valid output holds its
value until taken and does not depend on the ready beside it. While ``rst_n``
is low every valid and ready output is low. Every ready output may be high
from the first cycle after reset.

``host_status_req_valid`` is a one-cycle request, and the host sends no other
request before the response. The response comes a few cycles later, after any
chain and bk_meas reads of the status table that wait in the same cycles.

``lock_ready`` and ``meas_status_req_ready`` are registers, low in the first
cycle after reset. bk_integ takes a bk_meas request into a register of its
own, and the status table reads it from there, after any tail, head or
between-band read that asks in the same cycle. ``meas_status_req_ready`` is
high exactly while that register is empty. It therefore goes low in the cycle
after a request is taken, comes back high in the cycle after the read, and
``meas_status_rsp_valid`` follows one cycle later. With no other read in the
way the response comes three cycles after the request was taken. For example,
a request taken in cycle 100 while the tail reads in cycle 101 is read in
cycle 102, the ready is high again in 103 and the response comes in 104.

``ctx_valid`` is a register too. It pulses in the cycle after bk_loop accepts a
job, and ``ctx`` holds that job's context in that cycle, because the head
loads its next job no sooner than the cycle after the accepted one leaves.

Threshold words
---------------

The sixteen ``THRESHOLD`` words are read as they stand by every job, and one
set serves every slot. bk_lock registers the words on entry, so it sees a
write one cycle later than the other units do. Words 9 to 15 are reserved and read by nothing. The
column "Default" gives the set for 1 ms integration at 35 to 50 dB-Hz. The
slip, false-flag and blockage runs of the integ bench load exactly these
words, and the figures under `Limits`_ hold for them.

====  =================  =======  ==================  ========================================  ==========
Word  Name               Bits     Field               Meaning                                   Default
====  =================  =======  ==================  ========================================  ==========
0     ``LOCK_PLI``       [15:0]   ``PLI_LOCK``        signed Q2.14, phase lock at or above      13107
\                        [31:16]  ``PLI_DROP``        signed Q2.14, lock drop below             4096
1     ``LOCK_SMOOTH``    [3:0]    ``PLI_SHIFT``       smoothing shift of the PLI                4
\                        [7:4]    ``MAG_SHIFT``       smoothing shift of the magnitude mean     5
\                        [11:8]   ``DEV_SHIFT``       smoothing shift of the deviation mean     5
\                        [23:16]  ``CN0_DUMPS``       dumps before C/N0 is reported             100
2     ``LOCK_POWER``     [15:0]   ``POWER_DROP``      drop when log2 depth exceeds, 2^-8        620
\                        [31:16]  ``POWER_OK``        good when log2 depth at most, 2^-8        400
3     ``LOCK_FREQ``      [15:0]   ``FREQ_LOCK``       abs(e_f) at most this, 2^-16 cycle        8192
\                        [23:16]  ``FREQ_DUMPS``      dumps in a row for frequency lock         10
4     ``LOCK_SYNC``      [4:0]    ``BIT_PERIODS``     code periods per data bit                 20
\                        [13:8]   ``BIT_EDGES``       edges in the best bin for bit sync        8
\                        [23:16]  ``SEC_ERRORS``      sign errors allowed by secondary sync     1
5     ``INTEG_REL``      [15:0]   ``INNOV``           innovation when abs(e_r) exceeds          16384
\                        [31:16]  ``RELOCK``          lock test passes when abs(e_r) at most    8192
6     ``INTEG_COUNT``    [7:0]    ``RECOVER_DUMPS``   good dumps before recovery                5
\                        [15:8]   ``LOSS_DUMPS``      bad dumps in a row before LOST            100
\                        [23:16]  ``LOCK_DUMPS``      lock test dumps of a re-seed              5
7     ``INTEG_PULL_IN``  [15:0]   ``PULL_IN_DUMPS``   dumps in PULL_IN before LOST, 0 no limit  0
8     ``BAND_TOL``       [31:0]   ``BAND_TOL``        between-band tolerance, 2^-16 cycle       16384
====  =================  =======  ==================  ========================================  ==========

Fields are unsigned unless marked signed. The depth of the power tests is the
dump's distance below the mean magnitude over the mean deviation (see
`Magnitude, power tests and C/N0`_). Every field works as written, so a
zero is a legal value: for example ``RECOVER_DUMPS`` 0 recovers at the first
good dump. After reset all words are 0, and software should load them before
it starts a slot.

Chain copy of the slot config
-----------------------------

bk_corr keeps the active configs, but the chain needs a few fields of them
for every job. bk_integ therefore keeps its own copy of these fields, written
in the cycle bk_corr writes a commit (``commit_taken``, one cycle after the
commit left bk_corr's port buffer). As in the lanes' shadows, a pair's second
config is kept apart from the odd slot's own commits (see the tracking
specification, Commits). A commit with ``pair`` 0 is SINGLE or OFF and the
second config of a pair is always SLAVE, so the role a slot runs in tells
which commit its config came from:

* a single or master uses the copy of its own slot, which every commit writes
  from ``first`` into ``commit.slot``;
* a slave uses the band of its pair, which only a pair commit writes, from
  ``second`` into pair ``commit.slot >> 1``.

A pair job takes every other field from the master's copy, because a slave
runs on its master's code, integration and loop. Both copies are cleared by
reset.

=================  ==============================  ================================================
Field              Written from                    Use
=================  ==============================  ================================================
``periods``        ``first``, per slot             ``P``, the configured integration, for the
                                                   long-integration switch and the epoch adjust
``sec_enable``     ``first``, per slot             secondary-code sync instead of bit sync
``sec_index``      ``first``, per slot             the secondary code to correlate
``pull_in_set``    ``first``, per slot             passed to bk_loop
``track_set``      ``first``, per slot             passed to bk_loop
``band``           ``second`` of a pair, per pair  which slave of a partner entry is band 0
=================  ==============================  ================================================

For example, slot 11 runs as master 10's slave while a SINGLE commit of its
own waits for its apply index. The pair's jobs use slot 10's copy and pair 5's
band, whichever of the two commits was written last. From its restart on,
slot 11 runs as a single and its jobs use its own copy, written by that
commit. A pair commit that a later commit to the master replaces before it
applies still leaves its band. Any slave of that pair then has no master and
does not dump.

A job uses the copy as it stands when the job is taken at the head. A commit
that changes these fields of a running slot therefore reaches the chain up to
one dump before the lane applies it, and which of the two configs the jobs of
that dump use is free. A ``periods`` of 0 is taken as 1.

Lock detector
-------------

bk_lock keeps one lock row per slot. A pair job updates the master's row from
the master's results and the slave's row from the slave's. A row is started
afresh (*reset*) in a job when its part restarts (see `Restarts and the
head`_), when it has never been written, or when it fails its parity check. A
reset row is cleared to zeros and the job then updates it like any other.

Inputs of one part of a job:

=========  ==========================  ==========================
Symbol     Master or single            Slave
=========  ==========================  ==========================
``m``      ``prompt_mag``              ``slave_mag``
``e``      ``carr_disc``               ``rel_disc``
``u``      ``min(abs(e) >> 8, 63)``    ``min(abs(e) >> 9, 63)``
=========  ==========================  ==========================

The dump fields ``index``, ``periods``, ``samples``, ``degraded``,
``prompt_i`` and ``sec_count`` come with the context, and ``e_f`` is
``freq_disc``. ``frozen`` is 1 when ``degraded`` is set, when the part's state
at the head is DEGRADED or LOST, or when the power test below finds a drop.
The PLI average has a rule of its own, ``pli_frozen``. For a slave it equals
``frozen``. For a master or single it leaves DEGRADED out, so it is 1 when
``degraded`` is set, when the state at the head is LOST, or when the power test
finds a drop.
A slave part is *held* when its state at the head is WAIT_MASTER (a restart
included), or SEED with ``seed_due`` or ``seed_skip`` set, which are the job
of a seed step and the skipped job after it. A master or single is never held.

Tables
~~~~~~

Two constant tables of 64 entries serve the unit, with no ties in either::

    LT[i] = round(256 * log2(1 + (i + 0.5) / 64))           # 3, 9, 14, ... 252, 255
    PT[i] = round(16384 * cos(2 * pi * (i + 0.5) / 128))     # 16379, 16340, ... -16379

``LOG2(x)`` of an unsigned value x is 0 for x = 0. Otherwise, with ``p`` the
position of the leading one of x and ``f`` the six bits below it (zeros where
x has fewer bits), ``LOG2(x) = 256 * p + LT[f]``. For example ``LOG2(8233)``
has p = 13 and f = 0 (8233 is 0b10000000101001), so it is 3331.

Phase-lock indicator
~~~~~~~~~~~~~~~~~~~~

The indicator of one dump is ``pli = PT[u]``, in Q2.14. For the master it is
cos(2 phi) of the Costas error phi, so a data bit changes nothing. For the
slave it is cos(2 pi e_r), because the differenced prompt carries no data.
The row keeps the smoothed value ``pli_avg`` and a flag ``started``, both 0 in
a reset row. A held part sets ``started`` to 0 and leaves ``pli_avg``.
Otherwise, unless ``pli_frozen`` is 1::

    started == 0:  pli_avg = pli, started = 1
    otherwise:     pli_avg = pli_avg + ((pli - pli_avg) >> PLI_SHIFT)

``phase_lock`` is ``started and pli_avg >= PLI_LOCK`` and ``pli_drop`` is
``started and pli_avg < PLI_DROP``, both taken after the update. Until the
average has started a part reports neither.

So the average starts at the first job after a reset that is neither
``pli_frozen`` nor held, and a bad first dump cannot seed it. For example, with
``PLI_SHIFT`` 2 and ``PLI_LOCK`` 13107, a single whose first dump after a
restart is degraded with the prompt at 0.2 cycle (``PT[51]`` = -13395), followed by clean dumps at
0 cycle (``PT[0]`` = 16379), has ``pli_avg`` 0 and neither flag after the first
job, and ``pli_avg`` 16379 with ``phase_lock`` after the second. For a master
``started`` is 0 exactly when ``count`` below is 0, except after a row reset in
DEGRADED, where the average can start while the means wait for TRACK.

A master or single keeps its average running in DEGRADED, so that
``phase_lock`` there tells whether the signal is back (see `Master and
single`_). A slave's average stays frozen in DEGRADED, because its way back
leads through SEED and the test of ``RELOCK`` instead.

A slave's average starts again after every seed step. We hold it through
WAIT_MASTER and the seed because the relative phase before the step is not the
one the slave will track. An average carried over from WAIT_MASTER can start
near -1 and keep ``pli_drop`` set for tens of dumps after the lock test has
passed, which would take a fresh slave out of TRACK at once with a false slip.

Magnitude, power tests and C/N0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The row keeps the mean magnitude ``A`` (32 bits), the mean absolute deviation
``N`` (32 bits), a dump count ``count`` (8 bits, saturating at 255) and the
``periods`` value the means belong to. The power tests ask how far the dump
lies below the mean, measured in mean deviations. With ``A``, ``N`` and
``count`` the values before this job:

* ``below = A - m`` when ``m < A``, and 0 otherwise;
* ``ratio = LOG2(below) - LOG2(N)`` (signed) when ``count >= 2**DEV_SHIFT``,
  and 0 otherwise;
* ``power_drop`` is ``ratio > POWER_DROP`` and ``power_ok`` is ``ratio <=
  POWER_OK``.

Then, unless frozen:

* ``count`` is 0, or ``dump.periods`` differs from the stored value: ``A = m``,
  ``N = 0``, ``count = 1`` and the stored periods become ``dump.periods``;
* otherwise, with ``s = floor(log2(count + 1))``, ``d = abs(m - A)`` (33 bits,
  clamped to 2^32 - 1), ``A = A + ((m - A) >> min(MAG_SHIFT, s))``, ``N = N +
  ((d - N) >> min(DEV_SHIFT, s))`` and ``count = min(count + 1, 255)``.

The short shifts of the first dumps make both means plain running averages
until they reach their smoothing length, so ``N`` is already a fair estimate
of the noise when the power tests start at ``count = 2**DEV_SHIFT``. Because
``N`` follows the slot's own noise, a threshold in mean deviations stands for
the same number of noise deviations below the mean at every C/N0, and so does
the rate at which clean dumps cross it. A ratio tied to the mean magnitude
instead would pass far more noise dumps as drops at 40 dB-Hz than at 45 dB-Hz.

For Gaussian noise of deviation sigma the mean absolute deviation is sigma
times sqrt(2/pi), so a threshold word ``w`` sits ``2**(w/256) * 0.798``
deviations below the mean. The default ``POWER_DROP`` 620 is a drop at more
than 5.35 ``N`` (4.3 sigma) below the mean, and ``POWER_OK`` 400 calls a dump
good within 2.95 ``N`` (2.35 sigma). As an example, a slave at 45 dB-Hz and
1 ms sits about 7 sigma above zero in the integ bench, so the first dump of a
blockage, which holds noise alone, is a drop unless its magnitude exceeds
about 2.9 sigma. Noise alone does that in about one dump in a hundred, and
half of those also fail the innovation test.

With ``A``, ``N`` and ``count`` after the update::

    L    = LOG2(A) - LOG2(N)
    L2   = L + CT[clamp((L - 320) >> 2, 0, 255)]
    D    = 2 * L2 - LOG2(dump.samples)
    cn0  = clamp(((D * 771 + 128) >> 8) + 17443, 0, 65535)    if count >= CN0_DUMPS
    cn0  = 0                                                  otherwise

``cn0`` is the C/N0 in dB-Hz, unsigned 8.8. We estimate it from the first two
magnitude moments. At a high SNR the magnitude is the signal amplitude plus a
Gaussian error of deviation sigma, whose mean absolute deviation is sigma times
sqrt(2/pi). So the coherent SNR is ``A**2 / (pi * N**2)``, and with the
integration time ``T = samples / 20.46e6`` we get ``10 log10(A**2 / (pi N**2
T))``. 771 is 10 log10(2) times 256, rounded, and 17443 is 10 log10(20.46e6 /
pi) times 256. The CORDIC gain is in both ``A`` and ``N`` and cancels.

At a low SNR the magnitude follows the Rice distribution. Its mean lies above
the amplitude and its deviation below sigma times sqrt(2/pi), so the plain
ratio reads high, by 3.5 dB at a coherent SNR of 0 dB (30 dB-Hz at 1 ms). The
correction table ``CT`` maps the measured ratio back. For the bin centre ``c =
320 + 4 i + 2``, let ``x`` be the amplitude, in noise deviations, whose Rice
magnitude has a mean over mean absolute deviation of ``2**(c / 256)``. Then
``CT[i] = round(256 * log2(x * sqrt(pi / 2))) - c``, limited to -512 .. 0,
and -512 where no amplitude gives the ratio. A ratio of 320 (2.38) is what
noise alone gives, and the reading there is meaningless. The table is
generated by ``python -m bk_model cn0-table`` into ``rtl/bk_lock_cn0_pkg.sv``,
and the model computes the same table.

The estimate is meant for status and records. Its error against the truth,
measured with singles fed noisy prompts at a known C/N0 (``make test
BENCH=integ TESTCASE=integ_cn0_accuracy``), is:

=======  ===========  ===============  ==============
Periods  Truth dB-Hz  Mean error dB    RMS error dB
=======  ===========  ===============  ==============
1        30           -0.84            3.64
1        35           +0.41            1.18
1        40           -0.09            0.65
1        45           +0.17            0.85
1        50           -0.04            0.71
20       30           +0.03            0.89
20       35           -0.04            0.77
20       40           -0.31            0.83
20       45           +0.17            0.93
20       50           +0.07            0.73
=======  ===========  ===============  ==============

Each point averages 104 readings, 26 from each of four singles, taken every 10 dumps from the
160th dump on, with seed 1. The specification of the estimator is a mean error
within 1 dB from 30 to 50 dB-Hz at 1 and 20 periods, and the test checks it at
every point. A single reading scatters by about 1 dB RMS, and by 3.6 dB at
30 dB-Hz and 1 ms, where the coherent SNR is 0 dB. That spread comes from the
32-dump smoothing of ``A`` and ``N``. Below about 30 dB-Hz at 1 ms the ratio
approaches that of noise alone and the reading means little. Without the
correction table the same test reads 3.55 dB high at 30 dB-Hz and 1.44 dB high
at 35 dB-Hz, both at 1 ms.

Frequency lock
~~~~~~~~~~~~~~

Masters and singles keep ``freq_count`` (8 bits, saturating) and the flag
``freq_lock``. Unless frozen, ``freq_count`` is ``min(freq_count + 1, 255)``
when ``abs(e_f) <= FREQ_LOCK`` and 0 otherwise. ``freq_lock`` is set when
``freq_count >= FREQ_DUMPS`` after the update, and it stays set until the row
is reset. A slave row keeps both at 0.

Bit sync
~~~~~~~~

Bit sync applies to masters and singles whose config copy has ``sec_enable``
0. ``L = min(BIT_PERIODS, 20)``. The row keeps ``hist_phase``, the code periods
since the restart modulo L at the end of the last dump, a histogram ``H[0 ..
19]`` of 6-bit counts, the running maximum ``max`` and its bin ``max_bin``, an
edge total ``total`` (8 bits), the previous prompt sign ``prev_sign`` and the
flag ``prev_ok``. All counts saturate.

With ``L <= 1`` every dump is a symbol: ``bit_sync`` is set at the first job
with ``phase_lock``, and ``L_sym`` is 1.

With ``L >= 2``, a job with ``s = prompt_i < 0`` does this while ``bit_sync`` is
0:

1. if ``phase_lock``, ``prev_ok``, ``dump.periods == 1`` and ``s !=
   prev_sign``: ``b = hist_phase``, ``H[b] = min(H[b] + 1, 63)``, ``total =
   min(total + 1, 255)``, and if ``H[b]`` is now above ``max`` then ``max =
   H[b]`` and ``max_bin = b`` (a tie keeps the old bin);
2. ``prev_sign = s`` and ``prev_ok = phase_lock and dump.periods == 1 and not
   frozen``;
3. ``hist_phase = (hist_phase + dump.periods) mod L``;
4. if ``max >= BIT_EDGES`` and ``4 * (total - max) <= max``: ``bit_sync = 1``,
   ``L_sym = L`` and ``edge_phase = (hist_phase - max_bin) mod L``.

A sign change between dumps j - 1 and j sits at the start of dump j, which is
why it is binned at the phase before the add. ``edge_phase`` counts the code
periods since the last symbol edge at the end of the latest dump. Bit sync needs
one-period dumps, so a code period of fewer than 512 samples never gets it.

Secondary-code sync
~~~~~~~~~~~~~~~~~~~

Masters and singles whose config copy has ``sec_enable`` 1 use the entry
``c = sec_table[sec_index]``, with ``Ls = c.length`` (0 never syncs). The row
keeps a window ``W`` of 128 sign bits and a count ``wc``. While ``sec_sync`` is
0, a job with ``phase_lock``, ``dump.periods == 1`` and not frozen shifts its
sign in at position ``Ls - 1``::

    W'[j] = W[j + 1]   for j < Ls - 1
    W'[Ls - 1] = s
    W'[j] = 0          for j >= Ls
    wc' = min(wc + 1, 128)

and any other job sets ``wc`` to 0 and keeps ``W``. Bit j of the window then
lines up with chip j of the code when the code ends with this dump. If ``wc' >=
Ls``, one popcount tests that alignment::

    miss = popcount((W' ^ c.chips) & ((1 << Ls) - 1))

and ``miss <= SEC_ERRORS`` or ``miss >= Ls - SEC_ERRORS`` sets ``sec_sync``,
with ``edge_phase = 0`` and ``L_sym = Ls``. Both polarities count because the
Costas loop leaves the data sign open. A 10-chip code with a window
``0b0101001110`` against chips ``0b0101001110`` has ``miss`` 0, and against the
inverted signs ``miss`` is 10, and both sync.

After sync
~~~~~~~~~~

``sync`` is ``sec_sync`` for a slot with ``sec_enable`` and ``bit_sync``
otherwise. A job that starts with ``sync`` already set advances the symbol
phase::

    symbol_end = edge_phase + dump.periods >= L_sym
    edge_phase = (edge_phase + dump.periods) mod L_sym

The job that finds sync does not advance it and adds nothing to a symbol,
because the ``edge_phase`` it sets already counts its own periods (bit sync) or
ends with this dump (secondary sync).

Each job also reports two adjusts for the writer, computed from the phase after
the job, which for the job that finds sync is the phase it set. With ``P`` the
configured integration, ``epoch_adjust = edge_phase mod P``. For a
secondary-synced slot the expected secondary chip of the period that ended with
the dump is ``x = (edge_phase + Ls - 1) mod Ls``, and ``sec_adjust = (x -
dump.sec_count) mod Ls``. Both are 0 before sync, and ``sec_adjust`` is 0 for a
bit-synced slot.

``dump.periods`` is the number of code periods the dump holds. An epoch adjust
shortens the lane's integration in progress without changing that count
(tracking, Loop updates), so the first dump after an adjust of a periods
reports ``P - a`` and ends on the symbol edge that the adjust aimed at.
``edge_phase`` is then 0 and every later adjust is 0. After bit sync the first
symbol is short, because it starts after the job that found sync, but every
symbol holds periods of one data bit only. Adjusts are 0 before sync, so the
bit-sync histogram and the secondary-code window never see a shortened dump.

Symbols and navigation packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A master or single whose job starts with ``sync`` set sums ``prompt_i`` over a
symbol:
``v = sym_sum + prompt_i`` (38 bits signed) and ``dn = min(sym_dumps + 1,
255)``. At a job with ``symbol_end`` the soft symbol is::

    n    = max(0, (LOG2(A) >> 8) + floor(log2(dn)) - 6)
    soft = clamp(v >> n, -127, 127)

with ``A`` after the update, and ``sym_sum`` and ``sym_dumps`` restart at 0.
Otherwise ``sym_sum = v`` and ``sym_dumps = dn``. The CORDIC gain of 1.647 in
``A`` and the two floors put a symbol of mean strength between about 40 and the
clamp at 127, whatever the integration.

A completed symbol is stored in the slot's packet only if the master's state at
the head was TRACK. The first stored symbol of a packet notes the job's
``index``. When the 48th symbol is stored the packet is sent. A packet that
holds at least one symbol is also sent, short, at a job whose state at the head
is not TRACK, which includes every restart job (the packet goes out before the
row is reset). A row that fails its parity check loses its open packet. A sent
packet has the layout of the interface's navigation symbol packet: the noted
index, the slot, the symbol count, the slot's packet number, ``dn`` of its last
symbol, and the row's ``bit_sync`` and ``sec_sync`` as they were at the start
of the job that closed the packet. Symbol j sits in byte j. The packet number
is 16 bits per slot and counts every packet sent or dropped. It is kept outside
the lock row, so a restart or a row parity failure leaves it and only a core
reset clears it.

Packets wait in a queue of 4 before the DMA port. A packet that finds the queue
full is dropped and counted in ``nav_drop_count``. Packets leave in the order
they were closed.

Lock results
~~~~~~~~~~~~

bk_lock passes to the tail, for each part: ``phase_lock``, ``pli_drop``,
``power_drop``, ``power_ok``, ``cn0`` and, for masters and singles,
``freq_lock``, ``bit_sync``, ``sec_sync``, ``sync``, ``epoch_adjust`` and
``sec_adjust``, and ``row_parity`` when the row failed its check.

Restarts and the head
---------------------

The head reads the status entry of the job's slot and, for a pair, of the
slave slot ``slot + 1``. A part *restarts* in this job when its entry has
never been written, when it fails its parity check, or when:

* master or single: ``dump.restarted`` is set, the entry's role is SLAVE or
  its generation differs from ``dump.generation``;
* slave: ``dump.slave_restarted`` is set, the entry's role is not SLAVE or its
  generation differs from ``dump.generation``.

The ``restarted`` bits mark the first dump after a restart or a slave
initialization (tracking, Restart mark), so a set bit restarts its part
whatever the generation. We keep the generation compare as well, because it
still catches a restart whose marked dump was dropped on overrun. A restarted
part goes PULL_IN (master or single) or WAIT_MASTER (slave) with reason 2, its
lock row is reset and its loop mode is the restart row below, whichever test
found the restart.

A restart of the master part restarts the slave part too. In the cycle it
takes the dump, the head also takes and clears the pending flags of the slot
(parity) and of the slave (parity and between-band slip). A flag set in that
cycle or later is left for the next job.

Loop modes
~~~~~~~~~~

The modes are chosen from the states at the head, before the dump has been
judged. The loop result of a dump that turns out bad is thrown away by the
verdict.

=========================  ===================  ========================================
State at the head          ``loop_job_mode``    slave state  ``loop_job_rel_mode``
=========================  ===================  ========================================
restart, OFF or PULL_IN    PULL_IN              restart, WAIT_MASTER: COAST
TRACK                      TRACK                SEED with a step due: SEED
DEGRADED or LOST           COAST                SEED otherwise, TRACK: TRACK
\                                               DEGRADED or LOST: COAST
=========================  ===================  ========================================

A single has no slave part and its relative mode is COAST.
``loop_job_pull_in_set`` and ``loop_job_track_set`` come from the config copy.

Channel states
--------------

The tail runs the master part first and then the slave part, which sees the
master's new state ``Sm'``. States use the encodings of the interface.
Counters are 8 bits and saturate, except ``dwell`` (16 bits). At a state
change ``good``, ``bad`` and ``dwell`` start at 0, except that ``bad`` starts
at 1 on entering DEGRADED. Below, *go X (r)* means the new state is X with
event reason r.

Master and single
~~~~~~~~~~~~~~~~~

``good`` is ``not degraded and power_ok and phase_lock``.

=================  ==================================================================
State              Rule, first match wins
=================  ==================================================================
restart            go PULL_IN (2)
parity pending     go LOST (7)
PULL_IN            ``phase_lock and freq_lock and (P == 1 or sync)``: go TRACK (9);
                   ``PULL_IN_DUMPS != 0`` and ``dwell + 1 >= PULL_IN_DUMPS``: go
                   LOST (3); otherwise ``dwell = dwell + 1``
TRACK              ``degraded``: go DEGRADED (7); ``power_drop``: go DEGRADED (5);
                   ``pli_drop``: go DEGRADED (3)
DEGRADED           good: ``good + 1``, ``bad = 0``, and at ``good >= RECOVER_DUMPS``
                   go TRACK (9); otherwise ``bad + 1``, ``good = 0``, and at ``bad >=
                   LOSS_DUMPS`` go LOST (3)
LOST               stays until a restart
=================  ==================================================================

A restart job of a slot that is already in PULL_IN still counts as a state
change for the event. Parity pending in a LOST slot changes nothing.

The power test alone cannot tell a DEGRADED master that its signal is back,
because ``power_ok`` is 1 while the test waits (for ``2**DEV_SHIFT`` dumps
after a row reset or a change of ``periods``) and for noise once the means
have been learnt on noise. So a good dump needs ``phase_lock`` as well. The PLI
average keeps running in DEGRADED and stops only on a degraded dump or a power
drop, so ``phase_lock`` follows the signal. A master that left TRACK on any
cause comes back after ``RECOVER_DUMPS`` good dumps in a row, unless it first
counts ``LOSS_DUMPS`` bad dumps in a row. One that left on ``pli_drop`` first
has to bring its average back over ``PLI_LOCK``, which takes a few clean dumps.

For example, take ``PLI_SHIFT`` 1, ``DEV_SHIFT`` 3, ``RECOVER_DUMPS`` 2 and
``LOSS_DUMPS`` 6, and a pair whose primary antenna fades for two dumps soon
after its master reached TRACK, while the power test still waits. The faded
dumps carry a Costas error near a quarter cycle (``PT[62]`` = -16340), and the
clean dumps around them an error near 0 (``PT[0]`` = 16379).

=====================  =========  ===============  =============================
Dump                   ``pli``    ``pli_avg``      State after the job
=====================  =========  ===============  =============================
last clean             16379      16379            TRACK
faded 1                -16340     19               DEGRADED (3), ``bad`` 1
faded 2                -16340     -8161            DEGRADED, ``bad`` 2
clean 1                16379      4109             DEGRADED, ``bad`` 3
clean 2                16379      10244            DEGRADED, ``bad`` 4
clean 3                16379      13311            DEGRADED, ``good`` 1
clean 4                16379      14845            TRACK (9)
=====================  =========  ===============  =============================

The master never reaches six bad dumps, so it is not lost, and its slave waits
in WAIT_MASTER and seeds again once the master is back. With ``LOSS_DUMPS`` 4
the same fade would take it to LOST at clean 2. The ``integ_degraded_fade``
test runs this case.

Noise keeps the Costas error spread, so the average stays low and the master
counts bad dumps until it is lost. With ``LOSS_DUMPS`` 2, a pair whose primary
antenna is blocked at the dump after its master reached TRACK goes DEGRADED
(3) at the first blocked dump whose Costas error pulls the average below
``PLI_DROP``, and LOST (3) at the next, although the power test has not started
and calls both dumps good. The ``integ_degraded_noise`` test runs this case and
a single that passed its lock test on noise and learnt its means there.

Slave
~~~~~

``good`` is ``not degraded and power_ok`` of the slave part, and ``innov`` is
``abs(rel_disc) > INNOV``. The slave's status entry keeps two flags,
``seed_due`` and ``seed_skip``. Every state change clears ``seed_skip`` and
sets ``seed_due`` to 1 when the new state is SEED and to 0 otherwise.

=================  ==================================================================
State              Rule, first match wins
=================  ==================================================================
restart            go WAIT_MASTER (2)
``Sm' != TRACK``   go WAIT_MASTER (6), no change if already WAIT_MASTER
parity pending     go SEED (7), a state change even from SEED
WAIT_MASTER        good: go SEED (0)
SEED, step due     the job was the seed step (relative mode SEED): if the job is
                   accepted, ``seed_due = 0``, ``seed_skip = 1`` and a slip with
                   cause 3 is flagged; otherwise nothing changes
SEED, skip         ``seed_skip = 0`` and nothing is tested
SEED               ``degraded``: go DEGRADED (7); slave ``power_drop``: go DEGRADED
                   (5); ``innov``: ``seed_due = 1`` and ``good = 0``; ``abs(rel_disc)
                   <= RELOCK``: ``good + 1`` and at ``good >= LOCK_DUMPS`` go TRACK
                   (9); otherwise ``good = 0``
TRACK              ``degraded``: go DEGRADED (7); ``innov``: go DEGRADED (4) and flag
                   a slip with cause 0; slave ``power_drop``: go DEGRADED (5) and flag
                   a slip with cause 1; slave ``pli_drop``: go DEGRADED (3) and flag a
                   slip with cause 1
DEGRADED, LOST     good: ``good + 1``, ``bad = 0``, and at ``good >= RECOVER_DUMPS``
                   go SEED (0); otherwise ``bad + 1``, ``good = 0``, and in DEGRADED
                   at ``bad >= LOSS_DUMPS`` go LOST (3)
=================  ==================================================================

The slave's ``good`` has no ``phase_lock`` term. Its PLI average is frozen in
DEGRADED and LOST, so a slave that left TRACK on ``pli_drop`` would never
count a dump as good while its master tracks, and the way back already leads
through SEED, the seed step and the lock test of ``RELOCK`` before the slave
is valid again.

The dump after a seed step is skipped because the step lands 256 samples into
its integration, so its relative error is a mix of before and after. A seed
step job that is not accepted writes no update, so no step reaches the lane.
It changes nothing else either, and the next job is a seed step again.

A parity report on a slave that is already in SEED restarts the seed. The job
counts as a change from SEED to SEED: it queues a ``STATE`` event with reason
7 (detail 0x711), clears ``good`` and ``bad`` and sets ``seed_due``, so the
step and the whole lock test are done again. Every parity re-seed therefore
shows as a ``STATE`` event. A report that a job takes while ``Sm'`` is not
TRACK is overtaken by the WAIT_MASTER rule and then dropped, which loses
nothing, because the slave seeds anyway once its master is back in TRACK.

A degraded dump is judged on the master first. A master in TRACK goes
DEGRADED with reason 7, so ``Sm'`` is not TRACK and the slave goes to
WAIT_MASTER with reason 6 in the same job, with no slip. The master's own
``STATE`` event, queued just before, carries the cause. This is what we want,
because the slave's relative phase means nothing while its master is not
tracking, and the slave seeds again from its master once the master has
recovered. The slave's own ``degraded`` rows in SEED and TRACK therefore act
only in a job in which the master enters TRACK from PULL_IN, which happens
after a restart of the master alone (the ``integ_parity_reason`` test). The
``integ_slave_degraded_master_track`` test runs the usual case.

The slave's own LOST state is reached only through its power test, with a
master that keeps tracking. The ``integ_slave_lost`` test weakens the slave
prompt alone until the slave goes DEGRADED and then LOST after ``LOSS_DUMPS``
bad dumps, brings it back to SEED after ``RECOVER_DUMPS`` good ones, weakens
it again in SEED after the seed step, and finally takes the master out of
TRACK while the slave is LOST.

Validity
~~~~~~~~

A master or single is valid when its new state is TRACK. A slave is valid
when its new state is TRACK and ``Sm'`` is TRACK. A slave therefore goes
invalid at the first dump that its tests find bad, and a slave whose master
leaves TRACK goes invalid in the same job. A master or single that has left
TRACK is valid again only after ``RECOVER_DUMPS`` dumps in a row that pass
both the power test and the phase lock, or after a restart and a new pull-in.

Verdict and loop write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job is *accepted* when all of these hold:

* ``loop_job_mode`` was not COAST;
* the master part does not go LOST in this job;
* the dump is not ``degraded``, and if ``loop_job_mode`` was TRACK, neither
  ``power_drop`` nor ``pli_drop`` of the master part;
* if ``loop_job_rel_mode`` was TRACK, none of ``innov``, slave ``power_drop``
  and slave ``pli_drop``, and if it was SEED, no slave ``power_drop``.

Every job sends one loop write-back with ``loop_wb_accept`` equal to accepted,
so the filters of bk_loop move only on accepted jobs. Exactly the accepted jobs
produce a loop update. A rejected pair job costs the master one update, which
leaves its NCOs running on their last words for one more dump.

Loop updates and the long-integration rule
------------------------------------------

The writer builds the update of an accepted job from the loop output and the
lock results:

=================  =================================================================
Field              Value
=================  =================================================================
slot, generation   the job's
apply_index        ``(dump.index + 256) mod 2**48``
seq                0 (bk_corr makes its own)
carr_freq,         ``loop_out`` fields
code_rate,
rel_freq,
rel_phase_step
full_periods       1 when the master's new state is TRACK, else 0
epoch_adjust       ``epoch_adjust`` of the lock results when ``full_periods`` is 1,
                   else 0
sec_sync           ``sec_sync`` of the lock results
sec_adjust         ``sec_adjust`` of the lock results
=================  =================================================================

The writer looks up the slot's current generation on bk_corr's status port
and compares it in the next cycle. The tail uses the port in its compare
cycle, so a writer lookup in that cycle waits one cycle. An update whose generation differs is
dropped and counted in ``discard_count``, and the others are offered from the
cycle after the compare. Updates leave in job order and are held until
``update_ready``.

This is how the long-integration rule reaches the lane. After a restart the
lane has ``full_periods`` 0 and dumps every code period, and the slot runs its
pull-in set. The job that takes the master to TRACK already sends
``full_periods`` 1 with an epoch adjust that lines the integration up with the
symbol edges, and from the next job on the tracking set runs. Because every
update carries the adjusts measured from the latest dump, an update that is
dropped or rejected is made good by the next one, and adjusts of a slot that is
already aligned are 0. For example, a 20-period L1 slot found bit sync at a
dump that ended 7 periods after a bit edge. The switching update applies 256
samples into the next period with an epoch adjust of 7, so the lane counts
that period as the 8th towards its dump and dumps 13 periods later, on the bit
edge, with ``periods`` 13. That job takes ``edge_phase`` from 7 to 0, and from
then on every adjust is 0 and every dump holds 20 periods. The alignment needs
``P`` to divide the symbol length, which software must see to. A slot
configured for one period switches gains only.

Status table
------------

bk_integ keeps one status entry per slot and an epoch copy of it, each in a
1R1W RAM with 13 even parity bits. Each covers 19 bits of the 243-bit entry
(the last group 15), which keeps every check tree short, and the 256 bits fill
four macro columns exactly. A word fails its check when any of the 13 fails. A
flop per slot says whether each has been written since reset.

=================  ====  ===========================================================
Field              Bits  Meaning
=================  ====  ===========================================================
role               2     role of the part that wrote it (SLAVE for a slave part)
state              3     channel state
generation         4     ``dump.generation`` of the job
valid              1     see `Validity`_
phase_lock,        4     lock results of the job (0 for a slave's last three)
freq_lock,
bit_sync,
sec_sync
cn0                16    lock result
slip_count         32    slips flagged on the slot since reset (wraps)
slip               1     a slip flagged by the slot's own tests in this interval
dirty              1     this interval had an invalid job, a slip or a seed step
locked             1     equal to valid
lock_start         48    see below
stamp              48    ``dump.index`` of the job
good, bad          16    state counters
dwell              16    state counter (0 in a slave's entry)
seed_due,          2     slave flags (0 in a master's or single's entry)
seed_skip
reacq_index        48    sample index of the last reacquisition request (0 in a
                         slave's entry)
=================  ====  ===========================================================

A job writes its new entry at the tail. It starts from the entry as read there,
or from zeros when the entry has never been written or fails its parity check,
and changes the fields as described on this page. A restart job does the same,
so it keeps ``slip_count``, ``lock_start`` and, within an interval, ``slip``
and ``dirty``, while its state change clears ``good``, ``bad``, ``dwell`` and
the slave flags. A master or single restart also sets ``reacq_index`` to 0,
which nothing can see because the field is read only while the slot is LOST
and is written when the slot enters LOST.

``slip_count`` grows by the slips of the job (own and folded between-band
slips). ``lock_start`` becomes ``dump.index`` when the job makes the part valid
from invalid, or flags any slip while it stays valid, and keeps its value
otherwise, so lock time is the epoch sample minus ``lock_start`` while
``locked``.

Epoch copy
~~~~~~~~~~

Let ``E`` be the sample of the last epoch taken (``epoch_last`` at the latest
``epoch_taken``) and ``Ep`` that of the epoch taken before it. There is no
``E`` between reset and the first ``epoch_taken``, and no ``Ep`` before the
second. The interval flags ``slip`` and ``dirty`` of an entry describe one
*epoch interval*, the dumps after one epoch taken and at or before the next.
The first interval holds every dump up to the first epoch.

The tail places ``dump.index`` and the ``stamp`` of the entry it read in one
of three intervals, by the epochs it holds when the job reaches it: after
``E``, after ``Ep`` and at or before ``E``, or at or before ``Ep`` (an epoch
that does not exist yet is passed by nothing). When the dump lies in a later
interval than the stamp, the job is the first of its interval, and the new
entry's ``slip`` and ``dirty`` start from this job alone. Otherwise they are
ORed with this job's. A never-written entry starts from zeros either way. Note
that the dump can lie at or before ``E``. An epoch is taken at its own sample
(measurement, Epoch timing), and a dump just before it is still in the chain,
so its job reaches the tail after the epoch and is the first of the interval
that ends there. Epochs are at least 1,024 samples apart and a job passes the
chain in far less, so no dump lies at or before ``Ep`` when its job reaches
the tail. A testbench can still send one. Its job ORs its flags, and no read
shows them, because the entry's new ``stamp`` lies at or before ``Ep`` and the
next job with a dump after ``Ep`` starts afresh.

When a job finds that its entry's ``stamp`` is at or before ``E`` (or that the
entry has never been written) and ``dump.index`` is after ``E``, it is the
slot's first job after the epoch. It writes the old entry into the epoch copy
in the same cycle as the new entry (a never-written entry gives a never-written
copy).

The status of slot s *as of the epoch* is the entry if its ``stamp`` is at or
before ``E`` or there is no ``E`` yet, and otherwise the copy. When the entry
or copy so picked has a ``stamp`` at or before ``Ep``, the slot had no job in
the interval, and its ``slip`` and ``dirty`` read as 0. A reader reads both
in one cycle, so a job writing the slot in that cycle gives the old entry or
the copy of it, which are the same. An entry never written reads as all zeros.

For example, take a pair on 1,024-sample dumps at samples 9,215, 10,239 and
11,263, epochs one sample after each (9,216, 10,240 and 11,264) and a seed
step, a slip with cause 3, in the dump at 10,239. Every job reaches the tail a
few samples after the epoch just past its dump. The job of 10,239 holds ``E``
10,240 and ``Ep`` 9,216. Its dump lies after ``Ep`` and the stamp, 9,215, at or
before it, so it starts the flags afresh with ``slip`` 1, and the record of
10,240 shows ``SLIP`` 1. The job of 11,263 holds ``E`` 11,264 and ``Ep``
10,240, and finds the stamp 10,239 at or before ``Ep``, so it starts afresh
again, and the record of 11,264 shows ``SLIP`` 0. Had the pair made no dump
between 10,240 and 11,264, the read for 11,264 would find the entry stamped
10,239, at or before ``Ep``, and show ``SLIP`` 0 as well. The
``integ_epoch_interval`` test runs epochs one sample after every dump through
slips, a re-seed, an interval without a dump and the between-band check.

Readback
~~~~~~~~

bk_meas reads the status as of the epoch. The response carries ``state``,
``generation``, ``valid``, ``phase_lock``, ``bit_sync``, ``sec_sync``,
``slip``, ``cn0``, ``slip_count``, ``locked`` and ``lock_start``. So ``slip``
covers exactly the slot's jobs whose ``dump.index`` lies after ``Ep`` and at
or before ``E`` (every job up to the first epoch for the first), and it is 0
for a slot with no job in that interval. An entry or copy that fails its
parity check reads as all zeros and is counted in ``parity_count``.

The host reads the live entry and bk_corr's status port for the slot, and the
response has ``role``, ``generation``, ``config_pending`` and
``restart_pending`` from bk_corr, ``late_count`` from the late counters, and
the rest from the entry. When bk_corr's role is OFF, ``state``, ``valid`` and
the four lock bits read 0. An entry whose role differs in kind from bk_corr's
(slave against single or master) reads as never written, so its state reads 0.

Late counters
~~~~~~~~~~~~~

bk_integ counts, per slot, the ``LATE_UPDATE`` events that bk_corr offers and
the queue takes or drops, which gives ``SLOT_STATUS_LATE``. A count shows an
event two cycles after the queue takes it, and a status read returns the
count as it stood one cycle before the response. An event lost inside
bk_corr (its own ``event_drop_count``) is missing from the per-slot count.

Slips
-----

A slip is flagged on a slave by the innovation (cause 0), by a lock drop (cause
1), by the between-band check (cause 2) and by a re-seed (cause 3). Each slip
increments the slot's ``slip_count`` and the total ``slip_count`` and queues a
``SLIP`` event for the slave with the cause in the detail. Causes 0, 1 and 3
set the entry's ``slip`` flag, which the epoch's record shows. A between-band
slip sets the record flag through the verdict instead, and is counted when it is
folded in.

Between-band check
~~~~~~~~~~~~~~~~~~

For each epoch bk_meas streams the relative phase of every active slave that
is not marked restarted (measurement, Between-band port), in slot order, and
then an end marker. bk_integ stores each phase in a current
bank per pair (``band_slot >> 1``) and marks the pair as seen. After the end
marker it walks the ``PARTNER`` entries p from 0 to ``PAIRS - 1``. An entry
with ENABLE, ``q = partner_pair[p]`` above p and below ``PAIRS`` is checked,
using the slaves ``a = 2p + 1`` and ``b = 2q + 1``. A checked entry always
reads the status of a and of b as of this epoch, whether or not the pairs were
seen. No role is tested, since bk_meas streams slaves only. The entry compares
the two slaves when all of these hold:

* both pairs were seen in this epoch and in the previous one;
* the status of a and of b as of this epoch has ``valid`` set and ``dirty``
  clear, and so had their status as of the previous epoch;
* the slave bands of the two pairs differ;
* ``BAND_RATIO`` is not 0.

Otherwise it flags nothing. Like ``slip``, ``dirty`` as of the epoch covers
exactly the slave's jobs whose dump lies in the epoch's interval (see `Epoch
copy`_), so an invalid job, a slip or a seed step keeps the slave out of the
check of its own epoch and the next, and a slave with no job in the interval
reads ``dirty`` clear. With ``d`` the change of a slave's phase since the
previous epoch, ``(cur - prev) mod 2**48`` as a signed 48-bit value, ``d0``
that of the band-0 slave and ``d1`` that of the band-1 slave::

    x    = d0 >> 16                                   # signed 32 bits, 2**-16 cycle
    y    = d1 >> 16
    e    = sign(x) * ((abs(x) * BAND_RATIO) >> 30)     # truncates toward zero
    flag = abs(y - e) > BAND_TOL

A flag sets both slaves' bits in ``verdict_slip`` and their pending-slip flags.
After the walk every pair's current phase becomes its previous one. For each
slave read in the walk, ``valid and not dirty`` as of this epoch is kept for
the next check, whether it was compared or not, and for every other slave it is
cleared. ``verdict_valid`` then pulses once with the bits. For example, with L5
on band 0 and L1 on band 1, ``BAND_RATIO`` is 1575.42 / 1176.45 = 1.33913
(0x55B45024), and an L5 slave that moved 2.0 cycles since the previous epoch
must see its L1 partner move 2.678 cycles, within ``BAND_TOL``.

A pending-slip flag is folded in at the slave's next job that reads it at the
head: a slip with cause 2 is counted and queued and the entry's ``dirty`` flag
is set. A flag set again while it is pending stays one flag.

Parity and recovery
-------------------

bk_corr reports a channel-state parity error on ``state_error_valid`` and
reloads the config itself. bk_integ sets the slot's parity pending flag, and the
slot's next job folds it in: a master or single goes LOST and asks for
reacquisition, and a slave re-seeds (see the tables above). A restart in that
job wins and clears the flag. If bk_corr turned the slot OFF, no job comes and
the readback shows OFF.

A bad state word (table 0) of a running master or single cannot leave a wrong
generation behind, because bk_corr rebuilds the state's generation from the
slot's current one and clears its ``restarted`` mark (tracking specification,
Parity). The first job of a dump made at or after the visit that found the
error carries ``degraded`` and goes as follows:

* With no restart pending, it carries the current generation, goes LOST with
  reason 7 and offers a request with that generation, which bk_acqq takes.
  The reacquisition hands off, and the first job of the handoff's generation
  goes to PULL_IN.
* With a restart pending, it carries the generation before that restart,
  goes LOST with reason 7 and makes no request, because the generations
  differ. The pending restart applies and its first job goes to PULL_IN with
  reason 2.
* If a restart applied after the slot's last dump, the job's generation
  differs from the status entry's, so the restart wins, the slot goes to
  PULL_IN with reason 2 and the flag is cleared.

A slot already in LOST stays there and asks again after ``REACQ_DELAY`` with
the current generation. A slave of the pair goes to WAIT_MASTER with reason 6
when its master leaves TRACK.

A bad pending restart entry (table 4) takes the same path. bk_corr drops the
entry and sets the slot's current generation back to the one its dumps carry
(tracking specification, Parity), so the tail's compare passes again and the
slot does not look restarted. With g that generation, a master or single
that was not LOST goes as follows:

* Its next job, the job of the first dump made at or after the visit that
  found the error, carries g and ``degraded``. The job goes LOST with reason
  7 and offers a request with generation g, which bk_acqq takes, because its
  copy of the generation was set back too. The reacquisition job runs and
  hands off, and the slot's first job of the handoff's generation goes to
  PULL_IN.
* If that job is a restart job anyway (its dump has ``restarted`` set,
  because an earlier restart applied after the slot's last dump), the restart
  wins, the slot goes to PULL_IN with reason 2 and the flag is cleared. Its
  later loop updates carry g and are accepted, so the slot pulls in without
  reacquisition.

A slave of the pair goes to WAIT_MASTER with reason 6 in the job in which its
master leaves TRACK, and seeds again once the master is back in TRACK.

A slot that was already LOST, whose dropped entry was its reacquisition
handoff, stays LOST, and the parity flag changes nothing. The tail makes no
request while the dropped restart is pending, but from the set-back on it asks
again at the first job with ``(dump.index - reacq_index) mod 2**48 >=
reacq_delay``, and that request carries g and is taken. The records of the
slot carry ``VALID`` 0 while it is LOST, as always. The status readback shows
generation g and ``restart_pending`` 0 from the set-back on.

A dropped start of an idle single or master is not set back, and nothing in
the chain can recover it, because the slot makes no dumps. It stays idle, and
the ``STATE_PARITY`` event of bk_corr is the sign that software must start it
again.

The chain's own tables are checked too. A status entry that fails its parity
check is treated as never written, which restarts that part. A lock row that
fails is reset, and the part goes on in its state with the reset row. A loop
result with ``state_error`` is counted. Each of these queues a ``STATE_PARITY``
event for the slot with detail 0. Status entries and loop results count in the
``parity_count`` of bk_integ, and lock rows in that of bk_lock. A code RAM
parity error reaches the chain as ``degraded`` in the dump.

An entry that failed is found again by every later read until a job rewrites
it. The head and the tail read it as never written and the job counts it
once, each bk_meas read returns zeros and counts it, and a host read returns
zeros without counting it. An epoch copy that failed reads as zeros to bk_meas and is counted there.
The ``integ_table_parity`` test flips a stored bit in each kind of word.

Reacquisition
~~~~~~~~~~~~~

A master or single that goes LOST offers a request with its slot, the job's
``index`` and the dump's ``carr_freq`` and ``code_rate``, and notes the index
in ``reacq_index``. While it stays LOST, any job with ``(dump.index -
reacq_index) mod 2**48 >= reacq_delay`` offers another and notes the new index.
So a failed reacquisition, or one whose handoff was cancelled, is asked for
again after ``REACQ_DELAY`` samples, measured at the slot's dumps. The tail
starts no job while a request waits untaken (see `Timing`_). A LOST slot
writes no updates. Its first job with a new generation is a restart and takes
it to PULL_IN.

A passing handoff writes its restart at least 1,024 samples before the
restart applies, and the slot keeps dumping with its old generation in the
meantime. To avoid a second job whose handoff would restart the slot again
during its pull-in, the tail makes no request at all, first or repeated, for
a job whose generation differs from the slot's current generation in bk_corr.
A host start written to a slot that then goes LOST on an old-generation dump
is treated the same way. For example, with ``REACQ_DELAY`` at 8,000 samples, a
slot that went LOST at sample 90,101 and whose handoff restart was written at
101,737 to apply at 102,987 asks for nothing at its dumps in between, even
though they come more than 8,000 samples after ``reacq_index``. The
``integ_reacq_handoff`` test covers this, and the retry after a failed job or
a cancelled handoff.

The tail reads the generation on bk_corr's status port in its compare cycle,
four cycles before it offers the request, and bk_corr's generation changes two
cycles after bk_corr takes the restart. So the tail sees every restart taken
at least six cycles before its request, and the job queue must catch the rest.
The request therefore carries the generation the tail read (``generation``,
which equals the job's, since the tail asks only when the two are equal), and
bk_acqq drops a request whose generation differs from the slot's present
generation in the cycle it is taken, and clears one when a restart notice of
the slot arrives later (see the acquisition specification, Reacquisition
jobs). The restart answers the loss, so nothing is lost by the drop. For
example, a handoff restart taken in cycle 100 changes bk_corr's generation in
cycle 102. A request that the tail read in cycle 101 and offers in 105 carries
the old generation and is dropped, one read in 102 or later is never made, and
one taken in cycle 100 or 101 is cleared by the restart notice in 102. The
rule does not depend on the tail's schedule, so a tail that read one cycle
earlier would be caught the same way. The ``acqq_request_after_restart`` test
takes a request in the cycle of a host start and of a handoff and in each of
the six cycles after them, and checks every one against the compare.

Bit s of ``lost_map`` is set by a status write of slot s as a master or single
in LOST, and cleared by any other write of that entry and by reset. It keeps
its value while the slot has no jobs, so a LOST slot that software turns OFF
keeps its bit.

Events
------

The event queue holds 64 entries of ``bk_event_t``. It offers the oldest entry
on ``event_head`` with ``event_valid``, and ``event_pop`` removes it.

Each source holds one event at a time until the queue takes it. The five
units that offer events through a valid and ready port, and the chain tail,
each have one skid entry in the queue. A source's ready is a register that is
high while its skid entry is empty, so no ready depends on the valids of the
same cycle. An offered event that the queue does not take in the cycle it is
accepted waits in the skid entry, and the ready stays low until the queue has
taken it:

=================  ======================  =====================================
Source             Types                   Holding
=================  ======================  =====================================
``fe_underflow``   0                       a register set by the pulse, index
                                           from ``sample_index``
``fe_overflow``    1                       likewise
bk_corr            3, 4, 7, 8              its skid entry
chain tail         5, 6, 7                 its skid entry, then the list of the
                                           tail's job, up to 6
bk_acqq            9, 10, 11               its skid entry
bk_meas            12                      its skid entry
bk_host_dma        13                      its skid entry
bk_fe              2, 14, 15               its skid entry
=================  ======================  =====================================

In every cycle the queue takes the held event with the lowest type number, and
between equal types the source higher in this table. The held events are the
skid entries, the two front-end registers and the offer of every source whose
ready is high, so an event that meets no other is taken in the cycle it is
offered. The others hold. For example,
when bk_acqq offers ``HANDOFF`` in the same cycle as bk_corr offers
``CODE_PARITY``, both readies are high and both offers are accepted. The queue
takes ``CODE_PARITY``, ``HANDOFF`` waits in the skid entry of bk_acqq and is
taken in the next cycle unless a lower type arrives, and the ready of bk_acqq
is low in that cycle and high again in the one after. Every ready is low in
the first cycle after reset. A front-end pulse is held from the cycle after it arrives, so it competes from
that cycle on. A taken event enters the queue, and ``event_pushed`` pulses in
the next cycle, unless the queue holds 64 entries at the start of the cycle,
in which case it is dropped, counted in ``event_drop_count`` and
``event_dropped`` pulses in the next cycle. A pop in the same cycle does not
make room. A front-end pulse that arrives while its
register holds an event that the queue does not take in that cycle is dropped
and counted the same way. If the queue takes the held event in that cycle, the
pulse loads the freed register.

The tail queues its events in this order within a job: ``STATE_PARITY``, the
master's ``STATE``, the slave's ``SLIP`` events (a folded between-band slip
before the job's own), and the slave's ``STATE``. A ``STATE`` event is queued at
every state change and at every restart job, with the detail of the interface.
Its old state ([6:4]) is the state field of the entry as read at the tail, or
0 when the entry has never been written or fails its parity check. So a
restart for a new generation or a change of role reports the state stored
before it. Events carry ``dump.index``.

Timing
------

Cycles are counted from the cycle in which a handshake completes to the first
cycle in which the output is high.

====================================================  ==========================
Step                                                  Cycles
====================================================  ==========================
dump taken at the head to ``loop_job_valid``          5 for a single, 6 for a
                                                      pair, when its status
                                                      reads do not wait
bk_loop accepts (its 16-cycle grid)                   0 to 15
bk_loop result taken to lock result offered           14 for a single, 15 for a
                                                      pair
lock result taken to ``loop_wb_valid``                6 when the tail starts
                                                      the job at once
lock result taken to ``update_valid``                 10 when the tail starts
                                                      the job at once and the
                                                      writer is free
====================================================  ==========================

The head reads one status entry for a single and two for a pair, one per
cycle, which is where the pair's extra cycle comes from. Its reads wait only
for the tail, which reads the entries of its own job in the first one or two
cycles after it starts the job. In bk_lock the master part enters the
13-stage lock pipeline in the cycle the loop result is taken, the slave part
follows one cycle later, and the result is offered in the cycle after the last
part leaves.

The tail takes a lock result in any cycle in which it is idle, and from the
second cycle after reset ``lock_ready`` is high in exactly those cycles. The job must not start before
the tail has room for everything it may produce, so it starts in the first
cycle from the take on in which the events of the previous job have all been
taken by the queue, the update writer has room, and the reacquisition request
is taken or none waits. The first status read comes in the next cycle, and
from then on the schedule is fixed, so ``loop_wb_valid`` comes 6 cycles after
the start. A job that starts at once therefore shows the figures of the table.
For example, a result taken in cycle 200 while the previous job's request to
bk_acqq waits until cycle 203 starts in 203, and ``loop_wb_valid`` comes in
209. Its writes, events, update and request follow on from 203, exactly as
for a result that arrives in 203 and is started at once.

The head holds one job toward bk_loop and prepares the next, so it takes a dump
every 16 cycles while bk_loop does. bk_lock holds two jobs and the tail one,
and each takes a job at least every 8 cycles while its output is taken. The
``integ_timing`` test of the integrity bench measures these figures on jobs
where nothing waits.

Where requests meet
-------------------

=====================================================  ==============================================
Meeting                                                Outcome
=====================================================  ==============================================
Between-band slip and a job of that slave in the       the job that read the flag before it was set
chain                                                  leaves it; the next job folds it in
Parity report and a job of that slot in the chain      likewise, the next job folds it in
Commit and a job of that slot at the head              the job uses the config copy as it stands
Host or bk_meas status read and a job writing the      old or new, each read is one whole entry
slot
bk_meas status read of a slot whose first job after    the copy, which equals the old entry
the epoch is being written
Tail, writer and host readback on bk_corr's status     tail first, then the writer, and the host read
port                                                   waits
Restart of a slot and the tail's request for it        a request carrying a generation other than the
                                                       slot's is dropped, a later restart clears it
Generation set-back and the tail's request             a request read after the set-back carries the
                                                       set-back generation and is taken
Two event sources in one cycle                         lower type first, the other waits in its skid entry
Event pop and a new event in one cycle                 both happen
Taken event and a full queue with a pop in one cycle   dropped and counted
=====================================================  ==============================================

Limits
------

Only the slaves detect slips. A master has no slip count of its own.

The generation is 4 bits, as in the loop processor. bk_corr lets a slot's
generation step at most once per 32 samples (see the tracking specification,
Restarts), so it comes back to a value only after more than 416 samples, and
no stored update or request of the older use is still on its way then. A slot
whose generation has come round between two of its jobs carries its old
generation again, but its first dump after those restarts has ``restarted``
set, so the head still restarts it. The generation is used only to filter loop
updates and reacquisition requests.

A navigation packet waits in its bank until the builder reads it. If the DMA
port stalls for as long as a slot takes to fill its other bank (48 symbols),
the bank is refilled before it is read.

The power test and the innovation test see a dump alone. A blockage that still
leaves most of the power, or a fade at a low C/N0, can pass a first degraded
dump. A dump of noise alone passes both tests when its magnitude stays within
``POWER_DROP`` of the mean and its relative phase within ``INNOV``, which at
45 dB-Hz and the default words happens about once in two hundred blocked
slaves.

A blockage that starts inside a dump leaves that dump partly blocked. If it
is not quite a drop, it is not frozen, and its large deviation raises ``N`` by
ten percent or more, which can hide the fully blocked dump after it from the
power test. The first dump that starts inside the blockage then goes invalid
only if the innovation test fires. Holding the means on every dump that is not
``power_ok`` closes this, but in model runs at 40 dB-Hz it biased ``N`` low
enough to turn clean dumps into false flags, so the design does not do it.

The power tests wait for ``2**DEV_SHIFT`` dumps after a row is reset or its
``periods`` changes (32 dumps with the default words), because the mean
deviation is not yet settled. In that time only the innovation and lock tests
can take a slave out of TRACK, and only the PLI average can take a master or
single out of TRACK or keep a DEGRADED one from counting noise as good. The
same holds once a slot's means have been learnt on noise, for example for a
single that passed its lock test on noise before its satellite appeared, which
stays in TRACK, and valid, for as long as its PLI average holds above
``PLI_DROP``. A master or single that left TRACK on ``pli_drop`` comes back
only once that average has climbed over ``PLI_LOCK`` again and it has counted
``RECOVER_DUMPS`` good dumps, so its signal must return early enough for that
to happen before ``LOSS_DUMPS`` bad dumps in a row, or it goes LOST and is
reacquired. From an average near -1 the climb takes four clean dumps with
``PLI_SHIFT`` 1 and 36 with the default 4. A pull-in that ends before the phase
has settled can therefore still cost a reacquisition under a short
``LOSS_DUMPS``. With ``FREQ_DUMPS`` 20 and a ``FREQ_LOCK`` sized to the dump's
SNR a handed-off master on a clear short-code signal holds TRACK after its
handoff (``top_acq recovery_master_blocked_at_track``). ``CN0_DUMPS`` counts
from the same reset. A switch to the configured integration with a nonzero
epoch adjust changes ``periods`` twice, at the shortened first dump and at the
first full one, so both counts start again at the first full dump.

One set of threshold words serves every slot. Under the default words the
integ bench, 28 satellites on L5 and L1 with a 2 m baseline turning at 30
degrees per second, 1 ms dumps and seed 1, measures the figures below. Each
comes from ``make test BENCH=integ TESTCASE=<test>`` with the test named in
the last column.

===============================================  ==============================  ===========================
Run                                              Result                          Test
===============================================  ==============================  ===========================
Slips of one cycle or more flagged within two    149 of 149 (100%)               ``integ_slip_rate``
epochs, 40 dB-Hz
False flags on clean dumps, 40 dB-Hz             0 in 10,527                     ``integ_slip_rate``
Slaves invalid at their first blocked dump,      55 of 56 (slot 47 is late)      ``integ_blockage``
50 ms blockage, 45 dB-Hz
Dumps from the end of that blockage to valid     12 to 16                        ``integ_blockage``
False flags on clean dumps, 45 dB-Hz             0 in 10,861                     ``integ_false_flags_45``
(information)
Slaves invalid at their first blocked dump,      33 of 56 (2 were not valid      ``integ_blockage_40``
40 dB-Hz (information)                           before it), re-locked after 4
                                                 to 58 dumps
===============================================  ==============================  ===========================

The blockage target is missed by one slave of 56, which is listed as a known
issue. At 40 dB-Hz a blocked dump is often no deeper below the mean than a
clean one can be, so the power test cannot see most blockages there at its
first dump without false flags, and one slave needed more than 30 dumps to
re-lock.

.. end of integrity specification

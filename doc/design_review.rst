Design review
=============

The architecture plan went through two reviews. Every fault that was shown
with a failing case is listed below, with the fix that went into the plan and
the test or run that covers it. The first nine rows come from the first
review and the next five from the second. The fifteenth row is a later
finding in the capture, and its fix changed the acquisition specification.
The next four are later findings at the unit boundaries and in the restart
and request paths. The six after them come from a review of the restart rule
alone, made from the requirements and the specification without the RTL, and
the last row is a later finding on channel-state parity. Each test
named below runs in ``make test`` and each proof in ``make formal``, and the
runs of the first boundary row are the release steps of ``doc/timing.rst``.

.. list-table::
   :header-rows: 1
   :widths: 40 9 33 18

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A handoff writes slot 10's only pending entry as a restart due up to a
       code period ahead. A dump of slot 10 before that sample makes a loop
       update with the current generation, which overwrites the restart or
       cancels it by toggling the sequence bit, so the restart never happens.
     - high
     - Restarts get their own per-slot entry that only the lane clears. The
       generation is bumped when a restart is written, updates of another
       generation are dropped, and the slot stays LOST until its first job of
       the new generation.
     - bk_corr bench, ``corr_restart_parked``, and top-level
       ``restart_no_stale_update``: the restart applies at its sample while
       the slot keeps dumping and no update of the old generation lands after
       it.
   * - Firmware commits a new code to a running slot and then pushes a job that
       targets it. The job captured the old generation, so the passing handoff
       is dropped and the slot runs the new code with no phase. A LOST master's
       handoff is lost the same way when a commit applies during the job, and
       nothing asks again.
     - high
     - A commit or restart written after a job was queued cancels that job's
       handoff. A commit written before the push applies with the handoff's
       restart at the latest. A dropped handoff is an event, and a slot still
       LOST is requested again.
     - bk_acqq bench, ``acqq_handoff``: commit before the push keeps the
       handoff, commit or restart after it cancels and reports it. Top-level
       ``acq_handoff_cancel`` (commit and restart after the push) and
       ``acq_handoff_memory`` (commit before the push).
   * - The FLL used the four-quadrant atan2(cross, dot), which jumps by half a
       cycle (500 Hz at 1 ms) at every data-bit or secondary-code flip between
       two prompts. An L5 master with NH10 never pulls in, and an L1 master is
       kicked at every bit edge.
     - high
     - Data-insensitive discriminator atan2(cross x sign(dot), abs(dot)), range
       plus or minus 1/(4T).
     - bk_loop bench, ``loop_pullin_data`` and ``loop_pullin_nh10``, with
       ``loop_bit_edge`` for a data-bit edge inside an integration. At the
       top, ``data_edge_in_integration`` (``top_track``).
   * - Powers 5, 6, 7, 8 at hypotheses 0 to 3. The token held only the best,
       the runner-up and the last two results, so the true runner-up at
       hypothesis 0, three from the best, was held nowhere, and the ratio test
       passed where the exhaustive model fails it.
     - medium
     - The runner-up is defined exactly, and the token carries the maximum of
       all results three or more back, the last two results, the best and the
       largest more than two after it.
     - bk_acq bench, ``acq_rising_peak`` and ``acq_winner_random`` against the
       exhaustive model.
   * - A whole-period job has 2,046 hypotheses, so hypothesis 2,045 is half a
       chip from hypothesis 0. With the true delay between them the runner-up
       is the same peak, the ratio is 1 and a strong signal fails.
     - medium
     - Whole-period jobs use a cyclic distance. The token keeps the bin's first
       two results and applies the wrap at the end of the bin.
     - bk_acq bench, ``acq_period_wrap``: peaks at the wrap in whole-period
       and partial-window jobs.
   * - Software captures 16 ms once and queues reuse jobs for other codes. A
       reacquisition job runs first and captures another stream, so the reuse
       jobs search the wrong samples and report nothing wrong.
     - medium
     - A capture records its stream and maker. A reuse job runs on it only if
       the last capture was a software one of the same stream, and otherwise
       captures again and says so in its result.
     - bk_acqq bench, ``acqq_reuse``, at the unit level, and top-level
       ``acq_no_signal_reuse`` (reuse, and recapture after a capture of
       another stream) and ``recovery_setting_satellite`` (recapture after a
       reacquisition capture).
   * - A pair commit lands in the master's dump cycle. The master keeps its old
       config (set wins over clear), but the slave, visited one cycle later,
       takes the new one, so a MASTER sits beside a SINGLE for an integration
       and the pair dump is lost.
     - medium
     - One pending flag per pair, kept with the master and set after both
       shadows are written. The lane decides in the master's cycle and forwards
       the decision to the slave.
     - bk_corr bench, ``corr_pair_commit_offsets``, with
       ``corr_commit_at_dump``, and top-level ``commit_at_dump_pair`` and
       ``commit_at_dump_single``.
   * - The between-band check increments slave 11's slip count at epoch
       E + 256 while a job of slot 11, read earlier, writes the old status
       back at E + 270. The increment is lost, and the epoch copy depends on
       timing, so the model cannot match.
     - medium
     - The chain is the only writer of per-slot tables. The check sets the slip
       flag in the epoch's records and a pending-slip flag that the slave's
       next job folds in.
     - bk_integ bench, ``integ_between_band_in_flight``.
   * - 14 codes of 4,096 chips at 32 chips a word is 1,792 words per lane, and
       with parity each word needs more than 32 bits, but the plan gave 7
       macros of 256 x 32, so parity had nowhere to go.
     - medium
     - Words of 32 chips and 2 parity bits, in 7 macros of 256 x 34 per lane.
     - bk_corr bench, ``corr_code_parity``: a bit flipped in the code RAM
       model raises the event and marks the dump degraded. Top-level
       ``parity_code_ram`` does the same under a tracked pair.
   * - A loop update is stored for slot 10 while a restart is pending. The
       update writer checked the generation before the restart was written, so
       the update falls due after the restart and steps the fresh NCOs with a
       result from the old signal.
     - high
     - The lane compares the stored update's generation with the slot's current
       one when it falls due and discards it on a mismatch. Its sequence bit is
       still recorded and nothing is applied.
     - bk_corr bench, ``corr_update_after_restart``.
   * - A reacquisition fails while the slot stays LOST. Nothing sets its request
       again, so the slot is stranded. With many LOST slots, reacquisition jobs
       always go first and queued software jobs never start.
     - high
     - The request of a slot still LOST is set again after ``REACQ_DELAY``
       samples. When both kinds of job wait, reacquisition and software jobs
       start alternately.
     - bk_integ bench, ``integ_reacq_retry`` (request set again after the
       delay) and bk_acqq bench, ``acqq_order`` (alternation). Top-level
       ``recovery_setting_satellite``: a set satellite's reacquisition is
       retried after the delay while queued software jobs run in turn.
   * - A slot restarts with a 20-period integration. Its FLL range at 20 ms is
       plus or minus 12.5 Hz, so it cannot pull in the handoff error, and bit
       sync cannot be found across the long dumps, so it never reaches TRACK
       after a loss.
     - high
     - From every restart until frequency lock and bit or secondary-code sync,
       the slot dumps every code period with its pull-in gains, and only then
       switches to its configured integration at an aligned epoch.
     - Top-level ``acq_handoff_long_integration``: a 20-period single
       started by a handoff dumps every period until TRACK with secondary
       sync, then 20 periods from a secondary-code epoch. The same after a
       loss and reacquisition in ``recovery_long_integration_short``, and in
       ``recovery_long_integration``, a long test (``make test-long``).
   * - The L5 slave coasts or re-seeds while the L1 slave tracks cleanly. The
       between-band check sees the L5 phase jump against L1 and flags a slip on
       both, including the healthy band.
     - medium
     - The check compares two slaves only when both have been valid, with no
       slip and no re-seed, since the previous epoch. Otherwise it takes their
       current phases as the new reference and flags nothing.
     - bk_integ bench, ``integ_between_band_coast``. At the top,
       ``band_check_coast`` and ``band_check_slip`` (``top_track``).
   * - A channel-state parity error hits a word of the active config. The slot
       is restarted through its recovery path, but with the corrupted config,
       so it reacquires the wrong code or keeps failing.
     - medium
     - The active config is reloaded from the parity-checked shadow before the
       re-seed or reacquisition. If the shadow is bad too, the slot is turned
       OFF and a parity event says so.
     - bk_integ bench, ``integ_parity_reload``, for the reload decision, and
       bk_corr bench, ``corr_state_parity``, for a flipped config word
       reloaded from its shadow or turning the slot OFF. Top-level
       ``parity_state_reload`` runs both cases on a tracking pair and a
       single.
   * - A satellite 2.5 MHz from the centre of its stream loses 6 dB in the
       capture, and one near 4.1 MHz is lost. The capture sums 5 input samples
       with no mixing, and that sum is a low-pass filter whose first null is at
       4.092 MHz.
     - medium
     - bk_snap wipes the stream at the input rate with the job's capture word
       (``JOB_CAPTURE_FREQ``, or the lost slot's carrier for a reacquisition
       job) before the sum, and each bin's replay word is taken against the
       word of the capture the job runs on.
     - Top-level ``acq_capture_if``: one satellite at an IF of 0, +2.5, -2.5
       and +4.5 MHz on the four streams, each job capturing at its stream's
       IF, finds the same winner within 1 dB of the 0 Hz power and hands off
       at the absolute carrier. bk_acqq bench, ``acqq_capture_wipe``, checks
       wiped captures, a reuse and a reacquisition capture sample by sample.
   * - Every unit is laid out alone with 500 ps input and output delays, so a
       unit may spend 1,245.566 ps from its register to an output and the unit
       it feeds another 1,245.566 ps from its input. A crossing path of up to
       2,491 ps passes both layouts in a 1,745.566 ps clock, and the full-size
       estimate, which times crossing paths whole, missed by 85 ps.
     - high
     - Unit outputs come from registers, each unit takes the synchronized
       reset through a registered stage of its own, and every core port is
       split into 350 ps for the sender, 150 ps of wire and 1,245.566 ps for the
       receiver, with hold budgeted apart. The paths that cannot meet the
       split are named in ``doc/timing.rst`` with their own budgets.
     - ``make pnr`` and ``make equiv`` of every unit under the budgets, and
       ``make synth`` at full size (``doc/timing.rst`` gives each figure and
       the README lists what does not close).
   * - bk_acqq offers a restart, bk_corr forms ``commit_ready`` from it, and
       the top's glue ANDs it with the commit into bk_acqq's cancel logic in
       the same cycle. The path crosses two units and back (-28.9 ps), and
       registering it alone would let a commit taken in the cycle before the
       cancel decision miss the cancel.
     - medium
     - bk_corr reports every commit and restart it has written as a
       registered notice, and bk_acqq decides a handoff in one cycle on
       those notices. From the decision to the handoff's restart bk_acqq
       holds ``restart_hold``, and bk_corr writes no commit then nor while
       the restart waits in its port buffer, so a commit in that window is
       written after the restart and applied, and a notice up to the
       decision cancels the handoff. A job is never both handed off and
       cancelled.
     - bk_acqq bench, ``acqq_commit_around_decision`` (a commit to the target
       in every cycle from 4 before the decision to 4 after the restart,
       single and pair, with and without start, the restart taken at once or
       held), bk_corr bench, ``corr_commit_around_handoff``, and top-level
       ``acq_commit_at_decision``. The job-queue proof holds
       ``a_no_cancelled_handoff`` and ``a_not_handed_and_cancelled``.
   * - Software writes sixteen restarts to one slot within 256 samples. The
       4-bit generation wraps, and an update computed at the first generation
       is accepted after the sixteenth.
     - medium
     - A slot's generation steps at most once in each block of 32 samples.
       A restart to a slot that has stepped in the current block waits in
       bk_corr's port buffer until the block ends, so fifteen steps span
       more than 416 samples and every update of a generation falls due
       before the generation comes back.
     - bk_corr bench, ``corr_generation_wrap`` (bursts of 20 commits, 34
       handoffs and 34 mixed restarts to one slot, no stale update applied),
       and top-level ``acq_restart_generation_wrap`` (20 starts by register).
       The assertion ``a_update_generation_fresh`` fails on a wrapped update.
   * - The job queue dropped a reacquisition request taken in the cycle of a
       restart of its slot or in the 5 cycles after it. The window followed
       from the integrity tail's schedule and the correlator's generation lag,
       and a change to either would have let a stale request through.
     - medium
     - The request carries the generation that the tail read, and bk_acqq
       drops it if the slot's generation, which it keeps from bk_corr's
       restart notices, has moved since. A restart notice after the request
       clears it.
     - bk_acqq bench, ``acqq_request_after_restart``, and the same with the
       tail's read one cycle earlier, ``acqq_request_lagging_read`` (bench
       ``acqq_lead``). The job-queue proof keeps its request property.
   * - A tracking pair gets a START commit. Between the restart's apply sample
       and the master's next dump an epoch falls, and its records take the
       phases of the restarted NCOs but the status of the last dump before
       the restart, so they are marked VALID with a relative phase that
       starts again from zero.
     - high
     - Each slot's state carries a ``restarted`` mark, set when a restart
       applies (and for the slave of a pair) and cleared at the slot's next
       dump. The snapshot carries it, and a marked record has VALID 0, a
       marked slave's record SLIP 1, and a marked slave is left out of the
       between-band check.
     - Top-level ``restart_mark_start``: an epoch between the START and the
       next dump, with an L1 partner slave that is not flagged. bk_corr bench,
       ``corr_restart_mark``, for the mark in dumps and snapshots.
   * - A tracking slave is committed OFF and later re-paired without START
       (or its master is made SINGLE and re-paired). The lane starts the
       slave's relative NCO at zero, but the generation has not moved, so
       the chain sees a slave that kept tracking, and about half such
       re-pairs pass every test with a new integer, marked VALID.
     - high
     - Every slave initialization, and every visit of an idle slave, sets the
       slave's ``restarted`` mark. The pair dump carries it as
       ``slave_restarted``, and the head restarts the slave part on it
       (WAIT_MASTER, then a re-seed that flags a slip).
     - Top-level ``restart_mark_slave_init``, both ways of re-pairing.
   * - The head's restart test and bk_loop's state check compared the dump's
       4-bit generation with one stored at the slot's previous job. Sixteen
       restarts between two jobs of a slot, which the step limit still
       allows within one 1 ms period, bring the generation back, and the
       restarted slot resumes TRACK with stale loop and lock state.
     - medium
     - The head and bk_loop treat a dump with the ``restarted`` mark as a
       restart whatever its generation. The generation and the step limit
       remain for filtering updates and requests.
     - Top-level ``restart_mark_sixteen``: 16 starts about 100 samples apart
       on a tracking master, whose first job after them is a restart job.
   * - A parity error hits a slot's pending restart entry. The lane drops the
       entry, but the slot's current generation stays one ahead of its dumps,
       so every update is discarded, the slot goes LOST, and the integrity
       tail never asks for reacquisition because the generations differ. The
       slot stays LOST until software restarts it.
     - medium
     - When a running single or master drops a bad pending restart entry,
       the lane hands back its state's generation with the flag update in
       S6, and bk_corr sets the slot's generation back to it unless a new
       restart of the slot was written since the visit's read cycle. A
       set-back notice of its own moves bk_acqq's copy of the generation
       without cancelling a handoff or clearing a request. The slot then
       goes LOST with reason 7 at its next job and asks for reacquisition
       with a generation that matches, or, if already LOST, asks again after
       ``REACQ_DELAY``. A dropped start of an idle slot is reported by
       its parity event only and needs software.
     - bk_corr bench, ``corr_restart_parity`` (single) and
       ``corr_restart_parity_pair``. Top-level ``restart_parity_recovery``
       (``top_acq``), and ``parity_update_entry`` for the update table.
   * - The architecture gave the test build's chain latency limit as about
       700 cycles, from 1,024 cycles for 256 samples. The test build's frame
       is 16 cycles, so 256 samples are 4,096 cycles. The figure was only
       stricter than needed.
     - low
     - The architecture now gives 4,096 cycles and about 3,800 for the
       chain.
     - Documentation only. ``update_latency`` (``top_chain``) measures the
       chain.
   * - The restart's due test was not stated modulo 2^48 as the update's is,
       so an apply index far behind the sample index had no stated outcome.
     - low
     - The tracking specification now states the restart's due test in the
       update's form, and what an apply index over 2^47 samples behind does.
     - Documentation only. The lane uses one test for both.
   * - A parity error flips a bit of the generation in the state word of a
       running single or master. The lane reloads the config and reports
       table 0, but the state keeps the flipped generation, so the slot's
       dumps carry it while its current generation is the true one. Every
       loop update is discarded, the head restarts the slot to PULL_IN on the
       generation change, and the tail never asks for reacquisition because
       the generations differ. The slot stays in PULL_IN, or in LOST with no
       request if a pull-in limit is set.
     - high
     - When the state word of a running single or master fails its check and
       no restart applies in the visit, the lane rebuilds the state's
       generation from the slot's current generation, one less while a
       restart is pending, and clears its ``restarted`` mark. The slot's
       dumps carry the current generation again, so it goes LOST with reason
       7 at its next job and asks for reacquisition with a generation that
       matches. A bad restart entry dropped in the same visit is set back to
       the rebuilt generation. A running slave whose state word fails beside
       a marked master is marked too, so a flipped mark cannot leave a marked
       master with an unmarked slave.
     - bk_corr bench, ``corr_state_generation_parity``, and top-level
       ``state_generation_recovery`` (``top_acq``).

Design review
=============

The architecture plan went through two reviews. Every fault that was shown
with a failing case is listed below, with the fix that went into the plan and
the test or run that covers it. The first nine rows come from the first
review and the next five from the second. The last row is a later finding in
the capture, and its fix changed the acquisition specification. Each test
named below runs in ``make test``.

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

Measurement unit (bk_meas)
==========================

bk_meas turns the state of every slot at one sample index into measurement
records. It holds the next epoch sample and arms the correlator's snapshot for
it. At the epoch each lane streams the state of all its slots, right after the
epoch sample, into a snapshot bank of its own. Once the sample index has passed
the epoch by 256, every dump at or before the epoch has left the dump chain,
so we can ask the integrity manager for each slot's status as of that epoch.
We first send the slaves' relative phases to the between-band check, wait for
its verdict, and then build one 64-byte record per active slot in slot order
and hand them to ring 0 of the DMA engine.

The epoch registers and the record layout are in the interface specification
(Measurement epochs, Measurement record). The snapshot stream is described
under Epoch snapshots in the tracking lanes document. This page covers what
happens in between, and the two ports that the integrity manager will be
built against.

Ports
-----

The module takes ``parameter bk_pkg::bk_cfg_t CFG`` and the type parameters
``snapshot_t`` (default ``bk_snapshot_t``), ``record_t`` (``bk_record_t``),
``status_t`` (``bk_meas_status_t``) and ``event_t`` (``bk_event_t``).
``LANES`` is ``CFG.lanes`` and ``SLOTS`` is ``CFG.lanes x
CFG.slots_per_lane``. All ports are in the ``clk`` domain.

====================  ===  ======================  ================================================
Port                  Dir  Width or type           Meaning
====================  ===  ======================  ================================================
``clk``               in   1                       core clock
``rst_n``             in   1                       core reset, active low, asynchronous
``frame_start``       in   1                       first cycle of a frame
``frame_cycle``       in   5                       cycle within the frame
``sample_index``      in   48                      sample index of the frame
``epoch_next``        in   48                      ``EPOCH_NEXT``
``epoch_period``      in   32                      ``EPOCH_PERIOD``, 1,024 or more
``epoch_enable``      in   1                       ``EPOCH_CTRL.ENABLE``
``epoch_last``        out  48                      ``EPOCH_LAST``, the last epoch taken
``epoch_taken``       out  1                       one-cycle pulse, an epoch is taken
``epoch_skipped``     out  1                       one-cycle pulse, an epoch is skipped
``epoch_arm``         out  1                       to bk_corr, snapshots enabled
``epoch_index``       out  48                      to bk_corr, the epoch sample
``snapshot_valid``    in   ``LANES``               from bk_corr, one snapshot per lane
``snapshot``          in   ``snapshot_t [LANES]``  from bk_corr
``status_req_valid``  out  1                       status of a slot asked for
``status_req_ready``  in   1                       request taken
``status_req_slot``   out  7                       the slot
``status_rsp_valid``  in   1                       status returned, one per request, in order
``status_rsp``        in   ``status_t``            the status
``band_valid``        out  1                       between-band entry offered
``band_ready``        in   1                       entry taken
``band_slot``         out  7                       the slave
``band_phase``        out  48, signed              its relative phase, 16 integer, 32 fraction bits
``band_end``          out  1                       the entry closes the epoch, no slot or phase
``verdict_valid``     in   1                       one-cycle pulse, the check's verdict
``verdict_slip``      in   ``SLOTS``               slots flagged by the check
``record_valid``      out  1                       record offered to DMA ring 0
``record_ready``      in   1                       record taken
``record``            out  ``record_t``            the record
``event_valid``       out  1                       ``EPOCH_SKIP`` event offered
``event_ready``       in   1                       event taken
``event_out``         out  ``event_t``             type ``EPOCH_SKIP``, slot 0, detail 0
``epoch_count``       out  32                      ``EPOCH_COUNT``
``epoch_skip_count``  out  32                      ``EPOCH_SKIP_COUNT``
``record_count``      out  32                      ``RECORD_COUNT``, records built
====================  ===  ======================  ================================================

Epoch timing
------------

The correlator compares ``epoch_index`` with the frame's sample in each slot's
read cycle and sends a snapshot when ``epoch_arm`` is high and they match. Both
therefore hold still for a whole frame. We decide the arm in the last cycle of
every frame and keep it for the next frame. It is high when epochs are enabled,
the next epoch is known and no records of the previous epoch are pending.

In the first cycle of the frame whose sample equals ``epoch_index`` the epoch
is taken if the arm is up and skipped otherwise. ``epoch_taken`` or
``epoch_skipped`` pulses in the frame's second cycle. A taken epoch updates
``EPOCH_LAST`` and the epoch count, and makes records pending. A skipped epoch
adds to the skip count, sends no snapshot and queues an ``EPOCH_SKIP`` event
with the epoch's sample index. Either way the next epoch becomes the current
one plus ``EPOCH_PERIOD`` as it stands in that first cycle, and
``epoch_index`` takes the new value only at the end of the frame, after every
lane has compared the old one.

Records are pending from the taken pulse until two cycles after the DMA engine
takes the epoch's last record. An epoch with no active slot has no record, and
it stops pending ``SLOTS`` + 2 cycles after the verdict. So, for example, with
an epoch at sample 300 and a period of 1,024, the epoch at 1,324 is taken only
if the DMA engine took the last record of epoch 300 at least two cycles before
the last cycle of frame 1,323.

When ``ENABLE`` rises we load ``EPOCH_NEXT`` and step it by the period until it
is at least two samples ahead of the current index, one step every four
cycles, so a ``NEXT`` that has already passed gives the first
``NEXT + k x PERIOD`` still ahead. Passed epochs are neither taken nor counted.
Clearing ``ENABLE`` drops the arm at the end of the frame and stops the
stepping, but a taken epoch still gets its records.

The 48-bit sums (next epoch, build sample, lock time) are split into two
24-bit halves over two cycles.

Snapshot buffer
---------------

Each lane writes its snapshots into its own ``bk_ram_1r1w`` bank of
``CFG.slots_per_lane`` words, at the slot's offset within the lane. A word
holds the snapshot with the slot number replaced by that offset, 230 bits in
the product, and the slot is rebuilt from the lane and the offset when the word
is read. The slot must therefore stay the top field of ``snapshot_t``. In the
product a bank holds 6,440 bits and maps to five macros, and at the test size
it stays in flops. Beside the banks two bit
maps in flops note which slots have a role other than OFF and which are slaves.
Every slot sends a snapshot at every taken epoch, OFF ones included, so both
maps are rewritten at each epoch. The build reads the maps one slot per cycle
and the banks only at the address of the slot in hand.

A snapshot is registered once on its way in, and its bank word and map bits
are written in the next cycle. The register keeps the bank macros' data pins
away from the unit's ports, where they would need long chains of hold
buffers. The build starts 256 samples after the epoch, so the extra cycle is
never seen.

Building the records
--------------------

The build starts in the first cycle of the frame whose sample is the epoch
plus 256 and runs in two passes over the slots.

The band pass walks every slot. For each slave it reads the bank and offers
the slot and its relative phase on the band port, unless the snapshot has
``restarted`` set. After the last slot it
offers one entry with ``band_end`` set and waits for ``verdict_valid``. The
verdict's bits are kept for the record pass.

The record pass walks the slots again. For each active slot it asks the status
port for that slot. When a response comes back we read the slot's snapshot,
and two cycles later the record goes into a 2-entry output FIFO, whose head
is offered to the DMA engine. A request is only made while the FIFO has room
reserved for it, so at most two requests are out at a time, because responses
cannot be held back. The build ends when the last record has been taken.

The record fields come from the snapshot (role, code phase, carrier phase and
frequency, code rate, and the relative phase of a slave), from the status
(C/N0, slip count, validity, lock and sync bits, state and generation) and from
the epoch. Lock time is the epoch minus ``lock_start`` modulo 2^48 when
``locked`` is set, and 0 otherwise. ``SLIP`` is the status ``slip`` bit or the
slot's verdict bit.

The snapshot's ``restarted`` bit overrides the status, which still describes
the slot before its restart or initialization (tracking, Restart mark). A
record whose snapshot has it set has ``VALID`` 0, and a slave's record has
``SLIP`` 1 as well, because its relative phase restarted from 0 or was held
while idle. A master's restart always marks its running slave, so the slave's
own bit covers both. Nothing is counted or queued for these slips, and the
status fields are otherwise taken as they are.

For example, pair 10/11 tracks with a last dump at 200,000, a start to slot 10
applies at 205,000 and epochs fall on multiples of 1,024 samples. Every record
from the epoch at 205,824 to the last epoch before the pair's next dump has ``VALID`` 0 for both slots and
``SLIP`` 1 for slot 11, although the status still reads TRACK and valid.

Status port
-----------

The status port is for the integrity manager, which keeps a copy of each slot's
status as of the slot's last dump at or before the epoch. It learns of a taken
epoch from ``epoch_taken`` and ``epoch_last``. bk_meas holds
``status_req_valid`` and ``status_req_slot`` until ``status_req_ready``. For
each request taken the responder raises ``status_rsp_valid`` for one cycle,
later than the cycle the request was taken, with the responses in request
order. There is no ready on the response. Requests come only during the record
pass, for active slots in increasing slot order, and never more than two are
unanswered.

``status_t`` is ``bk_meas_status_t`` by default:

================  =====  ===================================================================
Field             Bits   Meaning
================  =====  ===================================================================
``state``         3      channel state, encoded as in ``SLOT_STATUS_STATE``
``generation``    4      the slot's generation
``valid``         1      the slot's measurement is valid
``phase_lock``    1      phase lock indicator
``bit_sync``      1      bit sync
``sec_sync``      1      secondary-code sync
``slip``          1      a slip was flagged on the slot since the previous epoch
``cn0``           16     C/N0 in dB-Hz, unsigned 8.8
``slip_count``    32     slips flagged on the slot
``locked``        1      the slot has a lock start, so lock time is defined
``lock_start``    48     sample at which lock started
================  =====  ===================================================================

Between-band port
-----------------

The between-band check also belongs to the integrity manager. At every taken
epoch bk_meas sends, on ``band_valid`` and ``band_ready``, one entry for each
slot whose snapshot role is SLAVE and whose snapshot has ``restarted`` clear,
in slot order, with ``band_slot`` and the snapshot's relative phase in
``band_phase``. The check compares only slaves that were streamed in two
epochs in a row, so a marked slave is next compared at the second epoch in a
row in which it is streamed, against a reference taken after its restart, and
its partner gets no flag from it. Then it sends exactly one entry
with ``band_end`` set and slot and phase 0, even when there was no slave.
Valid and payload hold until ready.

The check answers each end entry with one ``verdict_valid`` pulse, in a later
cycle than the one in which the end entry was taken. ``verdict_slip`` then
carries a 1 for every slot whose record must have ``SLIP`` set by the check
(both slaves of an inconsistent partner pair). Slaves without a partner are in
the stream too, and the check ignores them. bk_meas does nothing with a
verdict outside this wait, and an assertion flags one. Partner lookup, the
wavelength ratio, the reference phases and the pending-slip flags all stay in
the integrity manager.

Until the integrity manager is built, the top level has to answer both ports:
a status responder that returns the request one cycle later, and a verdict
pulse one cycle after each end entry with no bit set.

Reset
-----

While ``rst_n`` is low every output valid and pulse is low and all state is
cleared. A build that was running is abandoned, and its remaining records are
never sent, so the DMA ring simply has fewer records for that epoch. In the
first cycle after reset a set ``epoch_enable`` counts as rising, and the next
epoch is sought again from ``EPOCH_NEXT``.

Assertions
----------

The unit checks that the arm is stable within a frame, that no epoch is taken
while records are pending, that snapshots land in their own lane and never
while the buffer is being read, that each snapshot read for a record belongs
to the slot asked for, that the records of an epoch leave in increasing slot
order, that every response and verdict was asked for, and that every valid
on its outputs holds with a stable payload until ready.

Verification
------------

The bench ``meas`` (``make test BENCH=meas``) runs bk_meas at the test size
(4 slots per lane, frame of 16 cycles) under a small frame timer. Python stand-ins
play the correlator (snapshots at C + 8 of each armed read cycle), the
integrity manager (status responses after random delays, random verdicts) and
the DMA engine (random ``record_ready``). Expected records, band entries and
epochs come from a model written from the interface specification and from
the timing above, and every port is checked in every cycle.

==================================  =======================================================
Test                                What it exercises
==================================  =======================================================
``epochs_and_records``              four epochs of a random slot plan, back-pressure on
                                    every port
``every_role``                      a fixed plan with every role, a slave in the last slot,
                                    all slaves flagged by the check
``skipped_epoch``                   records held back past the next epoch
``skip_on_last_record``             only the last record held back past the next epoch
``passed_next_and_period_change``   a ``NEXT`` already passed, a new period, a reload
``index_wrap``                      epochs, builds and lock times across the 48-bit wrap
``no_active_slot``                  every slot OFF
``reset_mid_build``                 core reset while records are being written
==================================  =======================================================

All eight tests pass with seeds 1 to 6. The product size is linted but not
simulated by the suite.

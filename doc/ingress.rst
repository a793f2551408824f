Sample ingress (bk_fe)
======================

bk_fe moves the front-end samples from the ``fe_clk`` domain into the core and
hands one sample of all four streams to the lanes and the capture unit in
every frame. On the sample side every ``fe_clk`` edge writes one entry into a
16-entry asynchronous FIFO, and a gap at the port (``fe_valid`` low) writes a
blank entry, so every sample period still takes one entry. On the core side a
free-running frame timer pops one entry per frame once the FIFO has primed,
blanks the streams that a pulse has hit, removes the DC from each component
and holds the result in the frame register for the whole frame. Beside that
path the ingress counts amplitude histograms and watches for stuck bits over
a software-set window, and it sends its own events to the event queue. The
port-level rules (priming, underflow, the DC formula, blanking, the window,
the counters and events) are in the interface specification.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Module
     - Clock
     - Contents
   * - ``bk_fe_write``
     - fe_clk
     - Forms the entry (blank flag, samples zeroed on a gap), drives the
       FIFO's write enable and turns each dropped write into a flip of the
       overflow toggle.
   * - ``bk_async_fifo``
     - both
     - 16 entries of 33 bits with Gray-coded pointers. Read data shows the
       oldest entry while the FIFO is not empty.
   * - ``bk_fe_read``
     - clk
     - The primed flag, the pop decision, the entry register, the overflow
       synchronizer, the three counters with their pulses and the gap run
       counter.
   * - ``bk_fe_timer``
     - clk
     - ``frame_cycle``, ``frame_start``, the decoded pop and last-cycle
       strobes, and the 48-bit sample index. The index increment runs in two
       registered 24-bit halves and is loaded at the frame boundary.
   * - ``bk_fe_dc``
     - clk
     - Eight copies, one per stream and component. The output register of
       each copy is that component's sample in the frame register.
   * - ``bk_fe_blank``
     - clk
     - The power compare, hold counters, blanked decisions, run starts, the
       four blank counters and the pulse run counter.
   * - ``bk_fe_window``
     - clk
     - Window position, the counting and published histogram banks, the
       bits seen at 0 and 1, the stuck registers and the window-end event.
   * - ``bk_fe_events``
     - clk
     - Holding registers of the window, gap and blank events, the output
       register towards the event queue and the flags that merge a new
       event into one of its source that still waits.

A frame, cycle by cycle
-----------------------

Everything on the core side is tied to ``frame_cycle``. The pop is decided two
cycles before the frame boundary, so that the new frame is complete in the
cycle that shows ``frame_start``. ``frame_start`` is therefore not delayed
against ``frame_cycle``. In the test build (``FRAME_CYCLES`` = 16) the pop is
decided at cycle 14, and in the product at cycle 26.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - ``frame_cycle``
     - What happens
   * - ``FRAME_CYCLES - 2``
     - Pop decision. Primed and not empty pops the oldest entry, primed and
       empty is an underflow and clears primed, not primed gives a blank
       frame. The popped entry (or a blank one) is registered.
   * - ``FRAME_CYCLES - 1``
     - The blanking decision is made from the registered entry, and the DC
       stage reads ``dc_shift`` and the accumulators and writes the corrected
       (or, where blanked, zero) samples into the frame register. The blank
       and blanked flags, the incremented index, the hold counters and the
       histogram bin of each component load at the same edge.
   * - 0
     - ``frame_start``. ``frame`` holds the new index, blank flag and samples
       and keeps them until the next boundary. An underflow or gap of this
       frame shows in its count and in ``underflow_pulse`` from this cycle.
   * - 1 and 2
     - The accumulator update runs in three registered steps (difference,
       shift, add) and the new value is in place from cycle 2, well before the
       next sample arrives at ``FRAME_CYCLES - 1``. The histogram bin read in
       cycle 0 is written back incremented in cycle 1, and the blank counts
       and both run counts change in cycle 1.
   * - 1 to 3, last frame of a window
     - Cycle 1 settles the stuck bits, cycle 2 copies the counting bank into
       the published bank and clears it, and from cycle 3 the window status,
       the stuck registers and the window event are out.

Because ``dc_shift`` is read in the last cycle of a frame, a new shift is used
from the next frame boundary after it reaches the port. With a shift of 0 the
output bypasses the correction, but the accumulator still follows the
samples, so switching from 0 to another shift starts from the last sample
rather than from the old mean.

In reset ``frame_cycle`` is 0 and ``frame_start`` is low. The first cycle out
of core reset is cycle 0 of the frame with index 0, where ``frame_start`` is
high, and that frame is always blank because nothing can have primed yet.
The timer's strobe flop resets high for that first cycle, so we gate it with
the core reset to keep it low while the reset is held.

Blanking and the window
-----------------------

The blanking decision needs only the registered entry and four hold
counters, so it fits into the last cycle of the frame beside the DC stage.
The power is two 4-bit squares and an add, and the compare against the 8-bit
threshold follows. A blanked stream drives the ``blank`` input of its two DC
copies, which gives the zero output and keeps the accumulators still in one
move. The blank counters are incremented a cycle later from a registered
copy of the decision, to keep the 32-bit increments off the compare path.

The run counters take their counts where the events are made, from the
registered run starts in the ``frame_start`` cycle, before
``GAP_EVENT_OFF``, ``BLANK_EVENT_OFF`` and the holding registers of the
events. That is why an event that is merged, dropped or turned off still
counts. The pulse run counter adds the number of streams that start a run in
the frame, 0 to 4, which a small adder forms from the four run-start flops
ahead of the 32-bit add. For example, with a hold of 3 a pulse hit at
sample 100 and a gap at samples 101 and 102 blank samples 100 and 103, which
are two runs, two ``FE_BLANK`` events and two counts.

The histograms have eight banks of 16 counters of 24 bits, for the counting
window and again for the published one, 6,144 flops in all. That is below
the size at which arrays go into RAM macros, and flops let the whole bank be
copied and cleared in one cycle at the window end, which is what makes a
published window consistent without any handshake with software. Only one
bin per component changes per frame, so a bank has one read mux and one
incrementer, and the read and the write-back sit in two cycles of their own.
The host reads the published bank through a 128-way mux in the register
block's decode cycle.

For the stuck-bit check we keep, per ``fe_data`` bit, whether it was seen at
1 and whether it was seen at 0 in the window, and a count of non-blank entries
that saturates at 64. A bit is stuck where one of the two flags is still
clear. The lowest newly stuck bit for the event is found with a 32-bit
priority encoder in the settle cycle, which is off every frame path.

A write of ``INGRESS_WINDOW`` reaches the ingress as the new length and a
restart pulse in the same cycle, and every frame loaded from that cycle on
belongs to the new window. The position and the stuck-bit flags restart with
the pulse itself. The compare that ends a window uses a registered copy of
the length minus one, which is still stale in the pulse's cycle, so a frame
loaded in that cycle ends its window only if the new length is 1. A restart
flop one cycle later abandons the window ends still in flight and clears the
histogram banks. A frame loaded with the pulse reads its bin in that
clearing cycle and takes 0 as the old count, and a window that ends with
that frame is not abandoned.

The two banks are cleared and copied through flops of their own, one clear
and one copy flop per component. They are loaded a cycle early, from the
port's restart pulse and the settle step, with the values that the restart
and the publish step will have. The 3,072 flops of each bank then hang off
these flops and not off the restart, which also steers the window position
and the stuck-bit flags.

The event port
--------------

The window, gap and blank events share one port to the event queue. Each
of the six sources (window ends, gap runs and the pulse runs of each stream)
has a holding register, and the output register takes the held event of the
lowest type first, which puts the window ahead of gaps and gaps ahead of the
blank events of streams 0 to 3. The output register loads only while it is
empty, and the queue's ready only clears its valid flop. We keep the ready
off the load because it comes late out of the queue's priority pick and
would otherwise reach the enables of every holding and output flop. A taken
event therefore leaves the port idle for one cycle before the next.

An event waits from the cycle it reaches the port until the queue takes
it, first in its holding register and then in the output register. A run
start reaches the port in the ``frame_start`` cycle of its frame, and a
window end in cycle 3 of the window's last frame, with the new window
registers. Beside the output
register a one-hot flag records which source its event came from, and a
source waits while its holding register is full or its flag is set with
the output valid. A new event of a waiting source does not load anything,
so it merges into the waiting event, which keeps its index and detail. The
run counters, the interrupt bits and the window registers all take their
inputs ahead of the port and still see every run and every window.

For example, while the queue takes nothing, the event of a first gap run
waits in the holding register or the output register, and two more gap
runs merge into it. Software then reads one ``FE_GAP`` event and 3 more in
``GAP_RUN_COUNT``. In the same way, with windows of 10 frames and the port
held for 40 frames, the event of the window that ended first waits and
the next three windows merge into it, so the following ``FE_WINDOW``
event has a ``SEQUENCE`` 4 higher.

The flag is not cleared by the ready, so an event that reaches the port in
the cycle the queue takes the waiting one of its source still merges. That
keeps the ready off the holding registers as well.

Latency
-------

From the pop decision to the frame output is two core cycles. From the port
it depends on the FIFO level, which priming sets to 8 entries. The first entry
after priming was written 7 sample periods before the entry that completed
the level, and the pop then waits for the pointer synchronizer, the next pop
strobe and the two cycles above. That entry therefore reaches the frame
output between 7 sample periods and 8 sample periods plus about five core
cycles after its ``fe_clk`` edge. At a steady sample rate the level and so the
latency then stay where they are. After an underflow the FIFO primes again at
8, which brings the latency back to within one sample of its earlier value.

As an example from the unit bench at ``FRAME_CYCLES`` = 16, with a core period
of 1,746 ps and ``fe_clk`` at 27,936 ps, one run primed at a latency of
205,746 ps, which is 7.36 sample periods, and kept it for all 298 samples
(``make test BENCH=fe TESTCASE=continuous SEED=1``).

Clock and reset crossings
-------------------------

Only three things cross between the domains:

* the FIFO pointers, inside ``bk_async_fifo``, as Gray codes through
  synchronizers of three stages into the core domain and two into the fe
  domain;
* the overflow event, as a toggle flop in the fe domain that is read through a
  three-stage ``bk_sync`` and compared with its previous value in the core
  domain, which gives one ``overflow_pulse`` per dropped write;
* the resets, the core reset through ``bk_reset_sync`` into the fe domain and
  the fe reset through a two-stage ``bk_sync`` into the core domain.

The toggle carries one event per ``fe_clk`` cycle at most, which the core
side resolves in four cycles, so it is safe as long as ``clk`` is at least
four times ``fe_clk``. The design has 16 or 28.

A core reset reaches the fe side at once. An fe reset reaches the core side
only on a ``clk`` edge, because core registers that the fe reset does not
clear (primed, the entry registers, the gap and overflow flags) read the
FIFO's read side and the overflow synchronizer. Cleared at an arbitrary point
of the ``clk`` period, those could be caught half cleared at the next edge,
which would count an underflow twice or not at all, pass one stale entry as a
good sample, or report a false overflow. So the FIFO's read side takes the
write reset through a synchronizer on its own clock, and the toggle's
synchronizer and its compare flop are cleared by core reset or by the
synchronized fe reset. Both readers take the fe reset from the second ``clk``
edge that samples it low, as the interface specification gives in Clocks and
resets.

The fe side clears its write pointer and toggle at once, while the core side
still runs for two edges. The write pointer's synchronizer into the core and
the toggle's synchronizer therefore have one stage more than the fe reset's
path, so a value caught in that jump is still inside them when the reset
arrives, even if the reset's first stage resolves an edge late. The FIFO also
ignores writes while its write side is in reset, because ``wr_en`` carries no
reset term and the read side can still take old entries in those two edges.
A write reset alone must therefore stay low for at least two ``clk`` edges,
which the fe reset synchronizer of the block gives, since it holds bk_fe's
``fe_rst_n`` low for at least one ``fe_clk`` period. The counters and pulses
themselves are cleared by core reset only.

Note that the ``fe_rst_n`` input of bk_fe is the block's ``fe_rst_n`` after
the block's two-stage reset synchronizer on ``fe_clk``. It falls with the
block's but rises two ``fe_clk`` edges later, and the FIFO's write side leaves
reset two edges after that. Counting the ``fe_clk`` edges after the block's
``fe_rst_n`` rises, as the interface specification does, the samples at edges
1 to 4 are ignored and the first entry comes from edge 5, which is the third
edge after bk_fe's own input rises. After a core reset the sample side
likewise waits for the core reset to pass its synchronizer before it writes.

Resets of one domain
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * -
     - fe reset alone
     - Core reset alone
   * - Frame timer and index
     - Keep running.
     - Restart at index 0 in the first cycle out of reset.
   * - FIFO
     - Emptied. Writes resume at edge 5 after the block's ``fe_rst_n``
       rises.
     - Emptied. Nothing is written until the core reset has passed the
       synchronizer.
   * - Primed and frames
     - Unchanged, so the first pop whose cycle starts at the second ``clk``
       edge after the fall or later finds the FIFO empty, counts one
       underflow and primes again. Frames in between are blank.
     - Cleared, so frames are blank until the FIFO has 8 entries.
   * - DC accumulators
     - Kept.
     - Cleared.
   * - Counters
     - Kept.
     - Cleared.

What the counters count
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Counter
     - One count for
     - Visible
   * - ``underflow_count``
     - a frame whose pop found the FIFO empty while primed
     - in that frame's ``frame_start`` cycle, with ``underflow_pulse``
   * - ``gap_count``
     - a popped entry that was written while ``fe_valid`` was low
     - in that frame's ``frame_start`` cycle
   * - ``overflow_count``
     - a write dropped because the FIFO was full
     - four to five core cycles after the ``fe_clk`` edge, with
       ``overflow_pulse``
   * - ``gap_run_count``
     - a popped gap entry whose previous popped entry was not one, or the
       first popped since core reset
     - from cycle 1 of that frame
   * - ``blank_run_count``
     - each stream blanked in a frame whose previous frame did not blank it,
       so up to 4 per frame
     - from cycle 1 of that frame
   * - ``blank_count``
     - a blanked sample of its stream
     - from cycle 1 of that frame

A blank frame while not primed counts nothing, so after an underflow the
frames that wait for 8 entries add to none of the counters. A gap entry is
counted only when it is popped. An entry that an fe reset flushes is never
counted. Frames that pop nothing neither start nor end a gap run, so a gap
entry, an underflow and another gap entry make one run.

Known weaknesses
~~~~~~~~~~~~~~~~

* An overflow in the last two core cycles before ``fe_rst_n`` falls is lost,
  because the reset clears the synchronizer that carries it. One from just
  before those can be counted up to three core cycles after the fall.
* The upper half of the index increment first matters after 2^24 frames
  (about 0.8 s), which no simulation reaches. The step-by-one rule is
  asserted but is only exercised on the lower half.
* A merged event is not counted in ``EVENT_DROP_COUNT``, and its index is
  lost. The run counters count merged runs, ``SEQUENCE`` counts merged
  windows, and the interrupt bits are set by both.
* A gap or blank event in the output register holds back a waiting window
  event, although the window's type number is lower. The queue does not
  take it while other sources offer lower types, for example in a long run
  of ``LATE_UPDATE`` events, and window ends in that time merge. With
  windows of a few frames software then sees few ``FE_WINDOW`` events.
* The event queue's formal proof ties the ingress event source off, so that
  source is checked in simulation only.
* A window of length 1 that starts with a frame loaded in the cycle of its
  restart pulse is not exercised, because the unit bench reads every
  published histogram over 128 cycles, longer than such a window. An
  assertion checks the position after a frame loaded with the pulse.
* The eight clear flops of the histogram banks are equal, as are the eight
  copy flops, and synthesis may merge each set into one flop with 3,072
  loads, as it has merged equal lane registers elsewhere. A synthesis of
  ``bk_fe`` alone at the product size kept all sixteen, and the full-size
  synthesis has not been run since they were added.

Assertions
----------

Each module ends with concurrent assertions. Among them: no pop while not
primed or while the FIFO is empty, pops only on the pop strobe, primed set
only at a level of 8, ``frame_cycle`` steps by one and wraps at
``FRAME_CYCLES``, ``frame_start`` exactly at cycle 0, the index steps by one
per frame and holds otherwise, the frame is stable outside ``frame_start``,
blank entries and frames carry zero samples, no write is enabled into a full
FIFO, the FIFO is empty while the sample side sees the core in reset, the
FIFO's read side is empty from the second ``clk`` edge that samples an fe
reset, each
counter steps with its pulse, each run counter steps by the run starts of its
frame, the event port is idle for a cycle after each taken event, no source
has an event in its holding register and in the output register at once, a
held event stays unchanged until it moves on, an event of a source that does
not wait is held in the next cycle, the bank clear and copy flops equal the
restart and publish steps, and the DC accumulator stays within the range of
the mean and is complete before the next sample.

Unit bench
----------

``dv/benches/fe`` drives random samples and gaps at the port with ``fe_clk``
at ``FRAME_CYCLES`` core periods, or 7% slower or faster, and resets either
domain in the middle of a frame. It records every sample written and every
frame, and replays them against the formulas of the interface specification:
each frame's index, which entry it took (in order, with skips only where an
overflow or an fe reset explains them), the corrected samples from a Python
DC model, the primed, underflow and gap behaviour, the pulses against the
counters, and the latency after each priming. Every run ends by stopping
``fe_clk`` and draining the FIFO, so that every written sample is accounted
for. New shifts are written in the first, a middle or the last cycle of a
frame, so the cycle in which ``dc_shift`` is read is checked too.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Case
   * - ``continuous``
     - Nominal rate, no gaps, changing shifts. One priming, no counts, a
       constant latency.
   * - ``gaps``
     - 20% gaps with bursts. The gap count matches the blank entries popped.
   * - ``underflow_slow_clock``
     - ``fe_clk`` 7% slow. At least three underflows, nothing lost, priming
       latencies within one sample of each other.
   * - ``overflow_fast_clock``
     - ``fe_clk`` 7% fast. Every missing sample is an overflow count.
   * - ``fe_reset_mid_traffic``
     - fe reset alone. Index and DC state kept, one underflow, priming again.
   * - ``fe_reset_with_overflow``
     - fe reset while the FIFO overflows, taken with an odd overflow count. No
       false overflow while the FIFO refills.
   * - ``core_reset_mid_traffic``
     - Core reset alone. Frame timer, index, counters and DC state restart,
       nothing written during the reset is used.
   * - ``fe_reset_every_cycle``
     - An fe reset falling in each of the 16 cycles of a frame in turn. The
       first blank frame is the one the interface specification gives for the
       cycle of the fall, and exactly one underflow is counted, in that frame.
   * - ``fe_reset_first_entry``
     - The first entry after an fe reset is the sample of the third edge
       after the bench releases bk_fe's ``fe_rst_n``, which is edge 5 of the
       block's ``fe_rst_n``.

Those tests also check that no control output (``frame_start``, the pulses,
``event_valid``, ``primed``) is high while the core reset is held.

The blanking and window tests feed the model package (``IngressCore``) with
the frames that the ingress made. The FIFO keeps its entries in order, so the
popped frames of a stretch without underflow are consecutive port samples.
The bench finds where the stretch starts by trying each start against the
model's first 48 frames, and from there compares every frame (samples and
blanked flag), every published window (sequence, end index, stuck bits and
levels, and all 128 histogram words read through the read port while the next
window counts), every event taken from the event port with its ready held
back at random, the blank and gap counts, and the interrupt pulses.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Case
   * - ``hist_windows``
     - Windows of 100 frames with gap bursts of 40 samples every 130, so
       several windows end inside a gap.
   * - ``blank_pulse_train``
     - Pulses from the signal generator, 1, 5 and 20 samples wide at about 12
       per 2,600 samples with holds of 0, 3 and 8, on band 1, a noise
       threshold on stream 0, one pulse cut by a gap, and windows running.
   * - ``blank_at_start``
     - A pulse on streams 0 and 2 in the first samples after reset.
   * - ``stuck_bits``
     - Bits stuck at 1 and at 0 on I and Q of three streams, a bit that
       changes once per window, and single-sample flips of two bits at the
       last frame of a window and the first frame of the next.
   * - ``window_restart_at_end``
     - A restart sampled in cycle 1 of a window's last frame abandons that
       window, and the next ends one window length later.
   * - ``window_restart_late_in_frame``
     - Restarts sampled in the last two cycles of a frame, the second in the
       cycle that loads the next frame. The next frame is the first of the
       new window.
   * - ``fe_reset_mid_window``
     - An fe reset in mid-window. The window runs on over the blank frames.
   * - ``core_reset_mid_window``
     - A core reset in mid-window clears every ingress status output in the
       first cycle out of reset, and windows start again after a restart.
   * - ``window_events_held_back``
     - The event port is held for 40 frames while windows of 10 frames end,
       and then over four ends of 64-frame windows with a stuck bit in three
       of them. The events taken, their ``SEQUENCE`` steps and the windows
       published (status, stuck registers and histograms) match the merges
       that the model predicts.
   * - ``run_counts_merged``
     - Four bursts of short gap runs alternating with pulse runs, the
       pulses of each burst on one stream, with the event port held over
       each burst. The run counters match the stimulus
       and the model, and the events taken plus the merges that the model
       predicts give the counts (5 and 20 gap runs, 8 and 20 pulse runs at
       seed 1).

Every test passes with ``make test BENCH=fe`` at ``FRAME_CYCLES`` = 16 for
seeds 1, 2 and 3. The first eight also passed for seeds 1 to 6 before
blanking and the window were added. The product frame of 28 was run by
overriding the ``FRAME_CYCLES`` parameter outside the make flow, with the
first eight for seeds 1 to 3 before blanking and the window were added, and
with every test but the rewritten ``window_events_held_back`` for seed 1 at
the present RTL.

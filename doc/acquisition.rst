Acquisition
===========

Acquisition finds a satellite's code phase and Doppler from a stored piece of
signal. Three units share the work. bk_snap decimates one stream to
4.092 Msps and captures it in SRAM, then replays it as many times as the
search needs, each replay wiped by its own Doppler bin. bk_acq runs the replay
through a chain of ``NUM_PE`` processing elements (512 in the product, 16 in
the test build) that correlate it against the code at ``NUM_PE`` code offsets
at once, and passes a token down the chain that keeps the best power and the
runner-up of each bin. bk_acqq queues the jobs from software and the
reacquisition requests from the integrity manager, runs them one at a time,
tests the winner and hands a passing winner to its channel as a restart.

::

   frame --> bk_snap -- capture --> capture RAM (8 macros, 256 x 256)
               |  replay + wipe  <------'
               v
   segments <- bk_acq head --> PE 0 -> PE 1 -> ... -> PE NUM_PE-1
               |  code NCO        token: group 0 -> group 1 -> ... -> tail
               |  (bk_corr acq source)                         |
               v                                               v
   bk_acqq <------------------ bin results ------------- result register file
     |  job FIFO, request bits, tests, handoff
     +--> restart (bk_corr), events (bk_integ), record (acquisition ring)

We took one idea from the motion-estimation literature, the linear array in
which the running best moves from PE to PE into a register file instead of
meeting in a compare tree ("Scalable and Low Cost Design Approach for
Variable Block Size Motion Estimation", section "Array Organization"). The
rest is our own.

Everything below is bit exact. A transaction-level model that follows it
reproduces every result, record, event and restart. Index arithmetic on
sample indices is modulo 2^48, and ``sat(x, lo, hi)`` clamps x to the range
lo to hi.

A job from start to end
-----------------------

A job goes through these steps, one job at a time:

1. bk_acqq picks the job (a queued software job or a pending reacquisition
   request) and numbers it.
2. It captures, or reuses the last capture if the job allows it.
3. bk_acq searches every bin. For each bin it replays the capture once per
   pass of up to ``NUM_PE`` hypotheses, and writes the bin's best and
   runner-up into the result register file and to bk_acqq.
4. bk_acqq keeps the winner over the bins, applies the threshold and ratio
   tests and, for a passing job with a target slot, writes a restart.
5. It queues its events and offers the result record to the acquisition ring.

Job settings
~~~~~~~~~~~~

A job is a ``bk_pkg::bk_acq_job_t``. Software fills it through the job
staging registers. The fields are read as follows, with the effective values
used everywhere below:

====================================  =============================================================================
Field                                 Meaning and effective value
====================================  =============================================================================
``stream``                            stream captured, ``2 x antenna + band``
``reuse``                             run on the last capture if it qualifies (see Capture reuse)
``code_src``                          0 memory code copied from a lane, 1 Gold pair
``code_lane``                         lane whose code RAM holds the memory code
``code_index``                        memory code 0 to 13, or Gold tap table entry
``code_length``                       code length in chips, at least 4
``lfsr1_init``, ``lfsr2_init``        Gold initial states
``period_samples``                    code period in decimated samples, ``PER``; 0 is taken as 1
``code_rate``                         chips per decimated sample x 2^32
``center_freq``                       carrier frequency of bin 0, cycles per *input* sample x 2^32 (the unit of a
                                      slot's carrier frequency word), signed
``bin_step``                          frequency step between bins, same unit, signed
``bin_count``                         ``B``, number of bins; 0 is taken as 1 and values above 64 as 64
``hyp_start``                         ``HS``, first hypothesis
``hyp_count``                         ``H``, number of hypotheses; 0 is taken as 1
``coherent``                          code periods per coherent interval, ``C``; 0 is taken as 1
``noncoherent``                       coherent intervals per power, ``K``; 0 is taken as 1
``shift``                             decimation shift, 0 to 7
``capture_freq``                      carrier word of the capture wipe, same unit as ``center_freq``, signed
``threshold``                         minimum winner power
``ratio``                             minimum winner to runner-up ratio, unsigned 8.8
``target_valid``, ``target_slot``     slot that gets the handoff
``reacq``                             set by bk_acqq for reacquisition jobs, ignored on the push port
====================================  =============================================================================

From these we derive, in bk_acqq:

* the coherent interval ``LC = C x PER`` decimated samples,
* the integration ``N = K x LC`` decimated samples,
* the span ``L = 2 x (HS + H - 1) + N``, the number of captured samples the
  job reads, and the capture length ``LCAP = min(L, 65536)``,
* the passes per bin ``Q = ceil(H / NUM_PE)``,
* ``cyclic``, which is 1 when ``2 x H >= PER``. Such a job covers a whole code
  period and measures hypothesis distances around the period.

All of these are exact integers. ``LC`` is below 2^24 and ``N`` below 2^32.
A job must have ``LC`` of at least 128. Shorter coherent intervals are
outside the design, and the results of such a job are not specified.

Hypothesis j of a job (j = 0 to H - 1) is the absolute hypothesis
``h = (HS + j) mod 2^16``. It places the start of the code at decimated sample
``2h`` of the capture, so hypotheses are two decimated samples apart, half a
chip at 1.023 Mcps and 4.092 Msps.

Capture
-------

bk_snap takes the frame that the lanes take, after DC removal, wipes the
selected stream with the capture carrier at the input rate, and sums 5 wiped
input samples into one decimated sample. The wipe moves the signal that sits at
``capture_freq`` to zero frequency before the sum, which is a low-pass filter
whose first null is at 4.092 MHz. Without it a satellite 2.5 MHz from the
centre of the stream would lose about 6 dB and one near 4 MHz nearly all of its
power. Frames are taken one after another, every frame, blank or not. A frame
with ``blank`` or ``blanked`` set counts as a sample of zero, and the capture
NCO advances on it as on any other. The first input sample, with index ``S0``,
is the sample of the first ``frame_start`` strictly after the cycle in which
the capture request is taken.

The capture NCO starts at phase 0 on sample ``S0``. Input sample ``S0 + n``
(n = 0 to ``5 x LCAP - 1``) is wiped with the lanes' 64-entry table (``COS``
and ``SIN`` of amplitude 31, see the tracking document, Carrier NCO), in the
lanes' sense, a multiplication by ``exp(-j phase)``::

    phase(n) = (n x capture_freq) mod 2**32
    c        = phase(n)[31:26]
    wi(n)    = I(S0+n) x COS[c] + Q(S0+n) x SIN[c]      at most 352 in magnitude
    wq(n)    = Q(S0+n) x COS[c] - I(S0+n) x SIN[c]

Decimated sample m (m = 0 to ``LCAP - 1``) sums the wiped input samples
``5m`` to ``5m + 4`` and drops the table's gain of 32 together with the
job's shift::

    sum_i = wi(5m) + ... + wi(5m+4)                      at most 1,760 in magnitude
    d_i   = sat((sum_i + 2**(shift+4)) >> (shift+5), -8, 7)

where ``>>`` is an arithmetic shift, so halves round up, and the same for Q
with ``wq``. With ``capture_freq`` at 0 every sample is rotated by the table's
first entry (31, 2), which is 3.7 degrees and a gain of 31/32, and the
decimated samples are close to those of a plain 5-sample sum.

Decimated sample m is stored at capture address m. The capture RAM holds
65,536 samples of 8 bits (I in the upper nibble, Q in the lower) in 2,048
words of 256 bits, sample m in bits ``8(m mod 32) + 7`` to ``8(m mod 32)`` of
word ``m / 32``. It is one ``bk_ram_1rw`` of 2,048 x 256, which maps to the 8
macros of 256 x 256. The capture takes ``5 x LCAP`` frames and ends with
``capture_done``.

Replay and carrier wipe
-----------------------

bk_acq asks bk_snap for one *segment* per pass. A segment names a start
address, a length in samples, a wipe frequency and a minimum number of
cycles. bk_snap sends replay sample i of the segment (i = 0 to length - 1),
read from capture address ``(start + i) mod 65536``, in consecutive cycles
with no gap, marks sample 0 with ``replay_first``, and leaves at least
``min_cycles`` cycles between the first samples of two segments. The segment
after the current one is taken while the current one is still being sent, so
segments follow back to back unless ``min_cycles`` asks for idle cycles.

The wipe NCO is reset at the start of every segment. With ``w`` the segment's
frequency word and ``d`` the decimated sample at replay index i::

    phase(i) = (i x w) mod 2**32
    k        = phase(i)[31:29]
    wi = d_i x COS[k] + d_q x SIN[k]
    wq = d_q x COS[k] - d_i x SIN[k]
    out_i = (wi + 2) >> 2                        range -6 to 6
    out_q = (wq + 2) >> 2

with the 8-entry tables, taken at the middle of each phase step and scaled to
about 2.6::

    k       0   1   2   3   4   5   6   7
    COS     2   1  -1  -2  -2  -1   1   2
    SIN     1   2   2   1  -1  -2  -2  -1

This is the same sense as the lanes, a multiplication by ``exp(-j phase)``.
The wiped sample goes out on ``replay_sample`` as two signed 4-bit values. For
bin b of a job the word is ``w = (5 x (f_b - F_cap)) mod 2^32`` with
``f_b = (center_freq + b x bin_step) mod 2^32``, because the capture holds one
sample for every 5 input samples and has already been wiped at ``F_cap``.
``F_cap`` is the ``capture_freq`` of the capture that the job runs on: the
job's own when it captures, and the word recorded with the earlier capture
when it reuses one.

The search chain
----------------

Passes
~~~~~~

Bin b (b = 0 to B - 1) is searched in Q passes, and the passes run in the
order bin 0 pass 0, bin 0 pass 1, up to bin B - 1 pass Q - 1. Pass q of a bin
covers hypotheses ``j = q x NUM_PE + k`` for PE k with
``k < Hq = min(NUM_PE, H - q x NUM_PE)``. Its segment starts at capture
address ``a_q = (2 x (HS + q x NUM_PE)) mod 65536`` and is ``N + 2(Hq - 1)``
samples long. For example the search of the targets (H = 2,046 on 512 PEs)
has four passes per bin of 512, 512, 512 and 510 hypotheses.

The head works out each segment over two cycles and then offers it, so the
first segment of a job is offered three cycles after the job is taken (or
after the code copy ends). The replay holds two segments, so later segments
are offered well before they are needed and the extra cycle adds nothing to
a pass.

Code stream
~~~~~~~~~~~

The head of the chain makes the code stream from the acquisition source of
bk_corr. For a memory code it first copies code ``code_index`` of lane
``code_lane`` into the source's buffer and waits for ``acq_copy_busy`` to
fall. A parity error in the copy (``acq_copy_error``) does not stop the job
and is not reported in its results. At the start of every pass it
restarts the source at chip 0 and resets its code NCO. For code sample n
(n = 0 to N - 1) of the pass::

    acc(0)     = 0
    acc(n + 1) = (acc(n) + code_rate) mod 2**32
    carry(n)   = 1 when that addition wraps
    chip(n)    = chip number (carry(0) + ... + carry(n - 1)) mod code_length

and the code value is ``c(n) = +1`` for chip value 0 and ``-1`` for chip value
1. The code NCO never resets inside a pass, so a period that is not a whole
number of samples keeps its true code. Code samples outside 0 to N - 1 are
invalid. Coherent intervals end after code samples ``n = u x LC - 1`` (u = 1
to K), and the last of them ends the pass.

PEs
~~~

Replay samples move one register per PE and code samples three, so when the
pair reaches PE k, replay index i meets code sample ``n = i - 2k``. PE k
therefore correlates the segment against the code delayed by 2k samples,
which is hypothesis j of the pass, and every stream is read once.

For coherent interval u (u = 0 to K - 1) PE k forms::

    ci(u) = sum over n = u x LC to (u + 1) x LC - 1 of c(n) x out_i(n + 2k)
    cq(u) = the same with out_q

in 20-bit two's complement that wraps (it cannot wrap for ``LC`` up to
87,381). At the end of the interval each sum is reduced to a saturated
magnitude and its square is added, bit-serially during the next interval,
into the noncoherent sum::

    mi(u) = min(|ci(u)|, 32767)
    mq(u) = min(|cq(u)|, 32767)
    power = min(mi(0)^2 + mq(0)^2 + ... + mi(K-1)^2 + mq(K-1)^2, 2**32 - 1)

So the power of hypothesis j is an unsigned 32-bit number. Only the PEs with
``k < Hq`` give results. The others compute on the same streams and their
sums are never read.

Best and runner-up
------------------

The best of a bin is its largest power, and the lowest j among equal powers.
Its runner-up is the largest power among the hypotheses more than 2 away from
the best (more than one chip), again the lowest j among equal powers. The
distance between j1 and j2 is ``|j1 - j2|``, or in a cyclic job
``min(|j1 - j2|, H - |j1 - j2|)``. When no hypothesis is far enough (always when
H is 3 or less), the runner-up is power 0 at hypothesis 0xFFFF.
Hypotheses go out as absolute ones, ``(HS + j) mod 2^16``.

Two examples. Powers 5, 6, 7, 8 at j = 0 to 3 and 1 elsewhere give the best 8
at j = 3 and the runner-up 5 at j = 0, three away. In a cyclic job of
H = 2,046 with the peak 900 at j = 0 and 850 at j = 2,045, the runner-up is
not 850, because j = 2,045 is one hypothesis from j = 0 around the period.

The token
~~~~~~~~~

The token carries the search state of one bin from PE to PE and from pass to
pass, in hypothesis order, so no unit ever compares all powers at once. It
holds:

* the best power and its j, replaced only by a strictly larger power,
* the largest power at least three back, among j >= 2,
* the runner-up so far: the largest power more than two before the best, or
  more than two after it, among j >= 2,
* the last two powers,
* the first two powers of the bin (j = 0 and 1),
* the count of powers seen.

When a power arrives, the power two back folds into the "three back" value,
and also into the runner-up if it lies more than two after the best. A new
best takes the "three back" value as its runner-up, because everything in it
lies more than two before. At the end of the bin the first two and the last
two powers, which never folded, join the runner-up if they lie more than 2
from the best, by the cyclic distance in a cyclic job. They are compared in
the order j = 0, j = 1, the folded value, j = H - 2, j = H - 1, so ties keep
the lowest j. This gives exactly the definition above.

Physically the token is held once per group of 8 PEs. It reads each PE's power
68 cycles after that PE took its last sample of the pass, so it meets PE k
three cycles after PE k - 1, and after PE ``Hq - 1`` it moves one group per
cycle to the tail. The tail either hands it back to the head for the next pass
of the bin or closes the bin. Only one token is in the chain at a time.

Result register file
--------------------

The tail writes each closed bin into the result register file, 64 entries of
``bk_pkg::bk_acq_bin_t`` indexed by bin number, and sends it to bk_acqq in the
same cycle:

================  ==========================================
Field             Value
================  ==========================================
``bin``           b
``best_hyp``      absolute hypothesis of the best
``best_power``    best power
``second_hyp``    absolute hypothesis of the runner-up
``second_power``  runner-up power
================  ==========================================

An entry holds what the last job that covered its bin wrote. Entries that no
job has written since reset read all zeros. A read of the entry being written
in the same cycle returns the old or the new entry.

The job queue
-------------

Software jobs
~~~~~~~~~~~~~

bk_acqq holds up to 8 software jobs in a FIFO. A push is taken while the FIFO
holds fewer than 8 jobs (``job_ready``), and a job leaving in the same cycle
does not make room. The host refuses a push into a full queue before it
reaches bk_acqq.

Reacquisition jobs
~~~~~~~~~~~~~~~~~~

bk_acqq keeps one request bit per slot, so requests cannot overflow. A request
from bk_integ is always taken. It carries the generation that bk_integ read for
the slot, and it sets the slot's bit only if that generation equals the slot's
present generation as bk_acqq knows it. Otherwise it is dropped, because a
restart was written after bk_integ read the generation, and that restart
answers the loss (see the integrity specification, Reacquisition). A second
request for a slot whose bit is already set merges with it.

bk_acqq keeps its own copy of every slot's generation, 4 bits a slot, cleared
by reset as bk_corr's are. Each restart notice from bk_corr
(``restart_written_valid``) writes ``restart_written_generation`` into the copy
of ``restart_written_slot``, and each set-back notice writes
``setback_generation`` into the copy of ``setback_slot`` of its lane. A
restart notice and a set-back notice never name the same slot in one cycle.
The present generation in a cycle is the notice's generation when a notice
for the request's slot arrives in that cycle, and the copy otherwise, so it
equals bk_corr's current generation of the slot in that cycle. bk_corr's generation counts every restart taken two cycles or more
before, and a restart notice that arrives after the request clears the bit
again, so every restart taken after bk_integ's read either drops the request
or clears it. For example, with bk_integ's read in cycle 96 of a request taken
in cycle 100, a handoff taken in cycle 97 (notice in 99) or 98 (notice in 100)
drops the request, and one taken in 99 or later clears it with its notice in
101 or later.

A reacquisition job is built from the request, from the slot's configuration
as last committed, and from ``reacq_settings``. bk_acqq keeps its own copy of
the fields it needs of each slot's configuration, written from the ``first``
config of every commit taken by bk_corr. With r the request's ``code_rate``
and f its ``carr_freq``:

====================  ===========================================================================
Field                 Value
====================  ===========================================================================
``stream``            ``2 x antenna + band`` of the slot
``code_src``          the slot's own
``code_index``        the slot's own
``code_length``       the slot's own
``lfsr1_init``        the slot's own
``lfsr2_init``        the slot's own
``code_lane``         the slot's lane
``code_rate``         ``(5 x r) mod 2^32``
``period_samples``    ``min(65535, ceil(code_length x 2^32 / code_rate))``, 65,535 when
                      ``code_rate`` is 0 and 1 when ``code_length`` is 0
``hyp_start``         0
``hyp_count``         ``ceil(period_samples / 2)``, so the job is cyclic
``bin_count``         from ``reacq_settings``, with the effective values of software jobs
``bin_step``          from ``reacq_settings``
``coherent``          from ``reacq_settings``, with the effective values of software jobs
``noncoherent``       from ``reacq_settings``, with the effective values of software jobs
``shift``             from ``reacq_settings``
``capture_freq``      f, so the capture is wiped at the slot's own carrier and the bins sit
                      around zero in the replay
``threshold``         from ``reacq_settings``
``ratio``             from ``reacq_settings``
``center_freq``       ``(f - floor((B - 1) / 2) x bin_step) mod 2^32``, with B the effective
                      bin count, so the bins are centred on f
``reuse``             0
``target_valid``      1
``target_slot``       the slot
``reacq``             1
====================  ===========================================================================

The job's ``code_rate`` equals the slot's rate in chips per decimated sample
only while ``5 x r`` fits in 32 bits, which holds for r up to 0x33333333
(0.2 chip per sample). Above that it wraps. For example, r = 0x80000000 (a
10.23 Mcps code at 20.46 Msps) gives a job rate of 0.5 chip per decimated
sample and a handoff rate of 0.1 chip per sample. A code that fast cannot be
held by the 4.092 Msps capture, nor by a job rate below one chip per decimated
sample, so reacquisition covers slot code rates up to 0x33333333. A LOST
master or single with a faster code is not recovered by hardware. Its
reacquisition jobs cannot find the signal, and software must restart the
slot.

Choosing the next job
~~~~~~~~~~~~~~~~~~~~~

When no job runs, bk_acqq starts the next one. A reacquisition request is
pending when its bit is set and the slot's bit in ``lost_map`` is set. When
only one kind waits, that kind goes. When both wait, the kind that did not
run last goes, and after reset that is a reacquisition job. A running job is
never aborted. Among pending requests, the first slot after the slot of the
last reacquisition job, in slot order and wrapping, goes (after reset the
search begins at slot 0). Its bit is cleared when the job starts. A set bit
whose slot is not in ``lost_map`` stays set but is not pending. The choice
sees a request from the third cycle after the request is taken, because the
slot search works on registered bits.

Jobs are numbered from 0 after reset in the order they start, software and
reacquisition alike, in 16 bits that wrap.

Capture reuse
~~~~~~~~~~~~~

bk_acqq records, for the last capture, its stream, its length ``LCAP``, its
``S0``, its ``capture_freq`` and whether a reacquisition job made it. The capture is valid from its
``capture_done`` until the next capture starts. A software job with ``reuse``
set runs on the last capture if it is valid, was made by a software job, is of
the same stream and is at least as long as the job's ``LCAP``. Otherwise the
job captures, and if it had asked for reuse its record has ``RECAPTURED`` set.
A reuse job takes the stored samples as they are, so its own ``shift`` and
``capture_freq`` are not used, and its replay words are taken against the
recorded ``capture_freq``. Reacquisition jobs always capture.

Winner and tests
~~~~~~~~~~~~~~~~

bk_acqq keeps the winner over the bins in bin order: a bin replaces it only
with a strictly larger best power, so the lower bin wins a tie. The runner-up
of the job is the runner-up of the winner's bin. With W and R their powers,
the job passes when::

    W >= threshold  and  W x 256 >= ratio x R

computed exactly by multiplication (the right side is 48 bits wide).

Handoff
~~~~~~~

A passing job with a valid target hands off unless it was cancelled. bk_acqq
writes a restart to bk_corr with the target slot, the winner's carrier
frequency ``f_w = (center_freq + w x bin_step) mod 2^32`` (w the winning
bin), the code rate ``floor((code_rate + 2) / 5)`` (for a reacquisition job
of a slot code rate up to 0x33333333 this gives back the slot's own rate) and
the apply index::

    A = S0 + 10h + floor((k x Pq + 2048) / 4096)
    k = the smallest k >= 0 with A - (F + 1024) >= 0

where h is the winner's absolute hypothesis, F the job's finish index (the
sample index in the cycle the last bin result reaches bk_acqq) and the
difference is taken as a signed 48-bit number. Pq is the code period in input
samples with 12 fraction bits, so A is ``S0 + 10h`` plus k periods rounded to
the nearest sample, halves up. For a software job Pq is
``5 x period_samples x 4096``. For a reacquisition job it is ``5 x ceil(code_length
x 2^44 / code_rate)``, taken from the same division as ``period_samples`` run
12 steps further. It falls back to the whole period when ``period_samples`` is
clamped (a ``code_rate`` of 0, a period above 65,535 samples or a
``code_length`` of 0).

We need the fraction because the whole period is rounded up. A 32-chip code at a
job ``code_rate`` of 1,073,741,705, just below 2^30, has a true period of
640.00007 input samples, but ``period_samples`` is 129, and stepping by 645
samples puts a restart 19 periods out 95 samples late. With 12 fraction bits Pq
is at most 5/4096 of a sample long per period, and rounding adds half a sample.
For a 1,023-chip product code (Pq about 20,460 samples) a reacquisition job of
64 bins over a full capture (``C x K`` = 15, 256 passes) finishes about 44
periods after ``S0`` (16 for the capture and 28 for the passes), so its restart lands within 0.6 sample of the epoch. The
error reaches a chip (20 input samples) only after about 16,000 periods.

With D the distance from ``S0 + 10h`` to ``F + 1024``, A equals ``S0 + 10h``
when D is not positive. Otherwise A equals::

    F + 1024 + floor((Pq - 1 - R) / 4096)
    R = (4096 x D - 2049) mod Pq

so only a remainder is needed, and no divider or multiplier. bk_acqq finds R
with a shift-and-subtract loop, one dividend bit per two cycles (the low half
of the trial subtraction is registered in the first, and the second forms the
high half and selects), and divides the code rate by 5 alongside.
The 59 dividend bits take 118 cycles, and the handoff words are ready 127
cycles after the handoff starts. The restart is offered about 136 cycles after (one of them the decision cycle)
the cycle of F, which is under 5 samples at 28 cycles a sample, well inside the
1,024-sample lead. The restart's generation field is 0, because bk_corr
supplies it.

bk_acqq sees what bk_corr has written through two notices, both straight from
bk_corr's registers. A commit notice (``commit_taken`` with ``commit``)
arrives in the cycle the commit is written, one cycle after it left bk_corr's
port buffer. A restart notice (``restart_written_valid`` with its slot, pair
flag and generation) arrives in the cycle after a restart is written, for a commit with
``start`` and for a handoff alike. A handoff is cancelled by any notice that
touches the target slot after the job was queued and up to the cycle in which
bk_acqq decides whether the handoff stands. For a software job, queued means
the cycle its push was taken. For a reacquisition job it is the cycle the
request was taken, and a later merged request queues it again. A commit with
``pair`` set touches ``slot`` and ``slot + 1``, and a restart notice with
``restart_written_pair`` set touches both too. A notice in the same cycle as
the push or request does not cancel. A cancelled job still runs and reports.
A restart notice for a slot also clears the slot's request bit (the slot was
restarted, so it is no longer waiting for reacquisition).

A third notice, the set-back (``setback_valid``, one per lane of bk_corr),
says that bk_corr dropped a bad restart entry of a running slot and set its
generation back to the one its dumps carry (tracking specification, Parity).
It moves bk_acqq's copy of the generation and does nothing else. It cancels no
handoff and clears no request, because nothing was written to the slot. A
software job pushed while the dropped restart was pending therefore still
hands off.

The decision takes one cycle D, the cycle after the handoff words are ready.
In D bk_acqq raises ``restart_hold`` and looks at its cancel bit and at the
notices of D, all of them registers, and either offers the restart from
D + 1 or goes on to the cancel event. ``restart_hold`` stays high until the
restart is taken. bk_corr writes no commit after a cycle in which it is high,
nor while the restart waits in bk_corr's port buffer. A commit written in D or
earlier is therefore seen by the decision, and a later one is written only
after the restart, so its notice comes after the handoff is done and touches
nothing. The interface specification, Where
requests meet, gives the outcome for a commit offered in each cycle from D - 4
to D + 4. A handoff restart notice of the job itself arrives after the job
has handed off and does not touch it. bk_corr can keep the restart in its port
buffer after taking it, for its slot's visit or until its 32-sample block ends,
so bk_acqq starts no further job from the restart's take until its notice has
arrived. A pending request that the restart answers is then cleared before a
job can take it.

A failed reacquisition job, or one whose handoff was cancelled, leaves the
request bit clear. bk_integ asks again after ``REACQ_DELAY`` samples while the
slot stays LOST.

Events, record and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the end of a job bk_acqq offers, one after the other on its event port:

1. ``HANDOFF`` (slot = target, detail [15:0] = job number), after the restart
   is taken, for a job that handed off, or ``HANDOFF_CANCEL`` (the same
   fields) for a job that passed with a valid target but was cancelled,
2. ``ACQ_DONE`` (slot = target or 0, detail [15:0] = job number, [16] =
   PASSED), for every job.

Both events carry the job's finish index F as their sample index. Then it
offers the 64-byte result record on ``record_valid`` and pulses ``acq_done``
in the same cycle, and it starts no new job until the record is taken:

=====  ========  ===========================================================================
Word   Bits      Field
=====  ========  ===========================================================================
0      [47:0]    ``S0`` of the capture used
\      [49:48]   stream
\      [50]      REUSED, the job ran on an earlier capture
\      [51]      RECAPTURED, reuse was asked for but the job captured
\      [52]      REACQ
\      [53]      PASSED
\      [54]      HANDOFF, a restart was written
\      [55]      CANCELLED, the target had a cancelling commit or restart (set whether the
                 job passed or not)
\      [62:56]   target slot
\      [63]      target valid
1      [47:0]    finish index F
\      [54:48]   effective bin count B
2      [15:0]    winner hypothesis (absolute)
\      [22:16]   winner bin
\      [63:32]   winner power W
3      [15:0]    runner-up hypothesis
\      [63:32]   runner-up power R
4      [31:0]    ``f_w``
\      [63:32]   ``code_rate`` of the job (chips per decimated sample x 2^32)
5      [47:0]    apply index A, 0 without a handoff
6      [15:0]    job number
7                0
=====  ========  ===========================================================================

Unlisted bits are 0. ``job_count`` counts finished jobs (one per record),
``handoff_count`` restarts taken, and ``cancel_count`` the ``HANDOFF_CANCEL``
events. All three are 32 bits, wrap and clear only on reset.

Cycle budget
------------

A pass of ``Hq`` hypotheses replays ``N + 2(Hq - 1)`` samples, one per cycle.
Count from the cycle of its last ``replay_valid`` at the bk_acq port. The last
active PE takes its last code sample ``Hq + 1`` cycles later, the token reads
that PE 68 cycles after that, leaves its group 3 cycles later and crosses the
remaining groups at one per cycle. A bin then closes in 8 more cycles, so
``bin_valid`` of a bin's last pass comes exactly
``Hq + 79 + NUM_PE / 8 - floor((Hq - 1) / 8)`` cycles after the pass's last
``replay_valid``. A pass in the middle of a bin ends, with its token at the
tail, 8 cycles earlier than that figure. In the product the largest figure is
592 cycles (``Hq`` = 512), inside the 1,024 cycles that the specification
allows.

Consecutive segments start at least ``3 x NUM_PE + NUM_PE / 8 + 24`` cycles
apart (1,624 in the product, 74 at test size), so one token is in the chain at
a time. A pass shorter than that gets idle cycles after it. No pass of the
target search is that short.

The target search is 2,046 hypotheses, 21 bins and 4 ms (``PER`` = 4,092 and
``C x K`` = 4, so N = 16,368). Its 84 passes take 17,390 or 17,386 cycles,
1,460,676 cycles in all. The code copy, the set-up of the job, the close of
the last bin and the tests and handoff add a few hundred cycles, so the job
stays under the 1.5 million cycles that the specification allows. These are
figures computed from the pipeline above. Capture time is not part of the
figure.

Reset
-----

The three units are in the core domain and reset with ``rst_n``. A reset
empties the job FIFO, clears every request bit, the capture record and the
result register file, abandons any job in progress without a record, restart
or event, and clears the counters and the job number. While ``rst_n`` is low
and in the first cycle after it rises, every ready and valid output of the
three units is low.

Ports
-----

All ports are in the ``clk`` domain, sampled on the rising edge. A valid/ready
transfer takes place in a cycle with both high, and a valid, once raised,
holds with its data until the transfer. ``SLOTS`` is
``CFG.lanes x CFG.slots_per_lane`` and ``NUM_PE`` is ``CFG.num_pe``.

bk_snap
~~~~~~~

Parameters ``frame_t`` (``bk_pkg::bk_frame_t``) and ``iq_t`` (``bk_pkg::bk_iq_t``). The
capture does not depend on the build size, so bk_snap takes no ``CFG``.

==========================  ===  ===============  ====================================================
Port                        Dir  Width or type    Meaning
==========================  ===  ===============  ====================================================
``clk``, ``rst_n``          in   1                core clock and reset
``frame_start``             in   1                first cycle of a frame
``frame``                   in   ``frame_t``      samples and flags, stable for the frame
``capture_req_valid``       in   1                capture request, valid/ready
``capture_req_ready``       out  1                high while neither a capture nor a replay runs
                                                  and ``segment_valid`` is low
``capture_req_stream``      in   2                stream
``capture_req_shift``       in   3                decimation shift
``capture_req_length``      in   17               ``LCAP``, 1 to 65,536
``capture_req_freq``        in   32               ``capture_freq``, the capture NCO's word
``capture_done``            out  1                pulse, the last word is written
``capture_index``           out  48               ``S0`` of the last capture, valid from its
                                                  ``capture_done`` until the next request
``segment_valid``           in   1                segment request, valid/ready
``segment_ready``           out  1                high while no capture runs and fewer than two
                                                  segments wait to be read
``segment_start``           in   16               first capture address
``segment_length``          in   32               samples, at least 1
``segment_freq``            in   32               wipe word per decimated sample
``segment_min_cycles``      in   16               least spacing of segment starts
``replay_valid``            out  1                a replay sample, no ready
``replay_first``            out  1                sample 0 of a segment
``replay_start``            out  1                ``replay_valid`` and ``replay_first`` together, to bk_corr
                                                  as its acquisition code restart
``replay_sample``           out  ``bk_iq_t``      wiped sample, signed 4-bit I and Q
``busy``                    out  1                a capture or a segment is in progress
==========================  ===  ===============  ====================================================

``replay_valid`` is high in exactly the cycles that carry samples. Segments
follow in the order they were taken.

bk_acq
~~~~~~

Parameters ``CFG``, ``acq_job_t`` (``bk_pkg::bk_acq_job_t``), ``acq_bin_t``
(``bk_pkg::bk_acq_bin_t``) and ``iq_t`` (``bk_pkg::bk_iq_t``).

==========================  ===  ===============  ====================================================
Port                        Dir  Width or type    Meaning
==========================  ===  ===============  ====================================================
``clk``, ``rst_n``          in   1                core clock and reset
``search_valid``            in   1                search request, valid/ready
``search_ready``            out  1                high while no search runs
``search_job``              in   ``acq_job_t``    the job with effective values
``search_coherent``         in   32               ``LC``
``search_total``            in   32               ``N``
``search_cyclic``           in   1                cyclic job
``segment_*``               out                   to bk_snap, see above (``segment_ready`` in)
``replay_*``                in                    from bk_snap
``acq_copy_start``          out  1                to bk_corr, pulse
``acq_copy_lane``           out  2
``acq_copy_code``           out  4
``acq_copy_busy``           in   1                from bk_corr
``acq_copy_error``          in   1                from bk_corr, not used
``acq_code_src``            out  1                static during a search
``acq_code_index``          out  4
``acq_code_length``         out  14
``acq_lfsr1_init``          out  14
``acq_lfsr2_init``          out  14
``acq_code_advance``        out  1                to bk_corr, pulse
``acq_code_chip``           in   1                from bk_corr, one cycle after restart or advance
``bin_valid``               out  1                a bin is closed, pulse, no ready
``bin_last``                out  1                it is the job's last bin
``bin_result``              out  ``acq_bin_t``    its entry
``result_req_valid``        in   1                host read of the result file, pulse
``result_req_bin``          in   6                entry to read
``result_rsp_valid``        out  1                two cycles after the request
``result_rsp``              out  ``acq_bin_t``    the entry
``busy``                    out  1                a search runs
==========================  ===  ===============  ====================================================

``search_job`` carries the effective ``bin_count``, ``hyp_count``,
``period_samples``, ``coherent`` and ``noncoherent``. Its ``capture_freq`` is
``F_cap``, the word of the capture that the search runs on, so bk_acq forms
every replay word from ``search_job`` alone. For a reuse job bk_acqq puts the
recorded word in place of the job's own.

bk_acqq
~~~~~~~

Parameters ``CFG``, ``acq_job_t``, ``acq_bin_t``, ``commit_t``
(``bk_pkg::bk_commit_t``), ``restart_t`` (``bk_pkg::bk_restart_t``),
``reacq_t`` (``bk_pkg::bk_reacq_t``), ``event_t`` (``bk_pkg::bk_event_t``)
and ``record_t`` (``bk_pkg::bk_record_t``).

================================  ===  ===============  ====================================================
Port                              Dir  Width or type    Meaning
================================  ===  ===============  ====================================================
``clk``, ``rst_n``                in   1                core clock and reset
``sample_index``                  in   48               current sample index
``job_valid``                     in   1                software push, valid/ready
``job_ready``                     out  1                the FIFO holds fewer than 8 jobs
``job``                           in   ``acq_job_t``    the pushed job
``job_queue_level``               out  4                jobs in the FIFO, 0 to 8
``job_queue_full``                out  1                level is 8
``acq_busy``                      out  1                a job runs, from its start to its record
``capture_valid``                 out  1                ``ACQ_STATUS.CAPTURE_VALID``
``capture_reacq``                 out  1                the last capture was made by reacquisition
``capture_stream``                out  2                its stream
``reacq_valid``                   in   1                request from bk_integ, valid/ready
``reacq_ready``                   out  1                high except in and just after reset
``reacq``                         in   ``reacq_t``      slot, index, carrier and code words, generation
``lost_map``                      in   ``SLOTS``        LOST masters and singles
``reacq_settings``                in   ``acq_job_t``    bins, step, integration, shift, threshold, ratio
                                                        of reacquisition jobs
``commit_taken``                  in   1                bk_corr ``commit_written_valid``, a commit written
                                                        this cycle
``commit``                        in   ``commit_t``     bk_corr ``commit_written``, that commit
``restart_written_valid``         in   1                from bk_corr, a restart was written last cycle
``restart_written_slot``          in   7                its slot
``restart_written_pair``          in   1                it came from a pair commit
``restart_written_generation``    in   4                the slot's generation after it
``setback_valid``                 in   ``LANES``        from bk_corr, a lane set a generation back last
                                                        cycle
``setback_slot``                  in   ``LANES`` x 7    its slot
``setback_generation``            in   ``LANES`` x 4    the generation it was set back to
``restart_valid``                 out  1                handoff, valid/ready
``restart_ready``                 in   1
``restart``                       out  ``restart_t``    slot, apply index, carrier and code words
``restart_hold``                  out  1                to bk_corr, from the handoff decision until the
                                                        restart is taken
``event_valid``                   out  1                event, valid/ready
``event_ready``                   in   1
``event_out``                     out  ``event_t``
``record_valid``                  out  1                result record, valid/ready
``record_ready``                  in   1
``record``                        out  ``record_t``
``acq_done``                      out  1                pulse with each new record
``job_count``                     out  32
``handoff_count``                 out  32
``cancel_count``                  out  32
``capture_req_*``                 out                   to bk_snap (``capture_req_ready`` in)
``capture_done``                  in   1                from bk_snap
``capture_index``                 in   48               from bk_snap
``search_*``                      out                   to bk_acq (``search_ready`` in)
``bin_valid``                     in   1                from bk_acq
``bin_last``                      in   1
``bin_result``                    in   ``acq_bin_t``
================================  ===  ===============  ====================================================

Where requests meet
-------------------

=========================================================  ==============================================
Meeting                                                    Outcome
=========================================================  ==============================================
Push while the FIFO holds 8, a job leaving in that cycle   not taken (``job_ready`` low)
Reacquisition and software jobs both waiting               they start alternately, reacquisition first
                                                           after reset
Request for a slot whose bit is set                        merged, and the job counts as queued again
Request and a commit notice of its slot in one cycle       the request stands and is not cancelled
Request carrying a generation other than the slot's        the request is dropped
Commit or restart to a target after its job was queued     the handoff is cancelled and reported, if the
                                                           notice arrives by the decision cycle
Restart notice of a slot with its request bit set          the bit is cleared
Request and a restart notice of its slot in one cycle      the request is compared with the notice's
                                                           generation, so it is dropped
Reacquisition capture while reuse jobs wait                they capture again and say so
Reuse job longer than the last capture                     it captures again and says so
Two bins with the same best power                          the lower bin wins
Host read of a result entry while it is written            old or new entry
Push and request taken in one cycle with no job running    the software job starts, because the choice sees a
                                                           push in the next cycle and a request from the third
Second request for a slot before its job starts            its carrier and code words replace the first ones
Commit offered from the decision until the restart is      taken after the restart, no effect on the handoff
taken
=========================================================  ==============================================

.. end of acquisition specification

Loop processor (bk_loop)
========================

bk_loop closes the carrier, code and relative loops of every slot. It is the
first stage of the dump chain. Each job is one dump of a single or of a master
and slave pair. For a job we normalize the accumulators, run them through one
pipelined CORDIC to get angles and magnitudes, form the discriminators, and run
the loop filters of the slot with one of eight software-loaded coefficient
sets. The result is a set of new NCO words for the update writer and the
discriminators and magnitudes for the lock detector and the integrity manager.

All arithmetic below is exact integer arithmetic on the stated widths, so a
model written from this page matches the RTL bit for bit. ``>>`` is an
arithmetic shift (floor division by a power of two), ``floor`` rounds toward
minus infinity and ``clamp(v, lo, hi)`` limits ``v`` to the closed range.

Sign conventions
----------------

We assume that the correlator wipes with the conjugate of its replica, so the
angle of a prompt is the phase of the signal minus the phase of the replica. A
positive carrier error therefore asks for a higher carrier frequency word. For
the code loop, early is the replica advanced by half the early-late spacing, so
an early correlation stronger than the late one means the replica is behind
and asks for a higher code rate. With these conventions every gain in the
worked example below is positive. The slave's replica phase is the master's
plus the relative phase, so a positive relative error asks for a positive
relative step or frequency.

Ports
-----

The module takes ``parameter bk_pkg::bk_cfg_t CFG`` and the type parameters
``dump_t`` (default ``bk_pkg::bk_dump_t``) and ``loop_out_t`` (default
``bk_pkg::bk_loop_out_t``). The number of slots is ``CFG.lanes *
CFG.slots_per_lane``.

.. list-table::
   :header-rows: 1
   :widths: 18 6 22 54

   * - Name
     - Dir
     - Width or type
     - Meaning
   * - clk
     - in
     - 1
     - core clock
   * - rst_n
     - in
     - 1
     - core reset, active low, asynchronous
   * - job_valid
     - in
     - 1
     - a job is offered
   * - job_ready
     - out
     - 1
     - the job is taken in this cycle if job_valid is high
   * - job_dump
     - in
     - dump_t
     - the dump of the job (single or pair)
   * - job_mode
     - in
     - bk_loop_mode_e
     - mode of the carrier and code loops
   * - job_rel_mode
     - in
     - bk_loop_mode_e
     - mode of the relative loop, used for pairs only
   * - job_pull_in_set
     - in
     - 3
     - the slot's pull-in coefficient set
   * - job_track_set
     - in
     - 3
     - the slot's tracking coefficient set
   * - coef_sets
     - in
     - logic [7:0][15:0][31:0]
     - the eight coefficient sets, set-major (``coef_sets[set][word]``)
   * - out_valid
     - out
     - 1
     - a result is presented
   * - out_ready
     - in
     - 1
     - the result is taken in this cycle if out_valid is high
   * - out
     - out
     - loop_out_t
     - the result of the oldest job not yet taken
   * - wb_valid
     - in
     - 1
     - integrity verdict for a job whose result was taken
   * - wb_slot
     - in
     - 7
     - the slot of that job (``out.slot``)
   * - wb_accept
     - in
     - 1
     - high to commit the job's new loop state, low to discard it

Job and result use valid and ready. job_ready does not depend on job_valid and
out_valid does not depend on out_ready. Once out_valid is high it stays high,
with ``out`` unchanged, until the result is taken. The write-back port has no
ready and is always taken.

A pair job is one whose ``job_dump.role`` is ``ROLE_MASTER`` or
``ROLE_SLAVE``. It carries the master's early, prompt and late accumulators and
the slave's prompt in ``slave_i`` and ``slave_q``. A single job has role
``ROLE_SINGLE``. Role ``ROLE_OFF`` must not be offered. From the dump we read
the fields ``slot``, ``role``, ``generation``, ``index``, the eight
accumulators ``early_i`` to ``slave_q``, ``carr_freq``, ``code_rate`` and
``rel_freq``. The three NCO words are those in effect in the slot at its dump.

Timing
------

A free-running 4-bit phase counter is cleared by reset and counts every cycle,
so it is 0 in the first cycle after reset is released and in every 16th cycle
after that. job_ready is high only in a cycle where the phase is 0, the unit
has been out of reset for at least one cycle and fewer than four jobs are
held. A job counts as held from the cycle after it is accepted up to and
including the cycle in which its result is taken, so the place it frees is
free from the next cycle. With four jobs held, job_ready therefore stays low
in a phase-0 cycle in which the oldest result is taken.
Counting the first cycle after reset is released as cycle 0, job_ready is low
in cycles 0 to 15 and can first be high in cycle 16. So a job is accepted at
most once every 16 cycles, and exactly once every 16 cycles while jobs are
offered and out_ready stays high. Jobs are never reordered.

The result of a job accepted in cycle ``c`` is presented from cycle ``c + 60``
on. Every job takes exactly this long, and nothing inside the unit stalls. The
only back-pressure is the limit of four held jobs, so a result that waits for
out_ready eventually holds job_ready low.

The write-back of a job must arrive in or after the cycle its result is taken,
and before the next job of the same slot is offered. There is exactly one
write-back per job. Two jobs of one slot are at least 512 samples apart, which
covers this with a wide margin. A write-back and an accepted job of the same
slot must not fall in one cycle.

While rst_n is low, job_ready and out_valid are low and write-backs are
ignored. Reset empties the unit and marks the loop state of every slot as
unknown, so the first job of each slot after reset starts its filters from the
NCO words in its dump (see `Loop state`_). The contents of the state RAM are
not reset and not needed.

Modes
-----

The integrity manager picks two modes per job. ``job_mode`` governs the carrier
and code loops of the single or master. ``job_rel_mode`` governs the relative
loop of a pair and is ignored for a single.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Mode
     - job_mode (carrier and code)
     - job_rel_mode (relative)
   * - LOOP_PULL_IN
     - filters run with the pull-in set
     - filter runs with the pull-in set's relative words
   * - LOOP_TRACK
     - filters run with the tracking set
     - filter runs with the tracking set's relative words
   * - LOOP_COAST
     - filters frozen, NCO words held
     - filter frozen, relative frequency held, no step
   * - LOOP_SEED
     - same as LOOP_TRACK
     - relative phase stepped by the relative discriminator, filter reset

The carrier and code filters compute the same formulas in pull-in and track,
and only the coefficient set differs. A pull-in set normally has both PLL and
FLL gains, and a tracking set has zero FLL gains, which gives the FLL-assisted
PLL during pull-in and the pure PLL in track. Discriminators and magnitudes are
computed and reported in every mode.

Normalization
-------------

The CORDIC takes 16-bit inputs, so each vector is scaled by a power of two
before it enters. The early and late vectors share one shift, so their
magnitudes stay comparable for the DLL. The prompt and the slave prompt each
get their own shift, which keeps every angle at full precision even when one
vector of the job is much weaker than the others.

For a group of accumulators (``early_i, early_q, late_i, late_q`` or
``prompt_i, prompt_q`` or ``slave_i, slave_q``) we take for each value ``v``
its one's-complement magnitude ``a(v) = v`` for ``v >= 0`` and ``-v - 1``
otherwise, let ``b`` be the number of significant bits of the largest ``a``
(0 when all are zero, 31 at most), and set the shift ``n = 15 - b``, which lies
in -16 to 15. Each value of the group becomes

``v' = v * 2**n`` if ``n >= 0``, and ``v' = v >> -n`` (floor) otherwise.

Every ``v'`` then fits in a signed 16-bit word, and unless the whole group is
zero the larger component of each vector in a group of its own has ``|v'| >=
2**14``. For example the prompt (3000, 4000) has ``b = 12`` and ``n = 3``, and
enters the CORDIC as (24000, 32000).

CORDIC
------

One CORDIC pipeline with 16 iterations serves every vector of a job. It works
on signed 20-bit ``x`` and ``y`` and a 20-bit angle ``z`` in units of
``2**-20`` cycle, which wraps. The shift of an iteration is rounded half up:

``sh(v, 0) = v`` and ``sh(v, i) = (v + 2**(i-1)) >> i`` for ``i >= 1``.

**Circular vectoring** takes a normalized vector ``(v_i, v_q)``. It starts with
``x = 4 * v_i`` and ``y = 4 * v_q``, two guard bits. If ``x < 0`` the vector is
turned by half a cycle first: ``x = -x``, ``y = -y`` and ``z = -2**19``,
otherwise ``z = 0``. Then for ``i = 0 .. 15``, with ``s = +1`` if ``y >= 0``
and ``-1`` otherwise, all from the values before the iteration::

    x' = x + s * sh(y, i)
    y' = y - s * sh(x, i)
    z' = z + s * A[i]           (modulo 2**20, signed)

The angle table is ``A[i] = round(2**20 * atan(2**-i) / (2 * pi))`` with ties
away from zero, which gives

=== ====== === ====== === ===== === ===
i   A[i]   i   A[i]   i   A[i]  i   A[i]
=== ====== === ====== === ===== === ===
0   131072 4   10417  8   652   12  41
1   77376  5   5213   9   326   13  20
2   40884  6   2607   10  163   14  10
3   20753  7   1304   11  81    15  5
=== ====== === ====== === ===== === ===

The results are the angle ``theta = (z + 8) >> 4`` taken modulo ``2**16`` as a
signed 16-bit value in units of ``2**-16`` cycle, the four-quadrant angle of the
input in -1/2 to 1/2 cycle, and the magnitude ``M = (x + 2) >> 2``, an
unsigned 18-bit value in the units of the normalized input. ``M`` keeps the
CORDIC gain ``K = prod(sqrt(1 + 2**(-2i)), i = 0 .. 15) = 1.6467602``, which is
not compensated anywhere in the unit. No value overflows 20 bits. The table
rounding adds at most 8 units of ``2**-20`` cycle over the 16 iterations and the
last iteration leaves at most ``A[15]`` = 5 units, so together with the rounded
shifts the angle error is designed to stay at a few units of ``2**-16`` cycle,
against the 16 units (1/4096 cycle) that the specification allows. The
CORDIC accuracy sweep of the bk_loop bench is the check of this bound.
For the prompt (24000, 32000) the CORDIC gives ``theta = 9672`` and ``M =
65871``. A zero vector runs through the same steps and gives ``theta = 18183``
and ``M = 0``.

**Linear vectoring** computes the DLL ratio. It starts with the unsigned
magnitude sum as ``x`` and the difference as ``y`` (both fit in 20 bits) and
``z = 0`` in units of ``2**-18``, and for ``i = 0 .. 15``, with ``s`` as above::

    x' = x
    y' = y - s * sh(x, i)
    z' = z + s * 2**(18 - i)

The ratio is ``(z + 8) >> 4`` in units of ``2**-14``. There is no pre-rotation
in linear mode because ``x`` is never negative.

Discriminators
--------------

Per job the CORDIC runs the prompt, the slave prompt (pairs only), the early
and the late vector in circular mode, and then the DLL ratio in linear mode.
Let ``theta_p`` and ``M_p`` be the prompt's results and ``n_p`` its shift,
``theta_s``, ``M_s`` and ``n_s`` those of the slave prompt, and ``M_e`` and
``M_l`` the early and late magnitudes. ``fold(a)`` takes the low 15 bits of a
16-bit angle ``a`` as a signed 15-bit value, which maps an angle into -1/4 to
1/4 cycle modulo half a cycle. All discriminators are signed 16-bit.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Discriminator
     - Rule
     - Unit and range
   * - carr_disc ``e_p`` (Costas)
     - ``fold(theta_p)``
     - ``2**-16`` cycle, -1/4 to 1/4
   * - freq_disc ``e_f`` (FLL)
     - ``fold(theta_p - theta_prev)`` when the previous prompt angle is usable,
       otherwise 0
     - ``2**-16`` cycle per dump, -1/4 to 1/4
   * - code_disc ``e_c`` (DLL)
     - linear CORDIC of ``x = M_e + M_l``, ``y = M_e - M_l``, or 0 when ``x =
       0``
     - ``2**-14``, about -1 to 1
   * - rel_disc ``e_r`` (pair)
     - ``(theta_s - theta_p)`` modulo ``2**16`` as a signed value, and 0 for
       a single
     - ``2**-16`` cycle, -1/2 to 1/2

The Costas error is ``atan(Q/I)`` of the prompt. ``theta_prev`` is the prompt
angle stored in the slot's loop state by its previous job. The angle
difference folded into a quarter cycle equals ``atan2(cross * sign(dot),
|dot|)`` of the current and previous prompts, so a data bit or secondary-code
flip between the two prompts changes nothing, and the range is plus or minus
``1/(4T)``. Likewise ``theta_s - theta_p`` is the angle of the slave prompt
times the conjugate of the master prompt, so data bits, clock and platform
motion cancel. Because we form both as angle differences, no multiplier is
needed for them, and the error of each is at most the sum of two CORDIC errors.

For the example early (2600, -300) and late (1400, -200), the common shift is
``n = 3``, the magnitudes are ``M_e = 34480`` and ``M_l = 18631``, and the
linear CORDIC gives ``e_c = 4890`` (the exact ratio is 4889.2 in the same
units).

The reported magnitudes are brought back to accumulator units. For a vector
with shift ``n`` and CORDIC magnitude ``M`` the magnitude is ``M >> n`` for
``n >= 0`` and ``min(M * 2**-n, 2**32 - 1)`` otherwise. So ``prompt_mag`` and
``slave_mag`` are the magnitudes of the prompts times ``K``, truncated. The
prompt (3000, 4000) reports 8233. ``slave_mag`` is 0 for a single.

Coefficient sets
----------------

Software loads eight sets of 16 words. A word that holds a gain has the format

=========== ===== =====================================================
Bits        Field Meaning
=========== ===== =====================================================
[15:0]      m     signed mantissa
[22:16]     S     signed exponent, -8 to 63
[31:23]           ignored, written as zero
=========== ===== =====================================================

and stands for the gain ``m * 2**-(16 + S)`` in output LSBs per input LSB, so
gains from ``2**-79`` up to just under 128 can be loaded. The codes -64 to -9
of ``S`` are reserved and act as -8. A word with bit 22 clear has ``S`` from 0
to 63. A term is the product of a gain and an input ``x`` (a discriminator or
a frequency change), expressed in fine units of ``2**-32`` of the output word's
LSB. With ``p = m * x``::

    term(word, x) = p * 2**(16 - S)                         for S <= 16
    term(word, x) = (p + 2**(S - 17)) >> (S - 16)           for S >  16

The second line rounds half up. The first line shifts left by up to 24 bits, so
a term of a 16-bit discriminator is at most ``2**54`` in magnitude and the
aiding term of the 32-bit ``dF`` at most ``2**70`` (both reached with ``m`` and
``x`` at their most negative). Words 10 to 15 are reserved, are
never read and should be written as zero.

A loop whose proportional gain exceeds 1/2 needs a negative ``S``. At a dump
period of 31 us, for example, a PLL that pulls a 45 degree phase error in a few
tens of dumps has ``b3 * w0`` of a few kHz per cycle, several output LSBs per
``2**-16`` cycle (see `Pull-in`_).

.. list-table::
   :header-rows: 1
   :widths: 8 14 18 60

   * - Word
     - Name
     - Input
     - Use and unit of the gain
   * - 0
     - PLL_K1
     - ``e_p``
     - carrier proportional, carrier LSB per ``2**-16`` cycle
   * - 1
     - PLL_K2
     - ``e_p``
     - carrier frequency integrator, carrier LSB per ``2**-16`` cycle per dump
   * - 2
     - PLL_K3
     - ``e_p``
     - carrier rate integrator, carrier LSB per dump per ``2**-16`` cycle per dump
   * - 3
     - FLL_K1
     - ``e_f``
     - carrier frequency integrator, carrier LSB per ``2**-16`` cycle per dump
   * - 4
     - FLL_K2
     - ``e_f``
     - carrier rate integrator, carrier LSB per dump per ``2**-16`` cycle per dump
   * - 5
     - DLL_K1
     - ``e_c``
     - code proportional, code LSB per ``2**-14`` of the ratio
   * - 6
     - DLL_K2
     - ``e_c``
     - code integrator, code LSB per ``2**-14`` of the ratio per dump
   * - 7
     - AID
     - ``dF``
     - carrier aiding, code LSB per carrier LSB (chips per carrier cycle)
   * - 8
     - REL_K1
     - ``e_r``
     - relative proportional, relative LSB per ``2**-16`` cycle
   * - 9
     - REL_K2
     - ``e_r``
     - relative frequency integrator, relative LSB per ``2**-16`` cycle per dump

The carrier and relative words are in cycles per sample times ``2**32`` and the
code rate in chips per sample times ``2**32``, so one LSB is ``f_s / 2**32``
(4.7637 mHz, or 4.7637e-3 chips/s, at 20.46 Msps). All gains already include
the integration time ``T``, which is why a set belongs to one integration time.
A set that is written while jobs that use it are in flight can give those jobs
a mix of old and new words.

Loop filters
------------

Each filter keeps its integrators in fine units. The old state values are
``acc``, ``vel``, ``code`` and ``rel`` (see `Loop state`_). ``dump`` is the
job's dump. Every sum below is formed exactly and then clamped. The carrier
loop is an FLL-assisted third-order PLL::

    acc'  = clamp(acc + term(PLL_K3, e_p) + term(FLL_K2, e_f), -2**47, 2**47 - 1)
    vel'  = clamp(vel + term(PLL_K2, e_p) + term(FLL_K1, e_f) + acc', -2**63, 2**63 - 1)
    F     = clamp(floor((vel' + term(PLL_K1, e_p) + 2**31) / 2**32), -2**31, 2**31 - 1)

The code loop is a carrier-aided second-order DLL. It follows the change of
the carrier word that this job makes, with ``R_MAX = 0xC0000000`` (a rate of
0.75 chip per sample)::

    dF    = clamp(F - dump.carr_freq, -2**31, 2**31 - 1)
    code' = clamp(code + term(DLL_K2, e_c) + term(AID, dF), 0, R_MAX * 2**32)
    R     = clamp(floor((code' + term(DLL_K1, e_c) + 2**31) / 2**32), 0, R_MAX)

The relative loop of a pair is a second-order loop::

    rel'  = clamp(rel + term(REL_K2, e_r), -2**63, 2**63 - 1)
    Frel  = clamp(floor((rel' + term(REL_K1, e_r) + 2**31) / 2**32), -2**31, 2**31 - 1)

The word set (pull-in or tracking) comes from the mode as given in `Modes`_.
The new state and the outputs then depend on the modes as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Case
     - New state
     - Outputs
   * - job_mode PULL_IN, TRACK or SEED
     - ``acc'``, ``vel'``, ``code'``
     - ``carr_freq = F``, ``code_rate = R``
   * - job_mode COAST
     - ``acc``, ``vel``, ``code`` unchanged
     - ``carr_freq = dump.carr_freq``, ``code_rate = dump.code_rate``
   * - pair, job_rel_mode PULL_IN or TRACK
     - ``rel'``
     - ``rel_freq = Frel``, ``rel_phase_step = 0``
   * - pair, job_rel_mode COAST
     - ``rel`` unchanged
     - ``rel_freq = dump.rel_freq``, ``rel_phase_step = 0``
   * - pair, job_rel_mode SEED
     - ``dump.rel_freq * 2**32``
     - ``rel_freq = dump.rel_freq``, ``rel_phase_step = e_r * 2**16``
   * - single
     - ``rel`` unchanged
     - ``rel_freq = dump.rel_freq``, ``rel_phase_step = 0``

In every case the new state also stores ``theta_p`` as the previous prompt
angle and ``dump.generation`` as its generation. The seed step is the relative
discriminator in ``2**-32`` cycle units, so it removes the measured relative
phase error in one step, and the relative integrator restarts from the word
that the slave's NCO is running.

Loop state
----------

Each slot has one loop state word in a 1R1W RAM (``bk_ram_1r1w``, instance
``u_state_ram``) of ``2 * CFG.lanes * CFG.slots_per_lane`` entries of 261
bits. Slot ``s`` owns entries ``2s`` and ``2s + 1``, one committed copy and one
spare. A job reads the committed copy when it is accepted and writes its new
state into the spare copy when it completes (the write lands in the cycle after
its result is first presented). The write-back then decides. An
accepted write-back makes the spare copy the committed one, and a refused one
leaves the old copy committed, so a degraded dump never changes the filters.

=========== ===== =====================================================
Bits        Field Meaning
=========== ===== =====================================================
[47:0]      acc   carrier rate integrator, signed, fine carrier units
[111:48]    vel   carrier frequency integrator, signed, fine carrier units
[175:112]   code  code rate integrator, unsigned, fine code units
[239:176]   rel   relative frequency integrator, signed, fine units
[255:240]   angle previous prompt angle ``theta_p``, ``2**-16`` cycle
[259:256]   gen   generation of the job that wrote the word
[260]       par   even parity, the XOR of bits [259:0]
=========== ===== =====================================================

Three flags per slot are held in registers and cleared by reset: ``known``
(the committed copy holds a word written by this unit), ``chained`` (the last
job of the slot was accepted) and which copy is committed. A job uses the state
it reads only if ``known`` is set, ``dump.restarted`` is clear, the stored
``gen`` equals ``dump.generation`` and the parity is right. Otherwise the job
starts from the initial state

``acc = 0``, ``vel = dump.carr_freq * 2**32``, ``code = dump.code_rate *
2**32``, ``rel = dump.rel_freq * 2**32``

and ``e_f`` is 0. ``dump.slave_restarted`` plays no part here. A restarted
slave part waits in relative mode COAST, which holds ``rel``, until its seed
step, and the seed step restarts ``rel`` from the dump.

The stored angle is usable for ``e_f`` only if the stored state is used and
``chained`` is set. A parity error with ``known`` set is reported in
``out.state_error``, whatever ``dump.restarted``, and the job then also starts
from the initial state.

A write-back with accept set commits the spare copy and sets ``known`` and
``chained``. A write-back with accept clear clears ``chained``, and if the job
started from the initial state it also clears ``known``. This way a slot whose
generation has moved on never finds an old word with a matching generation,
and the FLL never differences two prompts that have a refused dump between
them.

Outputs
-------

``out`` is a ``bk_pkg::bk_loop_out_t``. The slot fields are copied from the
dump.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Width
     - Meaning
   * - slot, role, generation, index
     - as dump
     - copied from the dump
   * - carr_disc
     - s16
     - ``e_p``, ``2**-16`` cycle
   * - freq_disc
     - s16
     - ``e_f``, ``2**-16`` cycle per dump
   * - code_disc
     - s16
     - ``e_c``, ``2**-14``
   * - rel_disc
     - s16
     - ``e_r``, ``2**-16`` cycle, 0 for a single
   * - prompt_mag
     - u32
     - prompt magnitude times ``K``, accumulator units
   * - slave_mag
     - u32
     - slave prompt magnitude times ``K``, 0 for a single
   * - carr_freq
     - s32
     - new carrier word, cycles per sample times ``2**32``
   * - code_rate
     - u32
     - new code rate, chips per sample times ``2**32``
   * - rel_freq
     - s32
     - new relative frequency word, cycles per sample times ``2**32``
   * - rel_phase_step
     - s32
     - relative phase step to apply once, ``2**-32`` cycle
   * - prompt_angle
     - s16
     - ``theta_p``, four-quadrant prompt angle, ``2**-16`` cycle
   * - state_error
     - 1
     - the stored loop state of the slot failed its parity check

The update writer copies the four NCO fields into the slot's loop update. The
epoch phase adjust of an update is not a loop output. It comes from the lock
detector's bit and secondary-code synchronization, in primary code periods.

Worked example of a coefficient set
-----------------------------------

Take ``T`` = 1 ms and ``f_s`` = 20.46 Msps, so one NCO LSB per hertz is ``u =
2**32 / f_s = 209.92``. A carrier error LSB is ``2**-16`` cycle, so a loop
gain ``k`` in hertz per cycle of error becomes ``k * u / 2**16`` carrier LSB
per error LSB. Software then picks the largest ``S`` from -8 to 63 for which
``m = round(g * 2**(16 + S))``, rounded half away from zero, fits the signed
mantissa (-32768 to 32767), and writes ``((S & 0x7F) << 16) | (m & 0xFFFF)``. A
negative gain, such as the aiding ratio of a front end that mixes from above,
is packed by the same rule.

The loops of the example are a third-order PLL of 15 Hz (``w0 = 15 / 0.7845``,
``a3 = 1.1``, ``b3 = 2.4``), a second-order FLL of 5 Hz (``w0f = 5 / 0.53``,
``a2 = 1.414``), a second-order DLL of 1 Hz (``w0d = 1 / 0.53``) on an early
minus late spacing of one chip, and a second-order relative loop of 10 Hz
(``w0r = 10 / 0.53``). The DLL ratio rises by ``G = 2 / (2 - d)`` per chip
of error for a spacing of ``d`` chips, so ``G = 2`` here, and its error LSB is
``2**-14``. The aiding ratio is the chip rate over the carrier frequency,
1.023 MHz / 1575.42 MHz for this example. It is negative if the front end
mixes from above so that the carrier word falls as the Doppler rises.

.. list-table::
   :header-rows: 1
   :widths: 10 34 14 6 8 14

   * - Word
     - Gain
     - Value
     - S
     - m
     - Word
   * - PLL_K1
     - ``b3 * w0 * u / 2**16``
     - 0.146989
     - 1
     - 19266
     - 0x00014B42
   * - PLL_K2
     - ``a3 * w0**2 * T * u / 2**16``
     - 1.28814e-3
     - 8
     - 21611
     - 0x0008546B
   * - PLL_K3
     - ``w0**3 * T**2 * u / 2**16``
     - 2.2391e-5
     - 14
     - 24042
     - 0x000E5DEA
   * - FLL_K1
     - ``a2 * w0f * u / 2**16``
     - 0.042729
     - 3
     - 22402
     - 0x00035782
   * - FLL_K2
     - ``w0f**2 * T * u / 2**16``
     - 2.8508e-4
     - 10
     - 19131
     - 0x000A4ABB
   * - DLL_K1
     - ``a2 * w0d * u / (2**14 * G)``
     - 0.017091
     - 4
     - 17922
     - 0x00044602
   * - DLL_K2
     - ``w0d**2 * T * u / (2**14 * G)``
     - 2.2806e-5
     - 14
     - 24488
     - 0x000E5FA8
   * - AID
     - ``1.023e6 / 1575.42e6``
     - 6.4935e-4
     - 9
     - 21789
     - 0x0009551D
   * - REL_K1
     - ``a2 * w0r * u / 2**16``
     - 0.085457
     - 2
     - 22402
     - 0x00025782
   * - REL_K2
     - ``w0r**2 * T * u / 2**16``
     - 1.1403e-3
     - 8
     - 19131
     - 0x00084ABB

This is a pull-in set. Its tracking twin has the same words with FLL_K1 and
FLL_K2 set to zero. As a check, a carrier error of 0.01 cycle (``e_p = 655``)
adds ``655 * 19266 * 2**-17 = 96.3`` LSB, or 0.46 Hz, through PLL_K1.

The FLL words follow from the FLL seeing a frequency error of ``e_f / T``.
Its acceleration path adds ``w0f**2 * T`` times the error to the rate
integrator ``acc``, which is kept per dump, and its velocity path adds ``a2 *
w0f`` times the error to ``vel``. The DLL words follow the same pattern with
chips in place of cycles.

Pull-in
-------

A master starts in PULL_IN on its pull-in set. The integrity manager moves it
to TRACK, and so to its tracking set, once the lock detector shows phase and
frequency lock (integrity document, Lock detector). Until then the loop must
bring the Costas error well inside a quarter cycle and keep it there through
the handover, where the FLL words drop to zero and the integrators carry on
under the tracking words.

The unit must reach the figures below with the coefficient sets of the next
table. The signal is clean (no data, no impairment) at any Doppler from -5 kHz
to +5 kHz. The master starts with its carrier word off by up to the Doppler
error of the table, at any carrier phase, and with the code rate that goes
with its carrier word. The lock detector uses the default threshold words of
the integrity document (``PLI_LOCK`` 13107, ``PLI_SHIFT`` 4, ``FREQ_LOCK``
8192, ``FREQ_DUMPS`` 10), and the job after the one that shows both locks is
the first one in TRACK. A master reaches TRACK within ``N`` dumps when the dump
that shows both locks is among its first ``N``. The mean Costas error is the mean magnitude of the
true carrier phase error, folded into a quarter cycle, over the 200 dumps that
follow TRACK entry. The loop bench checks these figures in ``loop_pullin_sweep``
(-5 kHz, +2.46 kHz and +5 kHz) and ``loop_pullin_sweep_full`` (-5 kHz to +5 kHz
in 500 Hz steps and +2.46 kHz), on both bands and both periods.

.. list-table::
   :header-rows: 1
   :widths: 12 34 10 12 14 18

   * - Dump
     - Codes
     - C/N0
     - Doppler error
     - TRACK within
     - Mean Costas error
   * - 1 ms
     - 1,023 chips at 1.023 Mchip/s on L1, 10,230 chips at 10.23 Mchip/s on L5
     - 45 dB-Hz
     - 100 Hz
     - 250 dumps
     - 6 degrees
   * - 31.04 us
     - 127 chips at 4.092 Mchip/s on L1, 254 chips at 8.184 Mchip/s on L5
     - 60.1 dB-Hz
     - 100 Hz
     - 100 dumps
     - 6 degrees

The short period is the one code period of the top-level scenarios. It is
specified at 60.1 dB-Hz, which gives a dump the SNR of a 1 ms dump at 45 dB-Hz.
At 45 dB-Hz a 31 us dump holds 0 dB of SNR, and the lock detector's indicator
of one dump then averages 0.37, below ``PLI_LOCK``, so no loop reaches TRACK
there.

The sets are formed as in `Worked example of a coefficient set`_, with
``w0 = B / 0.7845`` for a PLL figure ``B`` and ``w0 = B / 0.53`` for the
others, and with ``a3 = b3 = 3``. Each tracking set is the twin of its pull-in
set.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 12 12 38

   * - Dump
     - PLL ``B``
     - FLL ``B``
     - DLL ``B``
     - Relative ``B``
     - Largest gain
   * - 1 ms
     - 50 Hz
     - 30 Hz
     - 2 Hz
     - 15 Hz
     - PLL_K1, 0.61 (``S`` = -1)
   * - 31.04 us
     - 1,000 Hz
     - 250 Hz
     - 10 Hz
     - 50 Hz
     - PLL_K1, 12.25 (``S`` = -5)

We use ``a3 = b3 = 3``, which puts all three poles of the PLL at ``-w0``,
because the worked example's ``a3 = 1.1`` and ``b3 = 2.4`` leave a pair of
poles at ``(-0.15 +- 0.67j) w0``. The rate integrator ``acc`` picks up a
transient while the FLL pulls the frequency in, and with that lightly damped
pair the PLL alone takes tens of ``1 / w0`` to work it off after the handover,
holding a large Costas error meanwhile. The noise bandwidth of the PLL is
``1.03 w0`` with ``a3 = b3 = 3``.

At the short period a PLL pulls a phase error of 45 degrees in a few tens of
dumps only with ``b3 * w0`` of a few kHz per cycle, so its PLL_K1 is well above
1/2 and needs a negative ``S``. With ``S`` at 0 or above PLL_K1 stays under 1/2,
or 156 Hz per cycle of error, so the proportional path alone has a time
constant of at least 6.4 ms (206 short dumps).

Limits
------

The generation is 4 bits. A slot whose generation advances by a multiple of 16
between two of its jobs finds its old ``gen`` again, but the first of those
jobs has ``dump.restarted`` set and starts from the initial state. The next
job after it finds a word that this job wrote, or ``known`` clear if this job
was refused.

The CORDIC angle error bound holds for the normalized vectors. Normalization
itself truncates right-shifted values, which moves the angle of a vector by
less than ``2**-14`` radian. Neither affects the specification's 1/4096 cycle.

Test access
-----------

The loop state RAM is ``u_state_ram`` under ``bk_loop``. Its simulation model
keeps the words in the array ``g_flops.mem``, so a bench can flip one stored
bit by reading an element, inverting the bit and writing it back. Each word
carries parity, so any single flipped bit gives ``state_error`` at the next
read of that word.

.. end of loop specification

Tracking lanes
==============

The correlator (bk_corr) runs four lanes of ``SLOTS_PER_LANE`` slots. Slot s
sits in lane ``s / SLOTS_PER_LANE`` at offset ``s % SLOTS_PER_LANE``. In every
frame each lane visits its slots in offset order, one per core cycle, and a
visit processes exactly one sample (the frame's sample) for that slot: it reads
the slot's tables, applies whatever has fallen due, wipes the carrier off the
sample, correlates it against the code replicas, advances the NCOs, dumps at the
end of an integration and writes the tables back. The code unit (bk_code) sits
inside bk_corr. It holds the per-lane code RAMs, generates Gold codes, keeps
the chip windows and serves the host and the acquisition unit from the RAM
cycles that the lanes leave free.

Everything below is bit exact. A transaction-level model that follows it
reproduces every dump, snapshot, event and counter of the RTL. Where this
section says "sample k" it means the sample whose 48-bit index is k, and all
index arithmetic is modulo 2^48.

Ports
-----

The unit takes its message types as type parameters, with the defaults from
``bk_pkg``. ``LANES`` is 4 and ``SLOTS`` is ``4 x SLOTS_PER_LANE``. All ports
are in the core clock domain and sampled on the rising edge of ``clk``.

==============================  ===  =============================  ==============================================  ==================
Port                            Dir  Width or type                  Meaning                                         Handshake
==============================  ===  =============================  ==============================================  ==================
``clk``                         in   1                              core clock
``rst_n``                       in   1                              core reset, active low, asynchronous
``frame_start``                 in   1                              first cycle of a frame (frame_cycle 0)
``frame_cycle``                 in   ``FRAME_CYCLE_W``              cycle within the frame
``frame``                       in   ``frame_t``                    sample index, blank flags, four streams         stable for a frame
``commit_valid``                in   1                              host commit offered                             valid/ready
``commit_ready``                out  1                              commit taken
``commit``                      in   ``commit_t``                   slot, pair, start, apply index, two configs
``restart_valid``               in   1                              handoff restart offered                         valid/ready
``restart_ready``               out  1                              restart taken
``restart``                     in   ``restart_t``                  slot, apply index, carrier and code rate
``restart_hold``                in   1                              the job queue decides on or offers a handoff    level
``commit_written_valid``        out  1                              a commit is written this cycle                  pulse, no ready
``commit_written``              out  ``commit_t``                   that commit, as taken
``restart_written_valid``       out  1                              a restart was written last cycle                pulse, no ready
``restart_written_slot``        out  7                              its slot
``restart_written_pair``        out  1                              it came from a pair commit with ``start``
``restart_written_generation``  out  4                              the slot's generation after the write
``setback_valid``               out  ``LANES``                      a lane set a generation back last cycle         pulse, no ready
``setback_slot``                out  ``LANES`` x 7                  its slot
``setback_generation``          out  ``LANES`` x 4                  the generation it was set back to
``update_valid``                in   1                              loop update offered                             valid/ready
``update_ready``                out  1                              update taken
``update``                      in   ``update_t``                   loop update
``code_req_valid``              in   1                              host code RAM access offered                    valid/ready
``code_req_ready``              out  1                              access taken
``code_req``                    in   ``code_req_t``                 write flag, lane, word, data
``code_rsp_valid``              out  1                              response, two cycles after the RAM access       pulse
``code_rsp``                    out  ``code_rsp_t``                 read data and parity error
``tap_table``                   in   ``tap_entry_t [16]``           Gold tap table                                  static
``sec_table``                   in   ``sec_entry_t [8]``            secondary-code table                            static
``epoch_arm``                   in   1                              snapshots enabled                               level
``epoch_index``                 in   48                             epoch sample                                    level
``dump_valid``                  out  1                              dump offered                                    valid/ready
``dump_ready``                  in   1                              dump taken
``dump``                        out  ``dump_t``                     single or pair dump
``snapshot_valid``              out  ``LANES``                      one snapshot per lane                           pulse, no ready
``snapshot``                    out  ``snapshot_t [LANES]``         slot state after the epoch sample
``event_valid``                 out  1                              event offered                                   valid/ready
``event_ready``                 in   1                              event taken
``event_out``                   out  ``event_t``                    type, slot, detail, sample index
``state_error_valid``           out  ``LANES``                      channel-state parity error, one per lane        pulse, no ready
``state_error_slot``            out  ``LANES`` x 7                  slot of the error
``state_error_table``           out  ``LANES`` x 3                  table of the error (see Parity)
``status_slot``                 in   7                              slot to read back
``status_role``                 out  2                              active role of that slot                        one cycle later
``status_generation``           out  4                              current generation of that slot                 one cycle later
``status_config_pending``       out  1                              a commit waits to be applied                    one cycle later
``status_restart_pending``      out  1                              a restart waits to be applied                   one cycle later
``overrun_count``               out  32                             dumps dropped by a full lane FIFO
``late_count``                  out  32                             loop updates applied late
``discard_count``               out  32                             loop updates discarded
``state_parity_count``          out  32                             channel-state parity errors
``code_parity_count``           out  32                             code parity errors on lane reads
``event_drop_count``            out  32                             events lost at a busy event source
``acq_copy_start``              in   1                              start copying a memory code                     pulse
``acq_copy_lane``               in   2                              lane to copy from
``acq_copy_code``               in   4                              memory code to copy (0 to 13)
``acq_copy_busy``               out  1                              copy in progress                                level
``acq_copy_error``              out  1                              the last copy met a parity error                level
``acq_code_src``                in   1                              0 copied memory code, 1 Gold                    static in a job
``acq_code_index``              in   4                              tap table entry for Gold                        static in a job
``acq_code_length``             in   14                             code length in chips                            static in a job
``acq_lfsr1_init``              in   14                             first register initial state                    static in a job
``acq_lfsr2_init``              in   14                             second register initial state                   static in a job
``acq_code_restart``            in   1                              go to chip 0                                    pulse
``acq_code_advance``            in   1                              go to the next chip                             pulse
``acq_code_chip``               out  1                              chip at the current position                    one cycle later
==============================  ===  =============================  ==============================================  ==================

While ``rst_n`` is low, and in the first cycle after it rises, every ready and
every valid output is low. The counters wrap and are cleared only by reset.
``commit_ready`` and ``restart_ready`` are registers. Each port has a
one-entry buffer, which takes the offer whenever it is free, so the ready is
high exactly while the buffer is empty. The transfer is written from the buffer
(see Restarts for the rules on when it may leave), and a new offer can be taken
in the cycle its predecessor is written. A commit without ``start`` leaves its
buffer in the cycle it is taken, unless ``restart_valid`` or ``restart_hold``
is high or a handoff waits in its own buffer. In those cases, and always for a
commit with ``start``, it leaves from a later cycle. A handoff and a commit are
thus written handoff first, and no commit is written after the cycle in which
the job queue decides whether a commit has cancelled its handoff, until that
handoff's restart has been written (see the acquisition specification,
Handoff). A commit with ``start`` and a handoff also wait while their slot's
visit is in flight and while their slot's generation has already stepped in the
current block (see Restarts). ``update_ready`` has no other condition.

The two notices tell the job queue, the integrity manager and the host
interface what bk_corr has written, and both come straight from registers. A
commit that leaves its buffer in cycle T appears on ``commit_written`` in cycle
T + 1, the cycle in which it is written. A restart that leaves in cycle T (a
commit with ``start`` or a handoff) is written in T + 1 and appears on
``restart_written_valid`` in T + 2, together with the generation that the
slot's current generation shows from T + 2 on, which is the bumped value or,
for a restart that replaced a pending one, the unchanged value.
A lane that drops a bad restart entry can set the slot's generation
back (see Parity). A set-back made at the end of cycle X appears on that
lane's ``setback_valid`` in X + 1 with the slot and the generation, which the
slot's current generation shows from X + 1 on. It is a notice of its own,
because no restart was written.
``code_req_ready`` is described under Code RAM access.

The unit expects what the host interface guarantees: commits that pass the
host's refusal rules (a pair names an even master and a SLAVE second config,
a single is never MASTER or SLAVE) and codes of at least 4 chips. Shorter
codes are not supported.

Frames and visits
-----------------

``frame_cycle`` counts 0 to ``FRAME_CYCLES - 1`` and ``frame`` is stable from
``frame_cycle`` 0 to the end of the frame. In frame k every lane visits its slot
at offset c in the cycle where ``frame_cycle`` equals c. That cycle is the
slot's *read cycle* for sample k. The visit copies the frame into its pipeline
in the read cycle, so the sample it uses is always the frame in which it was
read, even though the visit finishes after the next frame has started. The
cycles from ``SLOTS_PER_LANE`` to ``FRAME_CYCLES - 1`` are idle.

The lane pipeline has ten stages, S0 to S9. With C the read cycle, stage Sn
works in cycle C + n.

=====  ================================================================================
Stage  Work
=====  ================================================================================
S0     read the state, active config, shadow configs, update and restart tables, take
       the slot's flags and copy the frame
S1     differences of the due tests of the update and the restart in 16-bit parts
       (the high part with and without a borrow), parity of each table word in
       64-bit parts, generation check
S2     parity checks, the borrows joined and the high parts picked, whether the
       visit ahead is the slot's master
S3     apply config, restart and update, with the period and secondary-code adjust
S4     code fraction add, carrier add (low word), relative increment, early and late
       fractions, next chip index, Gold step, slave wipe phase, secondary chip
S5     carrier add (high word), relative add (low word, and both neighbours of the
       high word), epoch and dump decision, code RAM read, carrier table lookup,
       commit and role decisions at the dump, parity of the configs in parts
S6     chip from the RAM and its parity, chip window, replicas, relative high word
       picked, wipe products, commits at the dump, flag updates, active config
       write-back
S7     code parity result, wipe sums and their negations, slave snapshot phase
       (low word)
S8     accumulate, slave snapshot phase (high word), parity of the kept state in
       parts
S9     dump into the lane FIFO, write-back of the state, snapshot
=====  ================================================================================

The state is written back in cycle C + 9 and read again for the next sample in
cycle C + ``FRAME_CYCLES``, which is at least C + 16, so a visit always sees the
previous visit's write-back.

The commits at a dump take effect in S6, but we decide them in S5 and register
the outcome. The dump decision, the pair's commit and the slot's own, and the
role and run that the slot ends the visit with are formed there, so the flag
updates and the commit parity event leave the lane from registers. A slave
decides while its master is in S6, from the master's registered decisions.

=====================================================  ===========================================
Latency                                                Cycles
=====================================================  ===========================================
frame taken by the slot                                C (``frame_cycle`` equal to the offset)
wipe and accumulation of that sample                   C + 6 to C + 8
dump of a single into its lane FIFO                    C + 9
pair dump or lone master dump (C is the master's)      C + 10
``dump_valid``, FIFO and output register empty         push cycle + 3 (C + 12 single, C + 13 pair)
snapshot of the slot on ``snapshot_valid``             C + 10
flag updates (pending, restart, sequence, role)        C + 6
=====================================================  ===========================================

Slots and pairs
---------------

A slot's role is OFF, SINGLE, MASTER or SLAVE. Pairs are (2j, 2j + 1). A
master sits at the even slot and its slave at the odd one.

A single or master is *running* from the visit at which a restart applies to
it until it is turned OFF or made a slave. A single or master that has left OFF but has had no
restart yet is *idle*. Idle and OFF slots accumulate nothing, never dump, and
have their state written back as all zeros, so a slot that starts has a carrier
phase of zero. A slave is running in a visit when its own role is SLAVE and its
master slot is a running MASTER in the same frame. Otherwise it is idle and its
state is held unchanged.

A master dumps as a pair when the role of the slot after it, as seen in the
master's read cycle, is SLAVE. Otherwise it runs and dumps alone, and its dump
has role SINGLE. A slave never dumps on its own.

The slave can still leave SLAVE at once in the frame in which its master dumps
as a pair, when its own commit applies ahead of its own restart (see Commits)
or a parity reload gives it a config of another role. It then does not run in
that visit, and the master's part goes out as a *lone master dump*: role
SINGLE, ``slave_i``, ``slave_q`` and ``rel_freq`` zero, pushed in the cycle a
pair dump would have been. The slave's partial integration is dropped, as it is
whenever a slave leaves SLAVE between dumps. For example, master 6 and slave 7
dump as a pair at sample 580 and a start committed to slot 7 has apply index
580. Slot 6 then dumps at 580 as a single, and slot 7 starts as a single with
sample 580 as its first sample.

The master's role that counts for its slave is the one its visit runs with,
after any commit that applies at once and before the commits at the end of the
visit. Take master 10 with a commit of its own that applies at its dump and
makes it SINGLE. In that frame slot 11 still runs as its slave and the pair
dump goes out as usual. From the next frame on slot 11 is an idle slave.

Slot state
----------

Each slot has one state word, kept in a 1R1W RAM per lane. A single or master
uses the fields below. A slave uses only ``rel_phase``, ``rel_freq``,
``prompt_i``, ``prompt_q`` and ``degraded``.

==================  =====  ============================================================
Field               Bits   Meaning
==================  =====  ============================================================
carr_phase          64     carrier phase, 32 integer and 32 fraction bits, in cycles
carr_freq           32     signed carrier frequency word, cycles per sample x 2^32
chip                14     prompt chip index n
chip_frac           32     prompt chip fraction, chips x 2^32
code_rate           32     unsigned code rate word, chips per sample x 2^32
window              3      chips n - 1, n and n + 1
lfsr1, lfsr2        14     Gold registers at chip n + 1
lfsr1_count         14     chips since the first register was last loaded, at chip n + 1
periods_done        5      code epochs counted towards the dump, epoch adjusts included
periods_integrated  5      code epochs integrated since the integration started
samples             22     samples since the integration started
sec_count           8      secondary chip index of the current primary period
sec_sync            1      secondary code applied to the replicas
full_periods        1      integrate the configured periods (0 means one period)
rel_phase           48     signed relative phase, 16 integer and 32 fraction bits
rel_freq            32     signed relative frequency word
early, prompt,      6x32   signed accumulators, I and Q of each
late I and Q
generation          4      generation of the last restart applied
degraded            1      a parity error hit this integration
restarted           1      restarted or initialized since the slot's last dump
==================  =====  ============================================================

The NCO words a slot runs on (``carr_freq``, ``code_rate``, ``rel_freq``) are
kept in its state. The same words in the config are loaded only by a restart
(carrier and code) or when a slave is initialized (relative).

Each slot also has a few flags in flip-flops, all cleared by reset: the active
role, running, config pending, pair pending (the pending commit is a pair
commit), restart pending, the current generation, the update entry's sequence
bit and the sequence bit recorded by the lane.

Carrier NCO
-----------

The carrier phase used for sample k is the phase before the visit's add. The
visit then adds the sign-extended frequency word::

    carr_phase(k + 1) = (carr_phase(k) + sext64(carr_freq)) mod 2**64

``carr_freq`` here is the word in effect in visit k, that is, after any update
or restart applied in that visit. The phase is never reset while the slot runs,
so it is zero at the restart that started the slot plus the sum of every
frequency word since. A restart loads a new frequency word but keeps the phase.

The wipe uses the top six bits of the phase fraction, ``i = carr_phase[31:26]``,
as an index into a 64-entry table of cosines and sines of amplitude 31, taken
at the middle of each phase step::

    COS[i] = round(31 * cos(2 * pi * (i + 0.5) / 64))
    SIN[i] = round(31 * sin(2 * pi * (i + 0.5) / 64)) = COS[(i - 16) mod 64]

No value falls on a half, so the rounding direction never matters. Entries 0 to
15 of ``COS`` are 31, 31, 30, 29, 28, 27, 25, 23, 21, 18, 16, 13, 10, 8, 5, 2,
and the table has the symmetries ``COS[31 - i] = -COS[i]`` and
``COS[63 - i] = COS[i]``.

Code NCO and chip window
------------------------

The code phase is a chip index n (0 to ``code_length - 1``, with
``code_length`` at most 16,383) and a 32-bit fraction f. The replicas of
sample k use the phase before the add. The add is::

    f_sum = f + code_rate                    # 33 bits
    advance = f_sum >= 2**32
    f = f_sum mod 2**32
    if advance:
        n = 0 if n + 1 >= code_length else n + 1
    epoch = advance and (old n) + 1 >= code_length

The code rate is below 1 chip per sample, so n moves by at most one chip. The
host limits it to 0.75 chip per sample (0xC0000000), which bounds the code RAM
reads (see Code RAM access). A visit with ``epoch`` set ends a primary code
period: sample k is the last sample of that period.

The window holds the chips n - 1, n and n + 1 of the code (indices modulo
``code_length``). On an advance it shifts to (n, n + 1, c(n + 2)), where
c(n + 2) is the chip two ahead of the old n, fetched in the same visit with one
code RAM read or one Gold step. The window written back by a visit is therefore
always the window of the written-back phase.

At a restart the phase becomes chip 0 with zero fraction and the window becomes
(c(0), c(0), c(1)). The chip before chip 0 is not generated at a restart, so the
first chip duplicates into that place. After the first code epoch the window
holds the true last chip. The code RAM read or the Gold steps for the restart
happen in the restart's own visit, in time for its replicas.

Replicas
--------

With h = ``min(spacing, 16) x 2**27`` (half the early-minus-late spacing, in
fraction units), the three replicas of sample k pick their chip and their own
fraction like this::

    early: (cy, fe) = divmod(f + h, 2**32);   chip_e = window[n + 1] if cy else window[n]
    prompt:           fp = f;                 chip_p = window[n]
    late:  fl = (f - h) mod 2**32;            chip_l = window[n - 1] if f < h else window[n]

Each replica bit is then::

    r_x = chip_x ^ (boc & fx[31]) ^ (sec_enable & sec_sync & sec_chip)
    sec_chip = sec_table[sec_index].chips[sec_count[6:0]]

A replica bit of 0 stands for +1 and 1 for -1. BOC(1,1) uses the top bit of
each replica's own fraction, so the subcarrier is +1 in the first half of a
chip and -1 in the second. Every replica of a sample uses the secondary chip of
that sample's primary period, including an early replica that has crossed into
the next period. Spacing 0 makes the three replicas equal.

Code generation
---------------

A Gold code uses the tap table entry ``code_index``. Its register length is
``n = TAP_LENGTH`` clamped to 2..14, and the states, taps and initial states are
masked to n bits. Each register shifts right with the parity of its state and
its taps entering at the top, and outputs its bit 0::

    step(x, taps) = (x >> 1) | (parity(x & taps) << (n - 1))
    chip(j) = reg1(j)[0] ^ reg2(j)[0]

Both registers hold their initial states at chip 0 of every period. For
j >= 1::

    reg2(j) = step(reg2(j - 1), taps2)
    count = lfsr1_count(j - 1) + 1
    if reset_count != 0 and count == reset_count:
        reg1(j) = lfsr1_init;  lfsr1_count(j) = 0
    else:
        reg1(j) = step(reg1(j - 1), taps1);  lfsr1_count(j) = count

The lane keeps reg1, reg2 and lfsr1_count of chip n + 1 in the state. When the
next chip to generate has index 0 (the window is crossing the code epoch), both
registers and the count are loaded from the config instead of stepped. A
restart loads the states of chip 0 and takes one step to chip 1. The
registers are kept, loaded and stepped with the active config's tap entry
whatever the code source, so under a memory code they follow tap entry
``code_index`` at every chip advance.

A memory code uses ``code_index`` 0 to 13 of the lane's code RAM. Chip j is bit
``j mod 32`` of word ``128 x code_index + (j mod 4096) / 32``. A code index of
14 or 15 reads no RAM and gives chip 0 everywhere. The RAM word layout and
parity are those of the host interface (chips in bits 31:0, even parity of bits
15:0 in bit 32 and of bits 31:16 in bit 33).

Wipe and accumulation
---------------------

A visit uses stream ``2 x antenna + band`` of its own config. With I and Q the
signed 4-bit sample and i the carrier index, the wiped sample is::

    wi = I * COS[i] + Q * SIN[i]
    wq = Q * COS[i] - I * SIN[i]

Both are exact (at most 352 in magnitude) and nothing is rounded. For every
replica x of the slot, ``acc_x_i += wi`` and ``acc_x_q += wq`` if ``r_x`` is 0,
and both are subtracted if it is 1. The accumulators are signed 32-bit and wrap
modulo 2^32. With the integration limited to 2^21 samples they cannot wrap.

If the frame has ``blank`` or ``blanked`` set, nothing is accumulated, and
every NCO, counter and epoch advances exactly as for a real sample.

Slaves
------

A slave has no code state. In its visit it takes the prompt replica bit and the
carrier phase of sample k that its master produced one cycle earlier. Its wipe
phase is ``carr_phase_master(k) + sext64(rel_phase(k))`` (only the fraction
matters), it accumulates only ``prompt_i`` and ``prompt_q``, and it advances its
relative phase::

    rel_phase(k + 1) = (rel_phase(k) + sext48(rel_freq) + sext48(step)) mod 2**48

``rel_freq`` is the word in effect in visit k and ``step`` is the relative
phase step of a loop update applied to the pair in visit k (0 otherwise). The
relative phase and frequency are in carrier units (cycles x 2^32 and cycles per
sample x 2^32).

A slave is initialized when its master restarts and when its own role becomes
SLAVE from another role. Initialization sets ``rel_phase`` to 0, loads
``rel_freq`` from the slave's config, and clears its accumulators and the
degraded flag. An idle slave holds its state, apart from the mark below.

Restart mark
------------

The generation tells the update path which loop results are stale, but the
chain keeps a generation per slot for as long as the slot does not dump, and
a 4-bit value can come round in that time. The chain and bk_meas therefore
learn of a fresh start from the ``restarted`` bit of the slot state instead.
It is set by

* a restart that applies to a single or master (not one that is consumed by an
  OFF or SLAVE slot)
* every initialization of a slave, whether by its master's restart or by its
  own role becoming SLAVE (at once or at the end of a dump visit)
* every visit of an idle slave, so a slave that runs again after being idle
  (its master was SINGLE, OFF or idle) carries the mark into its first pair
  dump
* a visit that finds the state word of a running slave bad while its master
  is marked (see Parity).

It is cleared by the visit in which the slot dumps, for a slave the visit of
its pair dump, and by a visit that finds the state word of a running single or
master bad (see Parity). A set and a clear never meet in one visit. A restart
leaves too few samples for a dump and is not followed by the parity clear, a
slave initialized at once is idle in that visit, and an initialization at the
end of a dump visit comes after the dump and sets the bit for the next one.
The one exception is the parity set of a slave in the visit of its pair dump,
which comes before the dump, so the dump carries the mark and clears it
together with its master's. The bit is written back with the rest of the state
and is cleared with it when the slot goes OFF. A master dumping alone as a
single leaves its idle slave's bit set.

The dump carries the bit of each part (``restarted`` for the single or master,
``slave_restarted`` for the slave of a pair dump) as it stood before the
dump's clear, and the epoch snapshot carries it as it stands after the visit.
A master's restart initializes a running slave in the next cycle, so whenever
a master is marked its running slave is marked too.

For example, pair 10/11 tracks and a start committed to slot 10 applies at
sample 205,000. Both slots are marked from that visit. An epoch at 210,000
snapshots both with the mark set, and the pair dump at 225,459 carries
``restarted`` and ``slave_restarted`` set and clears both. Sixteen starts of
slot 5 between two of its dumps give the same first dump, whatever generation
it carries.

A dump dropped on overrun has still cleared the mark, so the chain sees that
restart only through the generation.

Integration and dumps
---------------------

The integration of a running single or master spans ``P`` primary periods,
with ``P = periods`` (from the config) when ``full_periods`` is 1 and ``P = 1``
otherwise. Every restart clears ``full_periods``, so a slot dumps every period
until a loop update sets it. In the visit of sample k::

    samples_now = samples + 1                          # this sample included
    if epoch and periods_done + 1 >= P and samples_now >= 512:
        dump;  periods_done = 0;  periods_integrated = 0;  samples = 0
    else:
        if epoch:
            periods_done = min(periods_done + 1, 31)
            periods_integrated = min(periods_integrated + 1, 31)
        samples = min(samples_now, 2**22 - 1)
    if epoch:
        sec_count = 0 if sec_count + 1 >= SEC_LENGTH else sec_count + 1

``SEC_LENGTH`` is the length of the slot's secondary-code table entry. The
secondary count runs whether or not the code is enabled.

The two period counts differ only after an epoch adjust (see Loop updates).
``periods_done`` decides the dump, and ``periods_integrated`` is what the dump
reports.

A configuration whose integration would be shorter than the minimum dump period
of 512 samples is not refused. The dump waits for the first code epoch at
which the integration holds 512 samples or more, so it covers a whole number of
periods and ``periods`` in the dump says how many. With one period of 300
samples, for example, the slot dumps every second period.

A dump contains the accumulations of every sample from the first sample after
the previous dump (or from the restart's sample) up to and including sample k.
The accumulators then restart from zero with sample k + 1.

==================  ==========================================================================
Dump field          Value
==================  ==========================================================================
slot                the single or master
role                MASTER for a pair dump, SINGLE for a single or a master dumping alone
generation          the slot's state ``generation``
index               k, the epoch sample
periods             ``min(periods_integrated + 1, 31)``, the code periods the dump holds
samples             ``samples_now``
degraded            a parity error in this integration (master or slave for a pair)
restarted           ``restarted`` of the single or master in visit k, before the dump's clear
slave_restarted     ``restarted`` of the slave in its visit k, 0 for a single
early..late         the six accumulators of the single or master including sample k
slave_i, slave_q    the slave's prompt accumulators including sample k, 0 for a single
carr_freq           the carrier word in effect in visit k
code_rate           the code rate in effect in visit k
rel_freq            the slave's relative word in effect in visit k, 0 for a single
sec_count           the secondary chip index of the period that ended at sample k
sec_sync            ``sec_sync`` in visit k
full_periods        ``full_periods`` in visit k
==================  ==========================================================================

A master decides its dump in its own visit and its slave dumps in the next
cycle with it. The lane holds the master's part for one cycle and pushes one
pair dump in the slave's S9.

Every lane has a dump FIFO of ``SLOTS_PER_LANE`` entries. A push that finds
``SLOTS_PER_LANE`` dumps stored (an entry popped in the same cycle does not make
room) is dropped. It increments ``overrun_count`` and queues a ``DUMP_OVERRUN``
event. A round-robin arbiter takes dumps from the lane FIFOs into one output
register. After it has taken from lane L it looks at lanes L + 1, L + 2, L + 3
and L in that order, starting from lane 0 after reset. A pop is made in a cycle
in which no pop is in flight and the output register is empty or being taken,
and the popped dump reaches ``dump_valid`` two cycles later. Dumps of one lane
leave in the order they were made.

Loop updates
------------

Each slot has one update entry. A loop update names a single or master and
carries a generation, an apply sample and new values. bk_corr makes the entry's
sequence bit itself, so the ``seq`` field of the input is not used.

An update taken in cycle T is checked in cycle T + 1 against the slot's current
generation as it stands in that cycle, which includes every restart written up
to cycle T. If they differ it is discarded, ``discard_count`` increments and
nothing is stored. Otherwise it is written into the entry, replacing any update
that had not yet applied, and becomes visible to visits whose read cycle is
T + 2 or later. A restart written in the same cycle T + 1 as the update is not
counted by the check, so the update is stored and the slot's next visit drops
it by the generation test below.

A visit that sees a stored update does this with it:

* if the slot is not a running single or master once the visit's at-once
  commit and restart are done, the update is dropped and counted in
  ``discard_count``. So an update addressed to a slave, or to an OFF or idle
  slot that no restart starts in that visit, is dropped at the slot's next
  visit.
* if k is before the apply sample (``(k - apply_index) mod 2**48`` is 2^47 or
  more), it waits
* if its generation differs from the slot's current generation as seen in the
  read cycle, it is dropped and counted in ``discard_count``
* otherwise it applies in visit k. If k is not the apply sample it is also
  late: ``late_count`` increments and a ``LATE_UPDATE`` event is queued with
  the samples late (``k - apply_index``, saturated at 65,535) in its detail.

An update applies at most once. Applying it sets, before the visit's adds:

=================  =========================================================================
Update field       Effect
=================  =========================================================================
carr_freq          new carrier word (used for the add of this visit)
code_rate          new code rate (used for the add of this visit)
rel_freq           new relative word of the slave, if the master has a running slave
rel_phase_step     added once to the slave's relative phase in this visit's add
epoch_adjust       ``t = periods_done + epoch_adjust``, less ``P`` once if ``t >= P``,
                   then ``periods_done = min(t, 31)``, with ``periods_integrated``
                   left as it is
sec_adjust         ``t = sec_count + sec_adjust``, less ``SEC_LENGTH`` once if
                   ``t >= SEC_LENGTH``, then ``sec_count = t mod 256``
sec_sync           replaces ``sec_sync``
full_periods       replaces ``full_periods``
=================  =========================================================================

``P`` in the epoch adjust uses the ``full_periods`` of the update. Both adjusts
count relative to wherever the counters stand. An epoch adjust of a periods
moves only the count that decides the dump, so it ends the integration in
progress a periods sooner, and that dump reports the periods it actually
holds. For example, a 20-period slot whose switching update carries
``full_periods`` 1 and an adjust of 7, and applies 256 samples into a period,
dumps 13 periods later with ``periods`` 13. With no further adjust the dumps
after it hold 20 periods. When the sum wraps (``t >= P``), the dump falls ``P - a`` periods
later than it would without the adjust, and it reports every period it holds,
up to the saturation at 31.

The apply visit wipes and correlates its sample at the carrier and code phases
of sample k, which the new words do not change. Everything else in that visit
already uses the update. The replicas take their secondary chip from the
adjusted ``sec_count`` and the new ``sec_sync``, the dump decision uses the
adjusted ``periods_done`` and the new ``full_periods``, and a dump made in the
visit reports the adjusted ``sec_count``.

Restarts
--------

Each slot has one restart entry. A restart comes from a commit with ``start``
set (the carrier and code words of the first config, at the commit's apply
index) or from a handoff on the restart port. A restart that leaves its port
buffer in cycle T is written in cycle T + 1, replacing any restart that has not
applied. It is visible to visits whose read cycle is T + 2 or later. The
generation of the input is not used. If no restart was pending for the slot, the write bumps the
slot's current generation and the entry stores the bumped value. If one was
pending, the new restart replaces it and keeps its generation. For example,
sixteen restarts written to slot 5 at generation 3 before the first of them
applies all store generation 4, and the last one written is the one that
applies. A 4-bit generation that stepped on every write would be back at 3
after those sixteen writes, and a loop update from a generation 3 dump would
then pass as current.

To make the pending test exact, a commit with ``start`` and a handoff stay in
their port buffers while their slot offset is within a visit whose write would
fall between the visit's read cycle and S6, that is from the cycle before the
visit's read cycle to the fifth cycle after it. Lanes visit in step, so the
hold depends on the offset alone and lasts at most seven cycles. The hold is
looked up on the buffered transfer, never on the port.
Without it, a restart written while the visit that applies the pending one is
in flight would see the flag still set and keep a generation that the lane has
just made current.

The generation steps at most once per restart that a lane has applied, but a
restart whose apply index has passed applies at the slot's next visit, so
without a limit 16 steps could follow each other within a few samples, and an
update from a dump before them would look current again. We therefore allow a
slot's generation to step at most once per block of 32 samples. The block of a
cycle is ``floor(k / 32)``, with k the sample index on the ``frame`` port in
that cycle. Each slot has a *stepped* bit, set at the end of a cycle in which a
restart write steps the slot's generation, and cleared for every slot at the
end of the last cycle of a block (``frame_cycle`` = ``FRAME_CYCLES - 1`` with k
mod 32 = 31), where the clear wins over a set. A commit with ``start`` and a
handoff stay in their port buffers while the bit of their slot is set, whether
or not this restart would step the generation. A restart that leaves in the
cycle of a step (before the bit is seen) finds the step's restart pending and
does not step again.

So two steps of one slot always fall in different blocks, and the 15 steps
that follow a generation's last use span more than 13 blocks, 416 samples.
Every dump of generation g is made before the restart of generation g + 1
applies, which is before the step after it is written, so its loop update
falls due, and is discarded if still stored, at least 160 samples before the
generation can come back to g. The margin also covers an update that reaches
the lane up to 160 samples late. For example, host starts of slot 5 offered in
every cycle from sample 1,000 on, each with an apply index in the past, are
written at most once per block (samples 1,000, 1,024, 1,056 and so on, each
applying at its next visit), and the generation of a dump at sample 999 comes
back only at sample 1,472, well after that dump's update fell due at
sample 1,255. A wait lasts at most 32 samples, and the 1,024-sample lead of a
handoff is not endangered by it.

A visit that sees a pending restart with k at or after its apply sample applies
it. The test is the one a stored update uses: k is at or after the apply sample
when ``(k - apply_index) mod 2**48`` is below 2^47. An apply index more than
2^47 samples behind k therefore reads as ahead, and the restart waits until k
reaches it again. If the slot has a commit pending, the commit applies first
(see below).
Then, if the slot is a single or master, the restart:

* makes the slot running and copies the entry's generation into the state
* sets the code phase to chip 0 with zero fraction and the window to
  (c(0), c(0), c(1)), loading the Gold registers from the config
* clears ``periods_done``, ``periods_integrated``, ``samples``,
  ``sec_count``, ``sec_sync``, ``full_periods``, ``degraded`` and the
  accumulators
* loads ``carr_freq`` and ``code_rate`` from the entry, keeping the carrier
  phase
* initializes the slave, if the slot is a master followed by a SLAVE.

The sample of the restart visit is the first sample of the new integration and
uses the new code phase. A restart that falls due in a slot that is OFF or
SLAVE once its own commit has applied is consumed and does nothing else.

Between the write and the apply of a restart the slot runs on its present
NCOs. Its dumps still carry the old generation, so their updates are discarded.

Commits
-------

A commit that leaves its port buffer in cycle T writes its shadow config in
cycle T + 1 and sets the pending flag of its slot there, together with a pair flag
when ``pair`` is 1. A commit replaces any commit to the same slot that has not
applied. A visit whose read cycle is T + 2 or later sees it.

Each lane keeps three shadow tables of one word per pair:

=============  ====================================================  ==========================
Shadow         Written by                                            Read in the read cycle of
=============  ====================================================  ==========================
even           the first config of any commit to the even slot       the even slot
odd            the first config of a commit to the odd slot alone    the odd slot
pair           the second config of a pair commit                    both slots
=============  ====================================================  ==========================

A pair commit writes the even and the pair shadow in the same cycle. The odd
slot's own commits and the pair's second config never share a word, so a
pair commit and a commit of the odd slot can both be pending and neither
replaces the other. The master applies the slave's half from the pair shadow
as read in its own read cycle, and the odd slot applies its own commit from
the odd shadow.

A pending commit applies in the first visit that sees it and in which:

* the slot is OFF or idle, at once, before the sample is processed
* a restart of the slot applies, at once, before the restart, whatever role
  the slot has
* the slot dumps, after the dump, so the config takes effect from sample k + 1

A pair commit is decided in the master's visit and both slots apply in the
same frame. When the master applies at once, the slave applies at once in its
visit. When the master applies at its dump, the slave applies at the end of its
visit. The slave's config is the one read in the master's read cycle.

The odd slot may also have a commit of its own that it sees. That commit keeps
its own conditions from the list above. Whether it applies at once is judged
after the pair's at-once config, and it applies at the dump only if the odd
slot dumps in this visit (a slave dumps with its master). Otherwise it waits
for a later visit. A running slave is no exception to the restart condition, so
a channel start sent to a slave's slot is never held back to a pair dump that
would leave the slot idle. Take slot 7, running as master 6's slave, with a
commit of its own (SINGLE, start set, apply index 320) written in the frame of
sample 100. At sample 320 slot 7 takes its config at once, the restart applies,
and it runs as a single from that sample. Master 6 sees SINGLE beside it from
the next frame and dumps alone. Where both commits fall at the same point, the
pair's goes first:

* at once, they apply in turn and each makes its own role change
* at the end of the visit, the slot ends with its own config, and its state
  changes once, by the role change from the role it had in the visit to the
  role of that config.

An own commit that applies at once can also meet a pair commit that applies at
the end of the same visit. For example, slot 11 is OFF with a commit of its own
pending when master 10 applies a pair commit at its dump. Slot 11 takes its own
config at once and the pair's SLAVE config at the end of the visit, so it ends
as a slave.

When a commit is written to a slot in any cycle from its read cycle to S6 of
that visit, the visit does not clear the pending flag. That is the rule behind
"a commit in the cycle of the slot's dump applies at the following dump". The
same holds for restarts and updates, so an entry is always applied exactly
once or replaced.

Applying a config copies the shadow word into the active config. The slot's state
changes only with the role:

==============================  =====================================================
Role change                     State
==============================  =====================================================
to OFF                          not running, state written back as zeros
OFF or SLAVE to SINGLE/MASTER   idle until a restart, state zeros
SINGLE and MASTER among them    unchanged (a running slot keeps running)
any other role to SLAVE         slave initialized
no change                       unchanged
==============================  =====================================================

A config that changes the code of a running slot without a restart takes
effect from the next chip fetched.

Order within a visit
--------------------

The steps of one visit, for a single or master, are:

1. parity checks and their consequences (see Parity)
2. a pending commit that applies at once
3. a due restart
4. a stored update (drop, wait or apply)
5. if the slot is not running, write zeros and stop
6. replicas from the phase of sample k
7. wipe and accumulate (unless blank)
8. carrier, code and relative adds
9. epoch, period and secondary counters, and the dump decision
10. a pending commit that applies at the dump.

A slave does step 1, the pair's and its own at-once commits, the
initialization on its master's restart, then steps 6 to 9 with its master's
replica, dumps if its master dumped, and finally the end-of-visit commits.

Parity
------

Every word of the state, active config, shadow, update and restart
tables carries one even parity bit, written with the word and checked when the
word is read. A table is checked only when its word is in use: the state and
active config for every slot that is not OFF, the update entry when an update is
stored, the restart entry when a restart is pending, and a shadow when a
commit is applied from it or a reload needs it. The three shadow tables share
table number 2.

A reload takes the shadow that the active config came from. A slave's config
always comes from a pair commit, because the host refuses a SLAVE config
without ``pair``, so a slave reloads from the pair shadow read in its own read
cycle. Every other slot reloads from its own shadow (even or odd). Either way
the word is the last one written there, which is a commit still pending when
one has been written since the config was applied.

An error in the state, active config, update or restart table of slot s:

* pulses its lane's ``state_error_valid`` with the slot and the table (0
  state, 1 active config, 2 shadow, 3 update, 4 restart, the lowest number when
  several fail), increments ``state_parity_count`` and queues a
  ``STATE_PARITY`` event with detail 0
* reloads the active config from its shadow (see above) in the same visit,
  or, if the shadow fails its check too, turns the slot OFF and sets detail
  bit 0
* drops a bad update or restart entry
* for a bad state word of a running single or master, rebuilds its
  ``generation`` and clears its ``restarted`` mark (see Bad state words)
* sets ``degraded``, so the slot's next dump is marked.

An error in the shadow when a commit applies turns the slot OFF, in the same
way, with table 2 and detail bit 0 set. The integrity manager then takes the
slot through its recovery path. In a pair commit a failed even shadow turns
the master OFF and drops the slave's half with it, so the odd slot keeps its
config, and a failed pair shadow turns only the odd slot OFF. The error is
reported in S4 for checks made in S3 and in S6 for a commit applied at a dump.
When two visits of one lane report in the same cycle, the error port shows the
S4 one and the other appears only as its event.

Bad state words
~~~~~~~~~~~~~~~

A state word that fails its check cannot tell which of its bits flipped. The
lane runs on the word as read, but two of its fields decide how the chain
treats the slot, so the visit rebuilds them from the slot's flags when the
slot runs as a single or master after the parity reload and no restart applies
in the visit:

* ``generation`` is set to the current generation read with the flags, minus
  1 (mod 16) if the flags show a restart pending
* ``restarted`` is cleared.

The rebuilt generation is the one the state holds when no bit has flipped. A
running slot's state takes its generation from the last restart applied. The
write of a restart that finds none pending steps the current generation by
one, a restart that replaces a pending one keeps it, and a set-back returns
it to the state's. So the current generation equals the state's, or is one
ahead of it while a restart is pending. Without the rebuild, a flipped
generation bit would stay in the dumps for good, every loop update of the slot
would be discarded, and the integrity manager would ask for no reacquisition,
because the dump's generation would differ from the current one. We clear the
mark so that a flipped ``restarted`` bit cannot pass for a restart, and so
that a master never carries a mark that its running slave lacks. A restart
that applied since the last dump is still seen by the chain, because it
changed the generation.

The cases of a pending restart are:

* not due in the visit: the state gets the current generation minus 1, and the
  restart applies later as usual
* due and applying in the visit: the restart loads its entry's generation and
  sets ``restarted`` as usual, and nothing is rebuilt
* dropped in the visit because its entry is bad too: the state gets the
  current generation minus 1, and that value is the one handed back for the
  set-back (see Dropped restarts), so the current generation returns to it.

The flags are those of the read cycle. A restart written after it moves the
current generation as usual, and the rebuilt generation stays the state's (no
restart is written from the read cycle to S6 anyway, see Restarts). An idle
slot and a slot that the reload turned OFF have their state written back as
zeros, as always. A running slave keeps its word as read, since its generation
field is unused and its pair dump carries the master's, except that its mark
is set when its master's visit in the same frame has the mark. A marked
master's running slave is always marked, because the master's restart
initialized it, so this repairs a flipped slave mark. Otherwise the slave's
mark stays as read. It can then show a restart that did not happen, which
takes the slave part to WAIT_MASTER and then to a re-seed, the same recovery
as the parity path.

Software and the chain see the following, with C the read cycle of the visit
that found the error:

=====================================================  ====================================
Effect                                                 From
=====================================================  ====================================
``state_error_valid`` with table 0                     cycle C + 4
``STATE_PARITY`` event with detail 0                   arrives in cycle C + 4
state written back with the rebuilt fields             cycle C + 9
dumps with the rebuilt generation                      the first dump made in visit C or
\                                                      later
``degraded`` and ``restarted`` 0 in a dump             the first dump made in visit C or
\                                                      later
=====================================================  ====================================

A restart that applies after visit C and before that dump gives the dump its
own generation and mark, as usual. ``status_generation`` does not change,
because the current generation is not touched (apart from a set-back), and no
notice goes to the job queue. Loop updates are accepted, stored and applied as
before the error. For example, single 5 tracks at generation 3 with no restart
pending, and a flipped bit turns the state's generation into 7. The visit that
reads the word writes it back with generation 3, so the next dump carries 3
and ``degraded``, and the integrity manager takes the slot to LOST and asks
for reacquisition with generation 3, which the job queue takes. Had a restart
been pending with the current generation at 4, the state would get 3 as well.

Dropped restarts
~~~~~~~~~~~~~~~~

A restart entry is checked in every visit that sees its restart flag, due or
not, so a bad entry is dropped at the first visit after the bad word was
written or its bit flipped, long before its apply sample in most cases. The
restart never applies. The slot state keeps its generation g, so the slot's
dumps carry g, while the current generation was stepped to g + 1 when the
restart was written. Left like that, every loop update of the slot would be
discarded and the integrity manager would never ask for reacquisition. The
visit therefore hands the generation of its state back with its flag update
in S6, and the slot's current generation is set back to it, when both of
these hold:

* the slot runs as a single or master in the visit, after the parity reload
* no restart of the slot is written in any cycle from the visit's read cycle
  to its S6. If one is, the new entry stands, the restart flag stays set and
  nothing is set back.

With C the read cycle of the visit, the set-back is made at the end of cycle
C + 6, together with the clear of the restart flag.

=====================================================  ====================================
Effect of the set-back                                 From
=====================================================  ====================================
current generation is g                                cycle C + 7
loop update of g stored instead of discarded           taken in C + 6 or later
stored update of g applies when due                    every visit read after C + 6
``setback_valid`` of the lane, with the slot and g     cycle C + 7
``status_generation`` shows g                          ``status_slot`` given in C + 7
=====================================================  ====================================

A set-back is not a step. It leaves the slot's stepped bit as it is, so a
restart offered in the block of the dropped one still waits for the block to
end, and the next restart written steps the generation to g + 1 again. No
dump ever carried the dropped g + 1, so no update of it exists, and the margin
of the step limit (see Restarts) is unchanged. If the state word failed its
check in the same visit, the generation handed back is the rebuilt one (see
Bad state words), which is g, as the slot's dumps carry it.

A slot that does not run as a single or master in the visit keeps the stepped
generation. This is an idle single or master whose start was dropped, a slot
that is a slave, or one that the reload turned OFF. Such a slot makes no dumps
of its own, so nothing is filtered by its generation. It stays as it is, with
``status_restart_pending`` 0, until software writes another restart, because
no job of its own can ask for reacquisition.

Apart from the set-back, the visit handles the error like any other: table 4
on ``state_error_valid`` in C + 4, a ``STATE_PARITY`` event with detail 0, the
reload from the shadow and ``degraded`` in the state, so the first dump made
in visit C or later is marked. The pair's slave is not initialized and the
``restarted`` mark is not set, as no restart applied. For example, master 10
tracks at generation 5 and a host start is written at sample 40,000 with apply
index 41,200, stepping the generation to 6. A flipped bit of the entry is
found at the visit of sample 40,001. That visit drops the entry, reports it,
and sets the generation back to 5. The pair runs on with its NCOs, its next
dump carries generation 5 and ``degraded``, and the loop updates of generation
5 that come after the set-back are stored and applied as usual.

Code RAM access
---------------

Each lane has a one-port code RAM of 1,792 words of 34 bits. A lane reads it in
S5 of a visit that advances its chip or applies a restart, for a memory code
with index 0 to 13. A bad parity on that read queues a ``CODE_PARITY`` event
(the reading slot, detail ``{lane, word}`` in bits 12:0), increments
``code_parity_count`` and sets ``degraded``. The chip is used as read.
The flag is set in S7 of the same visit, so a dump made in that visit is
marked. The event is registered once more in S8 before it leaves the lane, so
it arrives one cycle after the flag (see Events). An epoch visit always reads, because it fetches the chip after chip 0,
and its error marks the dump that ends the integration. A restart clears
``degraded`` before its own read of word 0, so an error on that read marks the
first integration after the restart.

The lane always has priority. The host port has two entries, a held entry and
a skid entry behind it. ``code_req_ready`` comes from a register and is high
whenever the skid entry is free, so a request offered while another is held is
taken at once and waits in the skid entry. The held access goes to the lane
RAM in the first cycle in which the lane does not read and its turn comes (host
and copy take turns when both wait for the same lane, the one not served last
going first), and ``code_rsp_valid`` follows two cycles after that access. The
skid entry moves up in the cycle after that access and may reach its RAM in
that same cycle. With no lane read in the way, a request taken in cycle T into
an empty port is answered in cycle T + 3, and back-to-back requests are served
one cycle apart. A third request waits until the first has had its RAM cycle
and is taken in the cycle after it.

A write stores the chips with fresh parity bits and responds with zero data. A
word address of 1,792 or more reaches no RAM, and reads 0 with no parity error.
It still waits for a cycle in which its lane does not read and is answered two
cycles after that cycle, like any other access. With code rates at most 0.75
chip per sample a slot reads at most 3 times in 4 frames, so a held host access
waits at most 4 frames, unless restarts apply in those frames (each takes one
more read). A request in the skid entry waits for the held one first. The host
interface keeps one code RAM access outstanding, so there every access goes
straight into the held entry.

Acquisition code source
-----------------------

``acq_copy_start`` copies memory code ``acq_copy_code`` from lane
``acq_copy_lane`` into a 4,096-chip buffer, reading the 128 words in order in
free RAM cycles. ``acq_copy_busy`` is high until the last word is stored.
``acq_copy_error`` is set by a parity error on any copied word and cleared by
the next start. A start while busy restarts the copy.

The source outputs one chip at a time. After ``acq_code_restart`` in cycle t,
``acq_code_chip`` in cycle t + 1 is chip 0. After ``acq_code_advance`` in cycle
t it is the next chip, wrapping to chip 0 after ``acq_code_length - 1``. A
restart wins over an advance in the same cycle. With ``acq_code_src`` 1 the
chips come from a Gold pair built exactly as for a lane, from tap entry
``acq_code_index`` and the two initial states. With 0 they come from the copy
buffer.

Epoch snapshots
---------------

While ``epoch_arm`` is high, every visit whose sample equals ``epoch_index``
(both sampled in the read cycle) sends a snapshot on its lane's stream. It is
formed in S9 and presented one cycle later, in cycle C + 10, so each lane
streams all its slots in slot order within one frame. The values
are the slot's state after sample k as its visit computes it: the code phase
and carrier phase of sample k + 1 and the NCO words in effect in visit k. The
role is the one the visit ran with. A commit that applies at the end of the
visit shows only from the next snapshot. So a slot that such a commit turns OFF
at its epoch dump still reports its old role and the NCO fields of visit k,
although its state is written back as zeros.

===========  ===============================================  =========================================
Field        Single or master                                 Slave
===========  ===============================================  =========================================
slot, role   the slot and its active role                     the slot and SLAVE
chip,        ``chip`` and ``chip_frac`` after the add         its master's
chip_frac
carr_phase   ``carr_phase(k + 1)``                            master's ``carr_phase(k + 1)`` plus
                                                              ``sext64(rel_phase(k + 1))``
carr_freq,   the words in effect in visit k                   its master's
code_rate
rel_phase    0                                                ``rel_phase(k + 1)``
restarted    ``restarted`` after the visit                    ``restarted`` after the visit
===========  ===============================================  =========================================

An OFF or idle slot sends zeros with its role. An idle slave sends its held
relative phase, its ``restarted`` bit (always set) and zeros elsewhere.
``restarted`` after the visit is 0 when the visit dumped, and an
initialization at the end of the visit shows only from the next snapshot, like
the rest of that commit.

Events
------

Each lane has five event sources, each with one holding register: dump
overruns, late updates, parity errors found in S3, shadow errors found in S6,
and code parity errors. A free output register takes the first held event in
the order of type number (lower first), then lane, then S3 before S6, and
offers it on ``event_out`` until ``event_ready``. An event that finds its
holding register full, and not being emptied in that cycle, is lost and counted
in ``event_drop_count``. The sample index of an event is the k of the visit
that made it.

An event arrives at its holding register in one fixed cycle of the visit that
made it, and the full test above is made in that cycle. With C the read cycle
of the visit (the master's for a pair dump or a lone master dump), the cycles
are:

====================================  ===============================================
Event                                 Arrival cycle
====================================  ===============================================
DUMP_OVERRUN                          the push cycle (see Frames and visits)
LATE_UPDATE                           C + 4
STATE_PARITY from the checks in S3    C + 4
STATE_PARITY from a commit at a dump  C + 6
CODE_PARITY                           C + 8
====================================  ===============================================

The event is held from the next cycle, which is also the first cycle in which
the output register can take it, and ``event_valid`` rises in the cycle after
that. An event that arrives in cycle A while its holding register and the
output register are empty is therefore offered from cycle A + 2.

================  ==================================  =======================================
Type              Slot                                Detail
================  ==================================  =======================================
DUMP_OVERRUN      the single or master of the dump    [1:0] lane
LATE_UPDATE       the slot                            [15:0] samples late
STATE_PARITY      the slot                            [0] shadow bad too, slot turned OFF
CODE_PARITY       the reading slot                    [10:0] word, [12:11] lane
================  ==================================  =======================================

A copy read with a parity error raises no event. It sets ``acq_copy_error``.

Status read port
----------------

``status_slot`` selects a slot. In the next cycle ``status_role`` shows its
active role, ``status_generation`` its current generation (bumped by every
restart written, so it can be ahead of the generation in its dumps, and set
back when a lane drops a bad restart entry, see Parity), and the two pending
flags. A pair commit's pending flag is its master's, so the odd slot's flag
shows only a commit of its own. The generation shown in cycle T + 1 is the one
the slot had in cycle T, so it counts every restart written up to cycle T - 1.

Test access
-----------

Parity tests flip one stored bit through the simulation model of a RAM
wrapper. Every wrapper keeps its contents in the array ``g_flops.mem``, one
element per word, and a bench reads an element, inverts one bit and writes it
back. Every stored word carries parity, so any single flipped bit is seen at
the next read of that word, whatever its layout. The arrays sit at these
paths under ``bk_corr``:

===========================  ===========================================  ===============
RAM                          Path                                         Address
===========================  ===========================================  ===============
code RAM of lane L           ``u_code.g_lane[L].u_ram``                   word W
slot state                   ``g_lane[L].u_lane.u_tables.u_state``        slot offset
active config                ``g_lane[L].u_lane.u_tables.u_config``       slot offset
even shadow                  ``g_lane[L].u_lane.u_tables.u_shadow_even``  slot offset / 2
odd shadow                   ``g_lane[L].u_lane.u_tables.u_shadow_odd``   slot offset / 2
pair shadow                  ``g_lane[L].u_lane.u_tables.u_shadow_pair``  slot offset / 2
loop update entry            ``g_lane[L].u_lane.u_tables.u_update``       slot offset
restart entry                ``g_lane[L].u_lane.u_tables.u_restart``      slot offset
===========================  ===========================================  ===============

.. end of tracking specification

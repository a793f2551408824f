Banksia-GNSS architecture
=========================

Banksia-GNSS is the baseband behind the two antennas of a moving-baseline RTK
heading receiver. It takes four 4-bit complex sample streams (two antennas
times two bands) at 20.46 Msps and runs 112 correlator slots. The slots pair
into 56 master and slave channels. A master tracks a satellite on the primary
antenna, and its slave, in the next slot, tracks the same signal on the
secondary antenna with the master's code phase and its own relative carrier
phase. That relative phase is what the steering computer turns into heading, so
most of the design is about keeping it clean and saying, within an epoch, when
it is not.

Around the slots sit a 512-PE acquisition chain, hardware-closed code and
carrier loops, an integrity manager that detects slips and loss of lock and
recovers on its own, and a host block. Software configures everything through
a 32-bit AXI4-Lite slave and gets measurement records, navigation symbols and
acquisition results through a 64-bit AXI4 master that writes rings in memory.
The ports and registers are specified in the Banksia-GNSS interface
specification.

::

   fe_clk |                            clk (572.88 MHz)
   fe port -> bk_fe write ==FIFO==> bk_fe core side (frame timer, sample index,
                                    DC removal, blanking, histograms)
                                      |                        |
                                      v                        v
       bk_code <------------------> bk_corr (4 lanes)         bk_snap (capture, replay)
       (code RAMs, LFSRs,             | dumps     ^ updates    |
        chip windows)                 v           |            v
                                    bk_loop -> bk_lock -> bk_integ     bk_acq (PE chain)
                                      (one in-order chain)  |  \          |
                                                            |   reacq --> bk_acqq (queue,
                                      epoch snapshot        v              tests, handoff)
                                    bk_meas ----------> bk_host (AXI4-Lite, DMA, irq) -> AXI4

Clocks and the sample frame
---------------------------

The core clock runs at 572.88 MHz, exactly 28 times the 20.46 MHz sample
clock, and both come from one reference. Each clock domain has its own
active-low asynchronous reset, released through a reset synchronizer. Both
synchronizers sit in bk_glue, together with the registers that sum the parity
counts for ``STATE_PARITY_COUNT``, so that bk_top itself holds only wiring
and every register of the design lies in a unit that is laid out.

The synchronized core reset does not fan out to the units' registers
directly. Every unit takes it at its ``rst_n`` port into a registered reset
stage of its own (``bk_reset_stage``, one flop), and the unit's reset tree
starts at that flop. bk_fe has one on its core side, bk_corr one that also
serves bk_code, and bk_loop, bk_lock, bk_integ, bk_meas, bk_host_dma,
bk_host_regs, bk_snap, bk_acq and bk_acqq one each. The stage has the same
depth everywhere, so every unit leaves reset on the same clock edge, one
edge after the synchronizer releases, and the net from the synchronizer
drives one flop per unit instead of a tree across the die. The stage asserts
at once, so a unit is in reset whenever the core reset is. No unit offers or
accepts a transfer at its ports until its own stage has released.

The core works in frames. In one frame every slot processes one sample of all
four streams, so a frame is ``FRAME_CYCLES`` core cycles long, which is 28 in
the product. A lane visits slot offset c in cycle c of the frame. Tests run
with 4 slots per lane, and there the frame is padded to 16 cycles so that the
lane pipeline (at most 15 stages from state read to write-back) never reads a
slot again before its last write. The clock ratio in those tests is 16.

The frame timer in bk_fe free-runs from the end of core reset and never waits
for data. It drives the 48-bit sample index, which therefore counts real time.
This is the one sample index of the design, and dumps, update times, epochs,
captures, events and records all use it.

Samples cross into the core through a 16-entry elastic FIFO. The fe side writes
one entry every fe_clk cycle, and when ``fe_valid`` is low it writes a blank
entry, so a gap at the port still takes its sample period. The core side waits
until the FIFO holds 8 entries and then pops one at every frame start. If the
FIFO runs dry, that frame is blank, an underflow is counted and the core waits
for 8 entries again. Re-centering at 8 keeps the port-to-core latency the same,
within one sample, after a gap as before it. NCOs advance on blank samples as
on real ones and accumulate nothing, so all slots skip a gap identically.

Either reset clears the FIFO pointers. When only the fe side is reset, the
core keeps running on blank frames and the slots keep their NCOs moving, so a
short fe reset need not cost lock. When only the core is reset, all core state
is cleared and the fe side writes nothing until the core is out of reset.

Units
-----

==========  ==============================================================  ==================================
Unit        Job                                                             Main storage
==========  ==============================================================  ==================================
bk_fe       FIFO, frame timer and sample index, gap fill, DC removal,       FIFO, histogram counters
            pulse blanking, histograms, stuck-bit, gap and overflow
            detection
bk_code     code RAMs, Gold LFSRs, chip windows, BOC(1,1), secondary        four code RAMs of 1,792 words of
            codes, acquisition code source                                  32 chips and 2 parity bits
bk_corr     four lanes of slots with carrier, code and relative NCOs,       per-lane slot state, pending
            E/P/L accumulators, dumps, pending updates, config apply,       updates and shadow config
            epoch snapshot
bk_loop     discriminators and loop filters for every dump                  loop state, coefficient sets
bk_lock     lock indicators, C/N0, bit and secondary-code sync, symbols     lock state, sync histograms,
                                                                            symbol buffers
bk_integ    slip detection, channel state machines, recovery, parity        status table with epoch copy,
            handling, update writer, event queue                            event FIFO
bk_meas     epoch timing, snapshot buffer, record building                  one snapshot bank per lane
bk_snap     capture wipe, decimation by 5, 16 ms capture, replay with       524,288-bit capture RAM
            Doppler wipe
bk_acq      systolic chain of PEs, running best and runner-up               PE registers, result file
bk_acqq     job queue, reacquisition requests, pass tests, handoff          8-entry job FIFO, request bitmap
bk_host     AXI4-Lite registers, staging and commit, DMA rings, interrupt   registers and tables
==========  ==============================================================  ==================================

Shared definitions live in the package bk_pkg. It holds the configuration
struct (lanes, slots per lane, frame cycles, PEs, queue depths) and the
message structs that pass between units, which every module takes as type
parameters. RAMs, synchronizers and the asynchronous FIFO sit behind wrappers
(bk_ram_1rw, bk_ram_1r1w, bk_sync, bk_reset_sync, bk_reset_stage,
bk_async_fifo), so the
macros of the PDK can be swapped in without touching the units.

Tracking
--------

Slot s sits in lane ``s / SLOTS_PER_LANE`` at offset ``s % SLOTS_PER_LANE``,
so with 28 slots per lane slot 10 is lane 0, offset 10, and slot 30 is lane 1,
offset 2. Pairs are (2k, 2k + 1). A slot is OFF, SINGLE, MASTER or SLAVE, and
a master always sits at an even slot with its slave right after it.

Each lane visits its slots in order, one per cycle. The pipeline reads a
slot's state, applies a due update, adds the NCOs, fetches chips, wipes the
carrier, accumulates, dumps if an integration ended and writes the state back.
The carrier phase is 64 bits (32 integer and 32 fraction bits of cycles) and
its add is split over two stages. It is never reset while the slot runs, so the
accumulated phase is exactly the sum of every applied increment. The code NCO
has a 32-bit rate in chips per sample, at most 0.75, so a slot never advances
more than one chip per sample. The chip window holds chips n - 1, n and n + 1
around the prompt chip, so early and late at any spacing from 1/16 to 1 chip
come from it.

A slave has no code state of its own. In its cycle it takes the code replica
and carrier phase that its master produced one cycle earlier, so its code
phase equals its master's by construction. Its carrier phase is the master's
plus its own relative phase, which accumulates a signed relative frequency. A
slave keeps prompt accumulators only.

A slot dumps at a code epoch once its period counter reaches its integration
of 1 to 20 code periods. The master dumps one cycle before its slave, the lane
holds the master's accumulators for that cycle and sends one pair dump. A pair
is one job everywhere downstream.

Loop updates come back as one entry per slot, due exactly 256 samples after
their dump, so the model knows the sample at which every increment lands. An
entry carries a sequence bit, and the lane applies it at the first visit at or
after its apply sample whose sequence bit differs from the one recorded in the
slot state. That way the update array has one writer and no step is applied
twice. Restarts (a channel start from software or a handoff from acquisition)
have their own entry per slot, which only the lane clears. Every restart bumps
the slot's generation when it is written. Updates carry the generation of
their dump, and an update of another generation is thrown away, both by the
update writer and by the lane when it falls due. So no loop result from before
a restart can touch the slot after it, even if it was already stored.

Software never writes a slot directly. It fills a staging area and commits it
to one slot or to a pair in one register write. The correlator writes the
shadow config and then sets a pending flag, which the lane folds into the
active config at the slot's next dump, or at once if the slot is OFF. For a
pair the flag is kept with the master, and the lane decides in the master's
cycle for both, so a master never runs beside a slave of an older config. A
pair's second config has a shadow of its own, apart from the odd slot's, so a
pair commit and a commit of the odd slot alone can both wait.

Dump chain
----------

Dumps leave the four lane FIFOs through a round-robin arbiter into one
in-order chain of bk_loop, bk_lock, bk_integ and the update writer. Every
stage takes a job at least every 16 cycles. A job reads each per-slot table at
its stage and writes it back at the end of the chain. Two jobs of the same
slot are at least 512 samples apart, so a job never sees another's partial
state. The chain is the only writer of the per-slot tables. Anything else that
must change a slot's status, such as the between-band check, sets a per-slot
flag that the slot's next job folds in.

bk_loop forms the discriminators with one pipelined CORDIC (Costas, the
data-insensitive FLL, the DLL envelope ratio and the differenced atan2 of the
slave prompt times the conjugate of the master prompt) and runs an
FLL-assisted third-order PLL, a carrier-aided DLL and a second-order relative
loop. The gains come from eight software-loaded coefficient sets. Each slot
names one set for pull-in and one for tracking, and the integrity manager
chooses between them. Loop state is written at the end of the chain, after the
integrity verdict, so a degraded dump never moves the filters.

bk_lock keeps the phase-lock indicator, a log-domain C/N0 estimate, the lock
start sample, bit sync from a histogram of sign changes, secondary-code sync
from a correlation of prompt signs against the loaded code, and the symbol
buffer for the navigation ring.

With all 112 slots dumping on one sample, the last job leaves its FIFO within
1,792 cycles, and a chain latency under 2,000 cycles lands every update within
about 3,800 of the 7,168 cycles that 256 samples allow. At 4 slots per lane
the frame is padded to 16 cycles, so 256 samples are 4,096 cycles. The 16 jobs
leave their FIFOs within 256 cycles, which leaves the chain about 3,800 cycles.

Measurement epochs
------------------

bk_meas holds the next epoch sample and the epoch period (at least 1,024
samples). At the epoch sample every lane streams each slot's state right after
that sample into a snapshot buffer. Records are built 256 samples later, when
every dump at or before the epoch has left the chain. Status fields such as
validity, lock time, slip count and C/N0 come from the status table as of each
slot's last dump at or before the epoch. bk_integ keeps an epoch copy of a
slot's entry for this before the first job after the epoch overwrites it.

Before the records of an epoch are written, the two slaves of each band
partner pair go through the between-band check. Within one satellite the L1
and L5 relative phases, scaled by their wavelengths, must move together. The
check compares their epoch-to-epoch changes through a software-loaded
wavelength ratio, and only when both slaves have been valid, with no slip or
re-seed, since the previous epoch. Otherwise it takes the current phases as
the new reference and flags nothing. An inconsistency sets the slip flag of
both slaves in this epoch's records and their pending-slip flags, so the slip
count and state change at each slave's next job.

Every epoch gives one 64-byte record per active slot, in slot order, and every
record of an epoch carries the epoch's sample index. If the next epoch comes
before the last record of the previous one has gone to the DMA engine, the new
epoch is skipped and counted.

Acquisition
-----------

bk_snap wipes the chosen stream at the input rate with the job's capture
carrier word, so the search window sits near zero frequency before the
filter, sums it over 5 samples, rounds and saturates the sum back to 4 bits,
and captures up to 65,536 complex samples (16 ms at
4.092 Msps). It records the sample index S0 of the first input sample. Only
one input sample arrives per frame, so the wipe and the sum are spread over a
short pipeline (table lookup, products, wipe sums, 5-sample sum, rounding,
then shift and saturation), one step per cycle. For a job it
replays the capture in passes, back to back at one sample per cycle, each
wiped by a carrier NCO that starts at the pass's Doppler bin less the
capture's word.

bk_acq is a chain of 512 PEs. Wiped samples move one register per PE and the
code moves three, so PE k correlates against the code delayed by 2k samples
(half a chip apart at 1.023 Mcps), and each stream is read once. Each PE keeps
coherent I and Q sums and adds their squares into a noncoherent sum
bit-serially during the next interval. At the end of a pass a token walks the
chain, one PE every three cycles, and meets each PE's final sum the cycle it is
ready. It carries the running best and enough history (the maximum of all
results three or more back, the last two results, the best, and the largest
result more than two after it) to find the exact runner-up more than one chip
from the best. Whole-period jobs use a cyclic distance, so the token also
keeps the bin's first two results for the wrap. Only a strictly larger power
replaces the best, so ties go to the lower hypothesis.

A pass of H hypotheses over N code samples replays N + 2(H - 1) samples and
finishes within 1,024 cycles after its last one. The search of the
requirements (2,046 hypotheses, 21 bins, 4 ms, so N = 16,368) takes 84 passes
of at most 17,390 cycles plus one drain, about 1.463 million cycles, which
leaves some 37,000 of the 1.5 million for the code copy and result handling.

bk_acqq queues up to 8 software jobs and keeps one reacquisition request bit
per slot, which cannot overflow. When both kinds wait they start alternately,
and a running job is never aborted. A job passes when the winner is at least
its threshold and at least the ratio times the runner-up, tested by
multiplication. A passing job with a target slot hands off a restart at
S0 + 10h + kP, with the smallest k that puts it at least 1,024 samples ahead.
A commit or restart written to the slot after the job was queued cancels the
handoff. A capture records its stream, its carrier word and who made it, so a
software job that asks to reuse the capture runs on it only if the last
capture was a software one of the same stream, and otherwise captures again
and says so. A reacquisition job captures at the lost slot's own carrier.

Integrity and recovery
----------------------

Masters and singles move through OFF, PULL_IN, TRACK, DEGRADED and LOST.
Slaves move through WAIT_MASTER, SEED, TRACK, DEGRADED and LOST. A slave is
valid only in TRACK with its master in TRACK.

From every restart until frequency lock and bit or secondary-code sync, a slot
dumps every code period with its pull-in gains. Only then does it switch to
its configured integration, at an aligned epoch, and to its tracking gains. We
do this because a long integration can neither pull in a frequency error nor
find bit sync on its own.

A slave slip shows up as an innovation (the differenced discriminator beyond a
threshold in one dump), as a lock drop (PLI or prompt power below thresholds),
or in the between-band check. Each slip sets the record's slip flag,
increments the slip count and queues an event. Note that an integer-cycle step
in the signal itself is invisible to any correlator, so tests inject slips as
fast phase excursions or receiver-side faults. Only the between-band check
sees a clean integer jump.

A slave goes invalid at the first dump whose prompt magnitude falls further
below its running average than a set number of its own mean deviations, or
whose innovation exceeds the threshold. Scaling the power test by the slot's
own noise keeps its false-alarm rate the same at every C/N0. It
coasts on its last relative rate, and once the prompt has recovered for a set
number of dumps it re-seeds. The relative phase is stepped by the differenced
discriminator, the slip flag is set because the integer is no longer trusted,
and the slave returns to TRACK when its lock test passes. After a 50 ms
blockage this must take at most 30 dumps. When a master loses lock while its
slave still has signal, the slave goes invalid with the reason master lost,
the master is handed to reacquisition, and the slave re-seeds once the master
is back in TRACK.

A LOST master or single asks for reacquisition and writes no updates until its
first job that carries the handoff's generation. If reacquisition fails and
the slot is still LOST, the request is set again after a programmable delay.
A slot whose code is too fast for the capture is left to software
(acquisition specification, Reacquisition jobs).

Every channel-state word and code RAM word carries parity, checked on each
read. On a channel-state error the slot's active config is first reloaded
from its parity-checked shadow, and then the slot takes its recovery path
(reacquisition, or re-seed for a slave). If the shadow is bad too, the slot is
turned OFF and reported. A code RAM error queues an event with the lane and
word and marks that dump degraded.

The event queue holds 64 entries of type, slot, detail and sample index. A
full queue drops the event and counts it.

Host block
----------

bk_host decodes the AXI4-Lite slave, holds the staging areas, the channel
tables and the ring registers, and drives the level interrupt. Accesses that
reach into other units (commits, code RAM words, slot status, acquisition
results, job pushes) wait for that unit before the response, so software
never has to poll for them. The DMA engine serves the three rings round robin
with one 8-beat INCR burst per 64-byte record, up to 4 bursts outstanding, and
advances a ring's write index in order only after the record's write response.

Budgets
-------

=====================================  ========================================================
Item                                   Figure
=====================================  ========================================================
Core clock period                      1,745.566 ps
Logic per stage, slow corner           one 32-bit add (1.1 ns), or half of a 16 x 16 multiply
Chain initiation interval              16 cycles or fewer
NCO update landing                     within 256 samples of the dump, all 112 slots at once
Acquisition pass                       within 1,024 cycles beyond its replayed samples
2,046 hypotheses, 21 bins, 4 ms        under 1.5 million cycles
Relative phase                         0.02 cycle RMS at 45 dB-Hz, 2 m baseline, 30 deg/s, 1 ms
Slips                                  99% flagged within two epochs, under one false flag per
                                       10,000 clean dumps at 40 dB-Hz
Blockage                               slave invalid at its first degraded dump, re-locked
                                       within 30 dumps after 50 ms
=====================================  ========================================================

These are the targets of the specification. The figures measured against them,
each with the make target that measured it, are in the README.

Physical
--------

Arrays over 4,096 bits map to the ASAP7 fakeram (one port) and fakeregfile
(1R1W) macros through the RAM wrappers. The largest are the code RAMs (7
macros of 256 x 34 per lane) and the capture RAM (8 of 256 x 256). The
acquisition chain is replicated 512 times, so every PE register counts. The
full design is synthesized and timed at 572.88 MHz at the slow corner, and
layout runs at the reduced size or unit by unit.

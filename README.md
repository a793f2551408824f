# Banksia-GNSS

Banksia-GNSS is a dual-antenna, dual-band GNSS baseband for moving-baseline RTK heading, written in
SystemVerilog for ASAP7 with a 572.88 MHz core clock. It takes four 4-bit complex sample streams (two
antennas times two bands at 20.46 Msps) and runs 112 time-multiplexed correlator slots that pair into
master and slave channels. The slave's carrier is closed on its master's by a differenced
discriminator, so software gets a clean relative phase between the antennas and is told within an
epoch when that phase is no longer clean.

```
 fe_clk |                               clk (572.88 MHz)
 fe port -> bk_fe write side ==FIFO==> bk_fe core side (frame timer, sample index, DC removal)
                                          |
                                          v
               bk_code <---------------> bk_corr (4 lanes x 28 slots)
               (code RAMs, Gold LFSRs,    | dumps     ^ updates, restarts
                chip windows)             v           |
                                        bk_loop -> bk_lock -> bk_integ (verdicts, update writer,
                                          (one in-order dump chain)     event queue)
                                          | epoch snapshots        |
                                          v                        v
                                        bk_meas -------------> bk_host (AXI4-Lite registers,
                                                               DMA rings, interrupt) -> AXI4
```

## Features

- Sample ingress (`bk_fe`): elastic FIFO across the clock boundary with gap fill, underflow
  re-centering and overflow counting, the free-running frame timer and 48-bit sample index, DC
  removal per stream, pulse blanking with a per-stream power threshold and hold, double-buffered
  amplitude histograms of every I and Q over a software-set window, stuck-bit detection per port
  bit, gap and pulse run counters that count every run whether its event was queued or merged, and
  events and interrupt bits for gaps, overflow, underflow, blanking, stuck bits and the end of each
  window.
- Tracking (`bk_code`, `bk_corr`): four lanes of 28 slots, carrier, code and relative NCOs, early,
  prompt and late accumulators, memory codes (14 of 4,096 chips per lane, with parity) and Gold
  generators, BOC(1,1), secondary codes, shadowed configuration with single and pair commits, loop
  update and restart entries with generation checks (a slot's generation steps at most once in 32
  samples, so it cannot come round while an update of it is on its way), a restart mark that every
  dump and epoch snapshot carries until the slot's first dump after a restart or slave
  initialization, registered commit and restart notices, epoch snapshots.
- Loop processor (`bk_loop`): pipelined CORDIC, Costas, data-insensitive FLL, DLL and differenced
  discriminators, FLL-assisted third-order PLL, carrier-aided DLL and second-order relative loop,
  eight software-loaded coefficient sets whose gains take a signed exponent, so a short-code loop
  can run at the bandwidths that pull in a master within the specified dumps.
- Lock detection and integrity (`bk_lock`, `bk_integ`): phase-lock indicator, C/N0 with a
  low-SNR correction table, bit and secondary-code sync, symbol packets, channel and slave state
  machines, slip detection with power tests scaled by each slot's own noise spread, re-seed, the
  between-band check, parity recovery, the update writer and a 64-entry event queue whose sources
  each hand over through a registered skid entry.
- Acquisition (`bk_snap`, `bk_acq`, `bk_acqq`): 16 ms capture wiped at the input rate with the job's
  capture carrier word before decimation, replay with per-pass Doppler wipe,
  the systolic chain of 512 PEs carrying the best and runner-up, the job queue with reacquisition
  requests checked against the slot's generation, threshold and ratio tests, and handoff to the
  lanes decided in a cycle of its own on registered notices.
- Measurement records (`bk_meas`) and the DMA engine (`bk_host_dma`) with three rings.
- AXI4-Lite register block (`bk_host_regs`) with the map of `doc/interface.rst` and the software
  header `include/bk_regs.h`.
- Unit boundaries for layout one unit at a time: each unit takes the synchronized core reset through
  a registered stage of its own, and every core port has a budget split between sender, wire and
  receiver (`doc/timing.rst`).

## Documents

| Document | Contents |
| --- | --- |
| `doc/architecture.rst` | the design, unit by unit |
| `doc/interface.rst` | ports, resets, register map, record formats, ring protocol, where requests meet |
| `doc/ingress.rst`, `doc/tracking.rst`, `doc/loop.rst`, `doc/integrity.rst`, `doc/measurement.rst`, `doc/dma.rst`, `doc/acquisition.rst` | unit specifications |
| `doc/timing.rst` | constraints, full-size synthesis, layout, equivalence and gate-level figures |
| `doc/testplan.rst` | every test by area, and the cover points |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `tools/README.rst` | which tool runs each step, with versions |
| `dv/README.rst` | how benches are declared and run |

## Running

```
make lint         # Verilator -Wall and slang, product and test builds
make elab         # synthesis elaboration: no latch, loop, undriven or multiply driven net
make test         # every bench; CI runs this
make test TESTCASE=loop_rel_phase_accuracy SEED=3
make test BENCH=corr
make test-long    # also the long tests that CI leaves out
make formal       # SymbiYosys proofs, and their checkers on both simulators
make mutants      # the planted faults of dv/mutants/table.tsv, each on a copy of rtl/
make coverage     # line, branch and cover-point coverage of every bench
```

CI runs `.ci/run`, which installs its packages and calls `make lint`, `make elab`,
`make test COVERAGE=1` (every bench once, built with coverage, without the long tests that
`doc/testplan.rst` lists), then the proofs with their checker benches on the four-state simulator
and `make mutants` side by side, and `make coverage-report`. The test step has already run the
checker benches on Verilator, and the planted faults take their tests' passes on the product from
its runs. The test plan names the CI test that shows each feature and target. Benches whose builds
are identical share one model, the tests start longest first by the processor times of
`dv/test_times.tsv` (rewritten by `make test-times` from a coverage run), and the rows of the
planted faults of one bench share a build folder and the compiler cache. Each step prints its wall
and processor time. With this test list, on 8 cores shared with other runs (load average
10 to 28), lint took 31 s of processor time, elaboration 3 s, and
`make test COVERAGE=1 JOBS=3` 5,930 s of processor time in 61 minutes (214 passed and the 3 listed
expected failures), of which 4,138 s were the 217 tests and the rest the builds of the models.
`acq_commit_at_decision`, run alone after it, took 61 s more. The proofs took
563 s of processor time (`make formal-proofs -j 2`, the job queue's bounded task 682 s of wall
clock), and `make mutants JOBS=2 PRODUCT_RESULTS=build/cov` 1,192 s of processor time in 356 s
(28 killed, 2 equivalent), with the compiler cache already holding objects of earlier builds. The
four-state checker runs were not run on this list, and neither was `.ci/run` itself.
The tools behind each target are listed in `tools/README.rst`.

A release also passes these, which run outside CI (`doc/timing.rst`):

```
make synth        # full-size synthesis of every unit at the slow corner
make pnr          # layout of each unit alone (PNR_UNITS), routed and timed at WC and BC
make equiv        # equivalence of each routed netlist with its RTL
make gate         # the test-size netlist from unknown state, and the pair test replayed on it
```

Scenarios come from the model package, for example:

```
PYTHONPATH=dv python -m bk_model scenario --baseline 2.0 --yaw-rate 30 --cn0 45 --blockage 50ms --out build/scenario
```

## Measured results

Figures from seed 1 on the test build (4 slots per lane) unless the row says otherwise. A row marked
"earlier RTL" gives a figure read before this release's changes (the registered unit boundaries and
reset stages, the restart mark, the generation step limit, the request compare, the handoff decision
cycle and the loop's signed exponent). Where its test runs in CI it passes at the final RTL, but its
figure was not read again. A long test marked so has not been run again. The other rows were read at
the final RTL.

| Target | Figure | Measured by |
| --- | --- | --- |
| Relative phase within 0.02 cycle RMS (45 dB-Hz, 2 m baseline at 30 degrees per second, 1 ms, 1,000 dumps), loop processor bench | 0.0059 cycle RMS | `make test BENCH=loop TESTCASE=loop_rel_phase_accuracy` |
| The same end to end at the top level, short code, records from the ring | 0.0058 cycle RMS over 129 records, earlier RTL | `make test BENCH=top_chain TESTCASE=pair_track` |
| The same over at least 1,000 dumps after lock, short code at 60.1 dB-Hz (the energy per dump of 45 dB-Hz at 1 ms) | 0.0103 cycle RMS, largest error 0.0167 cycle, over 1,080 dumps after TRACK (669 records); the relative loop runs at 50 Hz because the coefficient format holds about 58 Hz at this dump period, so this is not the loop bench's condition, earlier RTL | `make test-long BENCH=top_track TESTCASE=relative_phase_long` |
| Pull-in of a clean master from 100 Hz off at any phase, -5 to +5 kHz of Doppler and at +2.46 kHz, both bands (loop specification: TRACK within 250 dumps at 1 ms and 45 dB-Hz, within 100 dumps at 31.04 us and 60.1 dB-Hz, mean Costas error 6 degrees or less) | 12 of 12 masters of the CI sweep at -5, +2.46 and +5 kHz: TRACK after 118 to 132 dumps with 2.8 to 4.2 degrees at 1 ms, after 10 to 46 dumps with 1.7 to 2.6 degrees at 31.04 us; the whole sweep, 88 of 88, worst 135 dumps and 4.29 degrees at 1 ms and 50 dumps and 3.65 degrees at 31.04 us; every result equal to the model, earlier RTL | `make test BENCH=loop TESTCASE=loop_pullin_sweep`, `make test-long BENCH=loop TESTCASE=loop_pullin_sweep_full` |
| The same end to end at the top level, an L1 master at -5 kHz and 60.1 dB-Hz | TRACK after 10 dumps of the 100 allowed, slave valid, RTL and model equal, earlier RTL | `make test BENCH=top_track TESTCASE=pull_in_doppler` |
| CORDIC phase error within 1/4096 cycle (16 units of 2^-16 cycle) | worst 1.94 units | `make test BENCH=loop TESTCASE=loop_cordic_accuracy` |
| Every NCO update within 256 samples of its dump, all 112 slots dumping on one sample (product size) | worst chain latency 1,892 cycles, 5,301 of 7,168 cycles to spare, no late update, in both the short and the long run, earlier RTL | `make test BENCH=top_full TESTCASE=update_latency_short`, `make test-long BENCH=top_full TESTCASE=update_latency` |
| The same at the test size (16 slots) | worst 356 cycles of 4,096, no late update, earlier RTL | `make test BENCH=top_chain TESTCASE=update_latency` |
| At least 99% of slips of one cycle or more flagged within two epochs, 40 dB-Hz, default threshold words | 149 of 149 (100%) | `make test BENCH=integ TESTCASE=integ_slip_rate` |
| Fewer than one false flag per 10,000 clean dumps at 40 dB-Hz, default threshold words | 0 in 10,527 dumps | `make test BENCH=integ TESTCASE=integ_slip_rate` |
| The same at 45 dB-Hz (for information) | 0 in 10,861 dumps, earlier RTL | `make test-long BENCH=integ TESTCASE=integ_false_flags_45` |
| After a 50 ms blockage at 45 dB-Hz the slave is invalid at its first degraded dump and re-locks within 30 dumps, default threshold words | 55 of 56 slaves invalid at once (slot 47 one dump late), re-locked after 12 to 16 dumps | `make test BENCH=integ TESTCASE=integ_blockage` |
| The same at 40 dB-Hz (for information) | 33 of 56 invalid at once (2 not valid before it), re-locked after 4 to 58 dumps, earlier RTL | `make test-long BENCH=integ TESTCASE=integ_blockage_40` |
| The 50 ms blockage end to end at the top level, 1,109,816 samples | the blockage placed 20 dumps after the slave's TRACK entry that the model predicts: the slave leaves TRACK exactly at its first fully blocked dump and is back in TRACK at the 14th clear dump at seed 11 (1,082,487 samples) and the 7th at seed 1 (1,086,363 samples), RTL and model equal on every dump, update, record and event, earlier RTL | `make test-long BENCH=top_chain TESTCASE=slave_relock SEED=1` (and `SEED=11`) |
| Blockage end to end at the top level, partly blocked first dump (1 ms blockage, short code) | invalid one dump late, back in TRACK at the 11th clear dump, earlier RTL | `make test BENCH=top_track TESTCASE=blockage_short` |
| Blockage end to end at the top level, blockage from a code epoch, `LOSS_DUMPS` 8 | slave DEGRADED at the first blocked dump, LOST 7 dumps later, SEED at the 5th clear dump and TRACK at the 12th, master in TRACK throughout, earlier RTL | `make test BENCH=top_acq TESTCASE=recovery_slave_blockage` |
| Slips end to end at the top level (0.5, 1, 2 and 3 cycles on a tracking pair, 65 dB-Hz) | 4 of 4 flagged within two epochs, no flag in 11 clean epochs, earlier RTL | `make test BENCH=top_track TESTCASE=slip_sizes` |
| Slips at the one-cycle limit, on the satellite at +2.46 kHz, and on the master's antenna | +1 and +1.25 cycles flagged by the innovation test in the epoch before their half-cycle moments and -1.25 in the first epoch after it, no flag in 24 clean epochs; on the master's antenna +1 flagged in the second epoch and -2 in the first, no flag in 38 clean epochs (earlier RTL) | `make test BENCH=top_track TESTCASE=slip_limit` (and `slip_master_antenna`) |
| Between-band check with an L1 and an L5 pair of one satellite | a step on one band flags both slaves in the next epoch with one `SLIP` event each; a slipped, coasting or re-seeded L5 slave never flags the L1 slave (earlier RTL for the last two) | `make test BENCH=top_track TESTCASE=band_check_step` (and `band_check_slip`, `band_check_coast`) |
| Symbol packets against the generator and the model | 23 data symbols with bit sync, 10 symbols of a 10-bit secondary code and one symbol of a 128-bit secondary code, every packet equal to the model's (earlier RTL for the last two); the long run of a 128-bit secondary code, one 128-period symbol equal to the model and the data bit (300,066 samples, earlier RTL) | `make test BENCH=top_track TESTCASE=nav_bit_sync` (and `nav_secondary_10`, `nav_secondary_128_short`), `make test-long BENCH=top_track TESTCASE=nav_secondary_128` |
| C/N0 estimate, 30 to 50 dB-Hz at 1 and 20 periods | mean error within 0.84 dB at 1 ms and 0.31 dB at 20 periods | `make test BENCH=integ TESTCASE=integ_cn0_accuracy` |
| Each acquisition pass within 1,024 cycles beyond its replayed samples (512 PEs) | 590 cycles after a 510-hypothesis pass, 592 after a 512-hypothesis pass, earlier RTL | `make test BENCH=acq_product TESTCASE=acq_product_pass` |
| 2,046 hypotheses, 21 bins, 4 ms under 1.5 million cycles (512 PEs, Gold code) | 1,461,269 cycles, every bin equal to the exhaustive model, earlier RTL | `make test-long BENCH=acq_product TESTCASE=acq_target_search` |
| Acquisition of one satellite at IF 0, +2.5, -2.5 and +4.5 MHz, captured at the IF | the same winner (hypothesis 0 in bin 1) at every IF, peak power +0.26, -0.01 and +0.45 dB against the 0 Hz case, every handoff carrier equal to the model's; without the capture wipe the model loses 6.03 dB at +2.5 MHz, which the test also asserts, earlier RTL | `make test BENCH=top_acq TESTCASE=acq_capture_if` |
| Acquisition and handoff end to end (memory and Gold codes) | master in TRACK 12,799 and 12,800 samples after the restart, slave 17,279 and 20,480, earlier RTL | `make test BENCH=top_acq TESTCASE=acq_handoff_memory` (and `acq_handoff_gold`) |
| Ties in the acquisition result | equal peaks at hypotheses 28 and 60 in three equal bins: winner 28 in bin 0, runner-up 60, earlier RTL | `make test BENCH=top_acq TESTCASE=acq_tie_lowest` |
| Reacquisition handoff on a drifted code rate | apply index within 0.0025, 0.0002 and 0.016 sample of the exact code epoch at k = 35, 35 and 31 periods (rates just below and just above nominal), earlier RTL | `make test BENCH=acqq TESTCASE=acqq_handoff_fine_period` |
| No second reacquisition job for a slot whose restart was just written | a request whose generation differs from the slot's is dropped: after a start, requests 0 to 4 cycles later are dropped and 5 and 6 stand; with the integrity tail's read one cycle earlier, the request 5 cycles after a start and 6 after a handoff are still dropped | `make test BENCH=acqq TESTCASE=acqq_request_after_restart`, `make test BENCH=acqq_lead TESTCASE=acqq_request_lagging_read` |
| A commit to a handoff's target in every cycle from 4 before the queue's decision to 4 after its restart, single and pair, with and without start | commits up to the cycle before the decision cancel the handoff; later ones are taken after the restart and applied; no job is both handed off and cancelled; one such case at the top against the chain model | `make test BENCH=acqq TESTCASE=acqq_commit_around_decision`, `make test BENCH=corr TESTCASE=corr_commit_around_handoff`, `make test BENCH=top_acq TESTCASE=acq_commit_at_decision` |
| Restarts that would bring a slot's 4-bit generation round | bursts of 20 commits, 34 handoffs and 34 mixed restarts to one slot, and 20 starts by register at the top: no slot steps twice in a 32-sample block, no stale update applied, dumps and counters equal to the model | `make test BENCH=corr TESTCASE=corr_generation_wrap`, `make test BENCH=top_acq TESTCASE=acq_restart_generation_wrap` |
| Records between a restart and the slot's next dump, re-paired slaves, 16 starts between two jobs | records of a restarted master and slave invalid and the slave's flagged as a slip with its band partner untouched; a slave re-paired without START goes to WAIT_MASTER and re-seeds with a slip; the first job after 16 starts is a restart job | `make test BENCH=top_track TESTCASE=restart_mark_start` (and `restart_mark_slave_init`, `restart_mark_sixteen`), `make test BENCH=corr TESTCASE=corr_restart_mark` |
| Recovery without software (master shaded to LOST while its slave has signal) | master back in TRACK 12,799 samples after the reacquisition's restart, slave 17,279, no commit taken, earlier RTL | `make test BENCH=top_acq TESTCASE=recovery_master_lost` |
| A 20-period single lost and recovered | LOST at the second shaded long dump, back in TRACK 12,799 samples after the handoff restart, first 20-period dump at a secondary-code epoch 12,800 samples later, earlier RTL | `make test BENCH=top_acq TESTCASE=recovery_long_integration_short` |
| A satellite that sets | requests every 8,320 samples, jobs in the order S R S S R S S R S, every reacquisition failed, all six software records written, earlier RTL | `make test BENCH=top_acq TESTCASE=recovery_setting_satellite` |
| Gap and pulse runs counted whether their events were queued or merged | with the event port held: 25 gap runs (5 events, 20 merged) and 28 pulse runs (8 events, 20 merged); at the top 65 gap and 163 pulse runs counted while the queue dropped events; window ends merged while the port is held, with every window published, earlier RTL | `make test BENCH=fe TESTCASE=run_counts_merged` (and `window_events_held_back`), `make test BENCH=top_ingress TESTCASE=ingress_run_counts` |
| Invariants at the top (one sample index per epoch, slave code phase equal to its master's, carrier phase equal to the sum of increments) | checked on every record of the mixed-mode, FIFO-gap, commit, restart and parity runs: 352 records and 325 carrier phases in `mixed_modes`, 21 carrier phases across 13 restarts in `restart_at_visit`, earlier RTL | `make test BENCH=top_events` |
| Clock 572.88 MHz at the slow corner, full size, every unit | missed by 36 ps on the synthesis estimate at the final RTL, latest path the threshold words of `bk_lock` into its stage 6; 113 estimate paths within 50 ps of the clock; 970,987 cells, 250,471 registers, 287 macros; the slack histograms and the paths fixed are in `doc/timing.rst` | `make synth` |
| Layout of each unit alone at 572.88 MHz under the port budgets, WC and BC | `bk_fe`, `bk_host_dma`, `bk_host_regs`, `bk_snap`, `bk_meas`, `bk_acqq`, `bk_loop`, `bk_lock`, `bk_integ`, `bk_code`, the `bk_corr` lane and a 64-PE `bk_acq` close at WC and BC; the whole `bk_corr` at 4 slots per lane misses setup at WC (-650.4 ps); every run routed with no open net and no router violation, and every routed netlist proved equal to its RTL; `bk_top` not laid out (`doc/timing.rst`) | `make pnr`, `make equiv` |
| Gate level, test-size netlist | reset from unknown state passes (2,000 cycles watched, no unknown control output); the pair test `top_pair_dumps`, its stimulus recorded from the RTL and replayed on the netlist in the four-state simulator, passes: 5 pair dumps, each equal to the lane model's, 77 handshakes in step (530,913 cells, netlist of the final RTL) | `make gate` |
| Line and branch coverage, 90% each, over every test that CI runs | lines 6,437 of 6,497 (99.1%), branches 2,566 of 2,636 (97.3%); all 87 cover points of the test plan reached | `make coverage` |

## Known issues

Failing tests stay in the suite and are listed in `dv/known_issues.txt`, where `make test` reports
them as expected failures. This is not release 1.0: the full-size synthesis misses the clock on its
estimate, several units laid out alone miss setup under the port budgets, and one review finding
leaves a slot that needs software to recover (all below).

- At full size the synthesis estimate misses the clock by 36 ps at the final RTL, on the threshold
  words of `bk_lock` into its stage 6, and 113 estimate paths lie within 50 ps of the clock. Two
  passes this release fixed every group that one run listed under 100 ps in the units' logic (the
  acquisition head's plan, the job queue's divisions, the loop's output and CORDIC, the lock rows,
  the configuration check and others), which took the miss from 85 ps to 48 ps and then, with the
  boundary and restart changes, to 36 ps; the estimate moves by tens of picoseconds between runs of
  nearly the same RTL. What remains is mostly a flop and its port buffer against the port budgets
  (`doc/timing.rst`, Full-size synthesis). `make synth` fails on this check.
- Layout under the port budgets (350 ps for the sender, 150 ps of wire, 1,245.6 ps for the
  receiver): every run but the whole `bk_corr` closes at both corners, that is the eleven other
  units (`bk_acq` at 64 PEs) and the `bk_corr` lane.
  The whole `bk_corr` at 4 slots per lane misses setup at WC by 650.4 ps on the configuration
  block's commit and restart readies, which are still formed from its inputs in the same cycle.
  The twelve runs that close count the core ports from a register's clock pin at each corner. The
  `bk_corr` run predates that and counts from a virtual port clock, which reads outputs some 140 ps
  worse. The paths are listed in `doc/timing.rst`. Every run routed without violation, and every routed netlist is proved equal
  to its RTL. `bk_top` itself is not laid out.
- A parity error on a slot's pending restart entry drops the entry but leaves the slot's generation
  one ahead of its dumps, so every update is discarded, the slot goes LOST and the integrity tail
  never asks for reacquisition. The slot stays LOST until software restarts it (`doc/design_review.rst`).
- A handoff that waits out its slot's 32-sample generation block keeps its restart offered, and
  `bk_corr` takes no commit while a restart is offered, so commits to every slot wait up to 32
  samples behind it. Restarts offered back to back step a slot's generation once for every two,
  because a restart taken right after a step replaces the stepping one.
- A partly blocked dump that lies just under `POWER_DROP` enters the running means and raises the
  mean deviation, which can hide the fully blocked dump after it. `top_track blockage_short` goes
  invalid one dump late for this reason, and `integ_blockage` misses slot 47 of 56 by one dump.
  Two changes to the rule were tried in the model, and both gave 1.4 to 2.2 false flags per 10,000
  clean dumps at 40 dB-Hz against the target of under 1 (`doc/integrity.rst`, Limits).
- The power tests start again at every change of integration and wait `2**DEV_SHIFT` dumps, so a
  slot that has just switched to 20 periods is judged by the phase-lock average alone for 32 long
  dumps (640 ms on a 1 ms code). The 20-period recovery tests load a `DEV_SHIFT` of 1 to reach
  LOST within CI.
- The job queue proof holds five of its thirteen properties (software order, no cancelled handoff,
  handoff to the target, cancel and handoff recorded) to depth 30 only, which holds one job with its
  handoff but not two jobs that both hand off. The lane entry proof is bounded (depth 40 for
  restarts and updates, 25 for commits), and the pair commit property runs in simulation only
  (`formal/README.rst`).
- The pair test passes on the netlist only through the four-state simulator's replay of the
  stimulus recorded from the RTL. Verilator ran out of memory converting the 520,000-cell netlist,
  so no cocotb test runs on a netlist directly.
- A RAM whose controls never become known is flagged only on the four-state simulator. Verilator
  keeps two states, so `ram controls_unknown_after_reset` fails there and is listed as a known
  failure, and `make test-4state BENCH=ram` runs it.
- A master that finds secondary-code sync on the short test code loses most of its next dump,
  because the update that turns the wipe on applies 256 samples into a 635-sample dump. On a 1 ms
  code this is 1.3% of the dump.
- Merged ingress events are not counted in `EVENT_DROP_COUNT` (the run counters and
  `WINDOW_STATUS` count them). A waiting gap or blank event holds back a window event behind it on
  the ingress port, and one that waits in its skid entry of the event queue is no longer merged
  with the next run (`doc/ingress.rst`, `doc/integrity.rst`).
- The event order between sources is free beyond the same-cycle rule, so the top-level event checks
  hold each source to its own order. Parity flips at the top cover the code RAM and the active and
  shadow configuration tables; the state, update and restart tables are flipped in the bk_corr bench
  only.
- The top-level benches load a default PLL set into which `PLL_K1` takes a3 times w0 where the loop
  specification's worked example gives b3 times w0 (`dv/benches/top_chain/chain_env.py`). The
  tests that measure pull-in (`loop_pullin_sweep`, `slip_limit`, `pull_in_doppler`) load the
  specification's own sets.
- The named test of planted faults M003, M014, M017, M019, M020, M022, M023 and M025 was changed
  after their first run, because the broad test drawn with them did not reach their line. M022 was
  changed again when commits that a visit holds made the pair test miss it. M007 and M015 are
  proved equivalent (`dv/mutants/equivalent.txt`).

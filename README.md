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
                                          |                        |
                                          v                        v
               bk_code <---------------> bk_corr (4 lanes x 28)   bk_snap (capture, replay)
               (code RAMs, Gold LFSRs,    | dumps     ^ updates,   |
                chip windows)             v           | restarts   v
                                        bk_loop -> bk_lock -> bk_integ      bk_acq (512-PE chain)
                                          (one in-order chain)  |  \           |
                                          | epoch snapshots     |   reacq ---> bk_acqq (queue, tests,
                                          v                     v               handoff -> bk_corr)
                                        bk_meas ----------> bk_host (AXI4-Lite, DMA rings, irq) -> AXI4
```

## Features

- Ingress (`bk_fe`): elastic FIFO across the clock boundary with gap fill and re-centering, the
  frame timer and 48-bit sample index, DC removal, pulse blanking, amplitude histograms, stuck-bit,
  gap and overflow detection.
- Tracking (`bk_code`, `bk_corr`): four lanes of 28 slots with carrier, code and relative NCOs,
  early, prompt and late accumulators, memory and Gold codes, BOC(1,1), secondary codes, shadowed
  single and pair commits, loop update and restart entries checked by generation, and parity on
  every table word with recovery that needs no software.
- Loop processor (`bk_loop`): pipelined CORDIC, Costas, data-insensitive FLL, DLL and differenced
  discriminators, FLL-assisted third-order PLL, carrier-aided DLL and the slave's relative loop,
  with eight software-loaded coefficient sets.
- Lock detection and integrity (`bk_lock`, `bk_integ`): phase-lock indicator, C/N0, bit and
  secondary-code sync, symbol packets, channel and slave state machines, slip detection by
  innovation, power and the between-band check, re-seed, reacquisition and a 64-entry event queue.
- Acquisition (`bk_snap`, `bk_acq`, `bk_acqq`): 16 ms capture wiped at the input rate, replay with
  a Doppler wipe per pass, a systolic chain of 512 PEs carrying the best and runner-up, and the job
  queue with threshold and ratio tests and handoff to the lanes.
- Measurement records (`bk_meas`), the DMA engine with three rings (`bk_host_dma`) and the AXI4-Lite
  register block (`bk_host_regs`) with the software header `include/bk_regs.h`.
- Unit boundaries for layout one unit at a time: registered readies and outputs, a registered reset
  stage in every unit, and port budgets that add up to one period (`doc/timing.rst`).

The specifications are in `doc/` (`architecture.rst` first, `interface.rst` for everything seen at
the ports and registers), the test plan in `doc/testplan.rst`, the review findings in
`doc/design_review.rst`, and the tool behind each make target in `tools/README.rst`.

## Measured results

Figures from seed 1 on the test build (4 slots per lane) unless the row says otherwise. Each row
gives the commit that measured it. Rows at a commit before `75f300f` were measured before the
units were retimed for the clock, so their figures are stale. The tests of `make test` named there
still check their targets in CI, but the long tests (`make test-long`) were not run on the present
RTL.

| Target or feature | Figure | Commit | Measured by |
| --- | --- | --- | --- |
| Relative phase within 0.02 cycle RMS (45 dB-Hz, 2 m baseline turning at 30 degrees per second, 1 ms, 1,000 dumps), loop bench | 0.0059 cycle RMS, worst 0.0161 cycle, over 1,000 dumps | `742c207` | `make test BENCH=loop TESTCASE=loop_rel_phase_accuracy` |
| The same end to end, short code at 60.1 dB-Hz (the energy per dump of 45 dB-Hz at 1 ms) | 0.0104 cycle RMS, largest error 0.0168 cycle, over 1,080 dumps after TRACK; pair on the record ring 0.0055 cycle RMS over 129 records | `d98ba82`, earlier RTL | `make test-long BENCH=top_track TESTCASE=relative_phase_long`, `make test-long BENCH=top_chain TESTCASE=pair_track` |
| Pull-in from 100 Hz off at -5, +2.46 and +5 kHz, both bands, 1 ms and 31.04 us dumps | 12 of 12 masters of the CI sweep in TRACK after 118 to 132 dumps (limit 250) with a mean Costas error of 2.8 to 4.2 degrees at 1 ms, after 10 to 46 dumps (limit 100) with 1.7 to 2.6 degrees at 31.04 us; end to end an L1 master at -5 kHz in TRACK after 10 dumps | `742c207`; end to end `d98ba82` | `make test BENCH=loop TESTCASE=loop_pullin_sweep`, `make test BENCH=top_track TESTCASE=pull_in_doppler` |
| CORDIC phase error within 1/4096 cycle (16 units of 2^-16 cycle) | worst 1.94 units | `742c207` | `make test BENCH=loop TESTCASE=loop_cordic_accuracy` |
| Every NCO update within 256 samples of its dump, all 112 slots dumping on one sample | worst chain latency 1,892 cycles, 5,301 of 7,168 to spare, no late update; at the test size worst 356 cycles of 4,096 | `d98ba82`, earlier RTL | `make test BENCH=top_full TESTCASE=update_latency_short`, `make test BENCH=top_chain TESTCASE=update_latency` |
| 99% of slips of one cycle or more flagged within two epochs, fewer than one false flag per 10,000 clean dumps, 40 dB-Hz | 149 of 149 flagged within two epochs (100%); 0 false flags in 10,527 clean dumps | `742c207` | `make test BENCH=integ TESTCASE=integ_slip_rate` |
| After a 50 ms blockage the slave is invalid at its first degraded dump and re-locks within 30 dumps (45 dB-Hz) | 55 of 56 slaves invalid at their first degraded dump (slot 47 one dump late, listed below), valid again 12 to 16 dumps after the blockage; end to end back in TRACK at the 7th clear dump at seed 1 and the 14th at seed 11 | `742c207`; end to end `d98ba82` | `make test BENCH=integ TESTCASE=integ_blockage`, `make test-long BENCH=top_chain TESTCASE=slave_relock SEED=1` |
| Each acquisition pass within 1,024 cycles beyond its replayed samples; 2,046 hypotheses, 21 bins, 4 ms under 1.5 million cycles (512 PEs) | 590 cycles after a 510-hypothesis pass, 592 after a 512-hypothesis pass; the search 1,461,270 cycles, every bin equal to the exhaustive model | `742c207`; the search `433b39f`, earlier RTL | `make test BENCH=acq_product TESTCASE=acq_product_pass`, `make test-long BENCH=acq_product TESTCASE=acq_target_search` |
| Acquisition, handoff and recovery without software | handoff master in TRACK 12,799 samples after the restart, slave 17,279; a master shaded to LOST back in TRACK 12,799 samples after its reacquisition's restart; the same winner at IF 0, +2.5, -2.5 and +4.5 MHz | `d98ba82`, earlier RTL | `make test BENCH=top_acq TESTCASE=acq_handoff_memory` (and `recovery_master_lost`), `make test-long BENCH=top_acq TESTCASE=acq_capture_if` |
| Parity error on a pending restart entry, and on a state word's generation, of a tracking master | LOST with reason 7, reacquired and back in TRACK (restart entry: master at sample 47,226, slave 51,706; state word: master 50,071, slave 54,746), every dump, update, record and event equal to the model | `ecb7c91`, `77819a3`, earlier RTL | `make test BENCH=top_acq TESTCASE=restart_parity_recovery` (and `state_generation_recovery`) |
| Clock 572.88 MHz at the slow corner, full size, under the port loads and drivers | met with 37.0 ps to spare by the synthesis estimate of the whole design; no path inside a unit below zero in the units' figures; 1,044,507 cells, 266,538 registers, 287 macros | `75f300f` | `make synth` |
| Layout of each unit alone under the port budgets, loads and drivers, WC and BC | all fourteen tops (every unit, `bk_acq` at 64 PEs, `bk_corr_lane` and the whole `bk_corr` at 4 slots per lane) close at WC and BC with every net routed, no router or antenna violation and the specified clocks and port delays; the closest are `bk_corr_lane` at WC setup (14.0 ps) and `bk_lock` at BC hold (9.1 ps); every routed netlist proved equal to its RTL; `bk_top` is wiring (`doc/timing.rst`, Layout) | `75f300f` | `make pnr` (its gate-level part failed there on four-state assertions, mended at `bc3365a`, see the gate row) |
| Gate level, test-size netlist | reset from unknown state passes (2,000 cycles, no unknown control output); the pair test replayed on the RTL and on the netlist passes (5 pair dumps equal to the model, 77 handshakes in step; 556,062 cells) | `bc3365a` | `make gate` |
| Line and branch coverage, 90% each, and every cover point, over the CI tests | lines 6,717 of 6,786 (99.0%), branches 2,630 of 2,701 (97.4%), 87 of 87 cover points reached | `14941b9` | `make coverage` |
| CI within half an hour on 8 cores and under 9,000 s of processor time | 844 s and 5,662 s of processor time on 8 cores with an empty HOME and nothing else running: lint 14 s (15 s of processor time), elaboration 2 s (2 s), tests 545 s (4,314 s; 238 passed and the 3 listed expected failures), proofs and their four-state checkers 192 s (363 s) beside the planted faults 274 s (960 s; 28 killed, 2 equivalent), coverage report 4 s (4 s) | `14941b9` | `.ci/run` |

## Known issues

Failing tests stay in the suite and are listed in `dv/known_issues.txt`, where `make test` reports
them as expected failures.

- The long tests (`make test-long`), the four-state runs of every bench (`make test-4state`) and the measured figures of the results table other than synthesis and layout were not run again after the units were retimed for the clock; `make test-4state` ran for `loop` only, and passed.
- Layout counts the core ports from the clock at one register of the unit, the first by name, so that register's skew to the rest moves every port's share by tens of picoseconds (`doc/timing.rst`, Clocks of the port delays).
- `integ_blockage` misses one slave of 56 (slot 47) at its first blocked dump, and `top_track blockage_short` goes invalid one dump late (`doc/integrity.rst`, Limits).
- The power tests wait `2**DEV_SHIFT` dumps after a restart or a change of integration (32 long dumps after a switch to 20 periods) and pass noise once a slot's means have learnt it. In that time a slot is judged by its phase-lock average alone, and a master or single that leaves TRACK on it comes back only if that average climbs over `PLI_LOCK` before `LOSS_DUMPS` bad dumps in a row, which takes four clean dumps from the bottom with `PLI_SHIFT` 1 and 36 with the default 4 (`doc/integrity.rst`, Limits).
- A handoff that waits out its slot's 32-sample generation block holds every commit for up to 32 samples, and restarts offered back to back step a generation once for every two (`doc/tracking.rst`, Restarts).
- A parity error on the pending restart entry of an idle slot drops its start, which the `STATE_PARITY` event reports, and the slot stays idle until software starts it again (`doc/tracking.rst`, Dropped restarts).
- Reacquisition covers slot code rates up to 0x33333333 (0.2 chip per sample), so a LOST master or single with a faster code is not recovered by hardware and must be restarted by software (`doc/acquisition.rst`, Reacquisition jobs).
- The job queue proof holds five of its properties to depth 30 only, which no longer reaches a handoff's restart notice, and the lane entry proof is bounded (`formal/README.rst`).
- The pair test runs on the netlist only as a four-state replay of the stimulus recorded from the RTL (`doc/timing.rst`, Gate level).
- A RAM whose controls never become known is flagged only by the four-state simulator, so `ram controls_unknown_after_reset` is a listed failure on Verilator (`tools/README.rst`, Four-state runs).
- A master that finds secondary-code sync on the short test code loses most of its next dump, 1.3% of a dump on a 1 ms code (`doc/testplan.rst`, Top level: events, interrupts, corner cases and run-time modes).
- Merged ingress events are not counted in `EVENT_DROP_COUNT`, and a waiting gap or blank event holds back a window event (`doc/ingress.rst`, Known weaknesses).
- The event order between sources is free beyond the same-cycle rule, so the top-level checks hold each source to its own order (`doc/integrity.rst`, Events).
- No test carries the handoff's start sample into bit 24, and a flipped slave restart mark is neither modelled nor tested (`doc/testplan.rst`, Known gaps).
- The named tests of planted faults M003, M014, M017, M019, M020, M023, M025 and M032 were changed after their first run, M008 and M022 left the table with their lines (M032 and M033 were drawn in their place), and M007 and M015 are proved equivalent (`dv/README.rst`, Planted faults).

## Running

```
make lint         # Verilator -Wall and slang, product and test builds
make elab         # synthesis elaboration: no latch, loop, undriven or multiply driven net
make test         # every bench without the long tests; CI runs this
make test TESTCASE=loop_rel_phase_accuracy SEED=3
make test BENCH=corr
make test-long    # also the long tests of doc/testplan.rst
make formal       # the proofs of formal/ and their checkers
make mutants      # the planted faults of dv/mutants/table.tsv, each on a copy of rtl/
make coverage     # line, branch and cover-point coverage of every bench
```

A release also runs `make synth` (full-size synthesis timed at the slow corner) and `make pnr`. The
whole design is about a million cells, so `make pnr` lays it out unit by unit, each unit alone as its
own top, checked at both corners against the specified clocks and port delays. Every unit is laid
out whole at the product size but for `bk_corr`, which is laid out as one product-size lane
(`bk_corr_lane`) and whole at 4 slots per lane, and `bk_acq`, laid out with 64 of its 512 PEs.
`bk_code` is also laid out alone. `make pnr` then proves each routed netlist equal to its RTL and
runs the test-size netlist from unknown state and the pair test replayed on it, and fails if any of
these fails. `make layout`, `make equiv` and `make gate` run those parts alone (`doc/timing.rst`,
Layout). CI runs `.ci/run`, which installs its packages and calls `make lint`, `make elab`,
`make test COVERAGE=1`, the proofs and the planted faults side by side, and `make coverage-report`.

Scenarios come from the model package, for example:

```
PYTHONPATH=dv python -m bk_model scenario --baseline 2.0 --yaw-rate 30 --cn0 45 --blockage 50ms --out build/scenario
```

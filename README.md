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
  bit, and events and interrupt bits for gaps, overflow, underflow, blanking, stuck bits and the
  end of each window.
- Tracking (`bk_code`, `bk_corr`): four lanes of 28 slots, carrier, code and relative NCOs, early,
  prompt and late accumulators, memory codes (14 of 4,096 chips per lane, with parity) and Gold
  generators, BOC(1,1), secondary codes, shadowed configuration with single and pair commits, loop
  update and restart entries with generation checks, epoch snapshots.
- Loop processor (`bk_loop`): pipelined CORDIC, Costas, data-insensitive FLL, DLL and differenced
  discriminators, FLL-assisted third-order PLL, carrier-aided DLL and second-order relative loop,
  eight software-loaded coefficient sets.
- Lock detection and integrity (`bk_lock`, `bk_integ`): phase-lock indicator, C/N0 with a
  low-SNR correction table, bit and secondary-code sync, symbol packets, channel and slave state
  machines, slip detection with power tests scaled by each slot's own noise spread, re-seed, the
  between-band check, parity recovery, the update writer and a 64-entry event queue.
- Acquisition (`bk_snap`, `bk_acq`, `bk_acqq`): 16 ms capture with replay and per-pass Doppler wipe,
  the systolic chain of 512 PEs carrying the best and runner-up, the job queue with reacquisition,
  threshold and ratio tests and handoff to the lanes.
- Measurement records (`bk_meas`) and the DMA engine (`bk_host_dma`) with three rings.
- AXI4-Lite register block (`bk_host_regs`) with the map of `doc/interface.rst` and the software
  header `include/bk_regs.h`.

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
`make test COVERAGE=1` (every bench once, built with coverage), `make formal`, `make mutants` and
`make coverage-report`. On 8 cores the steps took about 70 minutes in all, against an aim of half
an hour: the test step 48 minutes (measured before idle workers could take waiting tests), the
proofs 4 and the planted faults 14 (those two side by side), lint, elaboration and the report a
minute.
The tools behind each target are listed in `tools/README.rst`.

A release also passes these, which run outside CI (`doc/timing.rst`):

```
make synth        # full-size synthesis of every unit at the slow corner
make pnr          # layout of each unit alone (PNR_UNITS), routed and timed at WC and BC
make equiv        # equivalence of each routed netlist with its RTL
make gate         # the test-size netlist from unknown state, and one pair test on it
```

Scenarios come from the model package, for example:

```
PYTHONPATH=dv python -m bk_model scenario --baseline 2.0 --yaw-rate 30 --cn0 45 --blockage 50ms --out build/scenario
```

## Measured results

Figures from seed 1 on the test build (4 slots per lane) unless the row says otherwise. Every row
was measured on the present design unless it says otherwise.

| Target | Figure | Measured by |
| --- | --- | --- |
| Relative phase within 0.02 cycle RMS (45 dB-Hz, 2 m baseline at 30 degrees per second, 1 ms, 1,000 dumps), loop processor bench | 0.0059 cycle RMS | `make test BENCH=loop TESTCASE=loop_rel_phase_accuracy` |
| The same end to end at the top level, short code, records from the ring | 0.0058 cycle RMS over 129 records (fewer than the 1,000 dumps of the target) | `make test BENCH=top_chain TESTCASE=pair_track` |
| CORDIC phase error within 1/4096 cycle (16 units of 2^-16 cycle) | worst 1.94 units | `make test BENCH=loop TESTCASE=loop_cordic_accuracy` |
| Every NCO update within 256 samples of its dump, all 112 slots dumping on one sample (product size) | worst chain latency 1,892 cycles, 5,301 of 7,168 cycles to spare, no late update; the short run in CI gives the same worst case from 112 updates | `make test-long BENCH=top_full TESTCASE=update_latency`, `make test BENCH=top_full TESTCASE=update_latency_short` |
| The same at the test size (16 slots) | worst 356 cycles of 4,096, no late update | `make test BENCH=top_chain TESTCASE=update_latency` |
| At least 99% of slips of one cycle or more flagged within two epochs, 40 dB-Hz, default threshold words | 149 of 149 (100%) | `make test BENCH=integ TESTCASE=integ_slip_rate` |
| Fewer than one false flag per 10,000 clean dumps at 40 dB-Hz, default threshold words | 0 in 10,527 dumps | `make test BENCH=integ TESTCASE=integ_slip_rate` |
| The same at 45 dB-Hz (for information) | 0 in 10,861 dumps | `make test-long BENCH=integ TESTCASE=integ_false_flags_45` |
| After a 50 ms blockage at 45 dB-Hz the slave is invalid at its first degraded dump and re-locks within 30 dumps, default threshold words | 55 of 56 slaves invalid at once (slot 47 one dump late), re-locked after 12 to 16 dumps | `make test BENCH=integ TESTCASE=integ_blockage` |
| The same at 40 dB-Hz (for information) | 33 of 56 invalid at once (2 not valid before it), re-locked after 4 to 58 dumps | `make test-long BENCH=integ TESTCASE=integ_blockage_40` |
| The blockage end to end at the top level (1 ms blockage, short code) | invalid one dump late, back in TRACK at the 11th clear dump | `make test BENCH=top_track TESTCASE=blockage_short` |
| Slips end to end at the top level (0.5, 1, 2 and 3 cycles on a tracking pair, 65 dB-Hz) | 4 of 4 flagged within two epochs, no flag in 11 clean epochs | `make test BENCH=top_track TESTCASE=slip_sizes` |
| C/N0 estimate, 30 to 50 dB-Hz at 1 and 20 periods | mean error within 0.84 dB at 1 ms and 0.31 dB at 20 periods | `make test BENCH=integ TESTCASE=integ_cn0_accuracy` |
| Each acquisition pass within 1,024 cycles beyond its replayed samples (512 PEs) | 590 cycles after a 510-hypothesis pass, 592 after a 512-hypothesis pass | `make test BENCH=acq_product TESTCASE=acq_product_pass` |
| 2,046 hypotheses, 21 bins, 4 ms under 1.5 million cycles (512 PEs, Gold code) | 1,461,269 cycles, every bin equal to the exhaustive model | `make test-long BENCH=acq_product TESTCASE=acq_target_search` |
| Acquisition and handoff end to end (memory and Gold codes) | master in TRACK 12,799 and 12,800 samples after the restart, slave 17,279 and 20,480 | `make test BENCH=top_acq TESTCASE=acq_handoff_memory` (and `acq_handoff_gold`) |
| Recovery without software (master shaded to LOST while its slave has signal) | master back in TRACK 12,799 samples after the reacquisition's restart, slave 17,279, no register write | `make test BENCH=top_acq TESTCASE=recovery_master_lost` |
| Clock 572.88 MHz at the slow corner, full size, every unit | missed by 23 ps on the synthesis estimate of the layout (a divider step in the job queue's builder); before buffering the worst path misses by 1,462 ps; figures of five units are from older RTL | `make synth` |
| Layout of each unit alone at 572.88 MHz, WC and BC | `bk_fe`, `bk_host_dma`, `bk_host_regs`, `bk_snap`, one full `bk_corr` lane and a 64-PE `bk_acq` segment routed with no DRC and no negative slack, each proved equal to its RTL; `bk_acqq`, `bk_meas`, `bk_loop` and `bk_lock` do not close; `bk_integ`, `bk_code` and `bk_top` not laid out (`doc/timing.rst`) | `make pnr`, `make equiv` |
| Line and branch coverage, 90% each, over every bench that CI runs | lines 6,026 of 6,089 (99.0%), branches 2,412 of 2,483 (97.1%); 5 of the test plan's cover points not reached | `make coverage` |

## Known issues

Failing tests stay in the suite and are listed in `dv/known_issues.txt`, where `make test` reports
them as expected failures. This is not yet release 1.0: the layout runs, the clock at full size, five
unreached cover points and the reacquisition re-request below stand in the way.

- A passing reacquisition hands off, but the slot stays LOST until the restart applies, and a LOST
  dump in that window can ask again once `REACQ_DELAY` has passed. The second job's handoff then
  restarts the slot during its pull-in. `doc/interface.rst` says a slot is asked for again only
  after a failed or cancelled job, while `doc/integrity.rst`, the model and the RTL ask again on any
  LOST dump. `top_acq recovery_long_integration` (a long test) fails on it, and
  `recovery_master_lost` passes only because its window did not open.
- The blockage target is missed by one slave of 56 at 45 dB-Hz (`integ_blockage`, slot 47 valid at
  its first blocked dump). At the top level `blockage_short` goes invalid one dump late, because a
  partly blocked dump just under `POWER_DROP` enters the running means and hides the fully blocked
  dump after it (`doc/integrity.rst`, Limits).
- `top_acq recovery_setting_satellite` ends its run before the sixth software job has written its
  record, since the master now goes LOST 640 samples earlier. Every record, choice and retry up to
  that point matches the model. The run is too short, not the design.
- `slave_relock` (a long test) reached its one-hour limit on a loaded machine with no result, and
  `nav_secondary_128` (long) has never run to completion. `blockage_short` and `nav_secondary_10`
  cover the same rules in CI.
- The between-band check flagging both slaves of a satellite is tested in the integ bench only. At
  the top level the check is shown not to flag a healthy band (`band_check_slip`,
  `band_check_coast`).
- A replaced restart keeps the pending restart's generation, so restart writes no longer alias.
  Sixteen restarts of one slot that are all applied within 256 samples would still alias, which
  the interface specification forbids software to do but the hardware does not refuse. This
  change to the restart rule has not been through a design review of its own.
- Five of the test plan's cover points are not reached: no test takes a slave to LOST (a
  secondary-antenna blockage of over 100 dumps while its master tracks), nor degrades a slave while
  it is in SEED with its master in TRACK. `make coverage` lists them as known issues.
- Layout: `bk_acqq` ends with 2 router DRC violations, `bk_meas` misses hold (ports that feed
  macros), and `bk_loop` and `bk_lock` end with over 1,000 DRC violations from congestion whose
  cause is not found. `bk_integ` and `bk_code` have not been laid out, nor the shared blocks of
  `bk_corr` or `bk_top` whole. The synthesis figures of `bk_fe`, `bk_host_regs`, `bk_integ`,
  `bk_lock` and `bk_loop` and the layouts of `bk_fe`, `bk_host_dma` and `bk_host_regs` predate
  their last RTL changes.
- At full size the clock misses by 23 ps on the synthesis estimate, and the plain path report
  before buffering misses by up to 1,462 ps on high-fanout nets.
- The test-size netlist leaves reset with every control output known, but its pair test reached
  the wall-clock limit with no result.
- The job queue proof proves 7 of 12 properties completely and holds the other 5 to depth 56. The
  lane entry proof is bounded (depth 40 for restarts and updates, 25 for commits), and the pair
  commit property runs in simulation only.
- A master that finds secondary-code sync on the short test code loses most of its next dump,
  because the update that turns the wipe on applies 256 samples into a 635-sample dump. On a 1 ms
  code this is 1.3% of the dump.
- Gap and blank events that start while the previous one of their source still waits are merged
  without a count, and the event-queue proof ties the ingress source off (`doc/ingress.rst`).
- The top-level event checks compare events per type, not their order across sources, and a
  master's state-word parity error is tested in the integ bench only.
- The named test of planted faults M003, M014, M017, M019, M020, M022, M023 and M025 was changed
  after their first run, because the broad test drawn with them did not reach their line. M022 was
  changed again when commits that a visit holds made the pair test miss it. M007 and M015 are
  proved equivalent (`dv/mutants/equivalent.txt`).

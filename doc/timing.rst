Timing
======

The core runs on one clock, ``clk``, at 572.88 MHz (1,745.6 ps), and the
sample port on ``fe_clk`` at 20.46 MHz (48,876 ps). Every path that matters
for speed is inside the ``clk`` domain. We time the design with the ASAP7 kit
at the slow corner (WC) for setup and at both corners (WC and BC) after
layout. Times in this document are in picoseconds. The tools behind each make
target are listed in ``tools/README.rst``.

Constraints
-----------

``syn/constraints.sdc`` holds every constraint, and the same file serves
``bk_top`` and each unit that is laid out as its own top. It finds the ports
by name, so every top gets the same clocks and port delays:

.. list-table::
   :header-rows: 1
   :widths: 35 20 15 15

   * - Ports
     - Clock
     - Maximum delay
     - Minimum delay
   * - ``fe_valid``, ``fe_data`` and ``fe_rst_n``
     - ``fe_clk`` (``fe_clk_ports`` in a unit)
     - 12,000
     - 1,000
   * - every other input and every output
     - ``clk`` (``clk_ports`` in a unit)
     - 500
     - 50

A unit without ``fe_clk`` has only ``clk`` ports, so the ingress flags that
``bk_integ`` takes (``fe_overflow``, for example) and the ingress interrupt
sources of ``bk_host_regs`` are timed as core inputs.

At ``bk_top`` the port delays count from the ideal edge of ``clk`` or
``fe_clk``. A unit laid out alone stands for a block whose ports face the
registers of its neighbours, and those sit behind a clock tree like the
unit's own. Its port delays therefore count from the virtual clocks
``clk_ports`` and ``fe_clk_ports``, which have the periods of ``clk`` and
``fe_clk`` and, as source latency, the arrival of the clock at the unit's
registers. Layout keeps that latency equal to the tree that it builds, at
every step from the floorplan on, and writes it into each stage's SDC as
``set_clock_latency -source`` with an early value (the soonest arrival, used
for hold) and a late one (used for setup). In ``bk_acqq``, for example, these
came to 100.8 ps and 191.2 ps. We made this change because an input that
launched 50 ps after the ideal edge reached sinks whose clock arrived some
400 ps later, and hold repair then had to fill that gap with buffers:
``bk_integ`` missed hold on 6,698 port-fed endpoints, by up to 316 ps, and
``bk_meas`` took 10,065 hold buffers. The minimum and maximum delays are the
same as at ``bk_top``, and nothing else is relaxed.

Both clocks come from one reference, but every signal that crosses between
them goes through the asynchronous FIFO or a synchronizer wrapper, so the two
clock domains (each with its virtual clock) are declared asynchronous and no
path between them is timed.

There is one exception besides the clock groups. At ``bk_top`` the reset
ports are false paths, because they reach only the reset synchronizers, whose
first stage is allowed to go metastable. A unit laid out alone has the
synchronized reset at its ``rst_n`` port, so there it is timed like any other
input. There are no multicycle paths.

Full-size synthesis
-------------------

``make synth`` builds ``bk_top`` at the product size (28 slots per lane and
512 PEs, every unit) against the WC libraries. Each unit is kept as a module
with its own ports, so the run reports each one, and the netlist keeps the
unit boundaries that the top-level benches watch. Note that ``bk_code`` sits
inside ``bk_corr``, and its figures are not part of the ``bk_corr`` row.

.. list-table:: Full-size synthesis by unit (``make synth`` at commit ``1833595``; cells exclude macros)
   :header-rows: 1
   :widths: 22 14 14 14 36

   * - Unit
     - Cells
     - Registers
     - Area (µm²)
     - Macros
   * - ``bk_fe``
     - 33,053
     - 8,882
     - 5,535
     - none
   * - ``bk_snap``
     - 8,410
     - 2,006
     - 23,257
     - 8 fakeram7_256x256
   * - ``bk_acq`` (512 PEs)
     - 451,221
     - 102,671
     - 67,382
     - 2 fakeregfile_64x64
   * - ``bk_acqq``
     - 22,502
     - 5,256
     - 4,168
     - 4 fakeregfile_64x64
   * - ``bk_code``
     - 16,748
     - 4,295
     - 12,705
     - 28 fakeram7_256x34
   * - ``bk_corr`` (4 lanes of 28 slots)
     - 243,627
     - 75,703
     - 50,937
     - 124 fakeregfile_32x46
   * - ``bk_loop``
     - 34,837
     - 7,678
     - 8,619
     - 42 fakeregfile_32x46
   * - ``bk_lock``
     - 41,670
     - 13,164
     - 15,136
     - 37 fakeregfile_64x64
   * - ``bk_integ``
     - 42,415
     - 9,901
     - 11,490
     - 18 fakeregfile_64x64, 4 fakeregfile_32x46
   * - ``bk_meas``
     - 10,610
     - 3,142
     - 3,338
     - 20 fakeregfile_32x46
   * - ``bk_host_dma``
     - 4,688
     - 1,126
     - 751
     - none
   * - ``bk_host_regs``
     - 36,741
     - 9,313
     - 6,080
     - none
   * - ``bk_top`` glue
     - 245
     - 37
     - 37
     - none
   * - Total
     - 946,767
     - 243,174
     - 209,432
     - 299


Synthesis reports two slacks, and they differ by a lot on this design. The
first is the synthesis estimate of the layout. It counts wire load from the
placed area, a clock tree and the buffers that layout will put on wide nets
and ports. The second is the path report before repair, which takes ideal
clocks and leaves every net as synthesis built it, so an inverter that drives
fifty loads shows a slew of several nanoseconds. Neither is the sign-off
figure; that is the routed timing of each unit below.

.. list-table:: Full-size slack at WC (``make synth``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - At ``cd89380``
     - At ``2b1b07f``
     - At ``1833595``
   * - Slack by the estimate of the layout, ``clk``
     - -35 ps (missed)
     - -79 ps (missed)
     - -85 ps (missed)
   * - Worst slack before repair
     - -1,462.2 ps
     - -1,536.5 ps
     - -1,824.9 ps
   * - Total negative slack before repair
     - -622,433 ps
     - -437,980 ps
     - -708,151 ps

``make synth`` fails on its own check in all three runs. The first was made with
the fixes of the table below down to the row of ``bk_host_dma``, but for the
carry select of the ``bk_lock`` row, and the second with all of them. Each
also carried one of two rewrites of the PE's coherent sum, which are
described after the table and have both been taken out again. Before these
fixes the same check missed by 28 ps in the handoff's trial subtraction
(``u_handoff.samples_per_period`` to ``u_handoff.trial``).

The first run is the better of the two. Its latest path runs inside
``bk_acqq`` from the read port of the reacquisition request words
(``u_requests.u_request_words``) to the job register of the builder
(``u_build.job``), and none of the fixes below touches it. The second run
missed by 79 ps, with its latest path inside the head of ``bk_acq``
(``u_head.plan_left`` to ``u_head.segment_length``). Its rewrite of the PE
added 68,000 cells to ``bk_acq`` (532,309 against 464,353), and the wire load
of the estimate grows with the placed area. The third run is of the
final RTL: the second run's without that rewrite, with the capture wipe, the
ingress counters, the request window of the job queue and the register files
built from 64-word macros. It missed by 85 ps with its latest path again in
the head of ``bk_acq`` (``u_head.plan_left`` to ``u_head.segment_length``).
A run of the same RTL before the register files changed macros missed by
88 ps in the integrity tail's parity counter (``u_tail.state`` to
``u_tail.parity_count``), a path that no change of this series touched, so
the estimate moves by tens of picoseconds between runs of nearly the same
design. The table by unit above is from the third run. After two attempts
the miss stands, and every unit's own layout closes at both corners
(Layout, below).

The estimate of the whole design reads about 30 ps worse than the figures
that the same run gives each unit. In the earlier runs the handoff's trial
subtraction had 4.8 ps to spare in its unit's figures and missed by 28 ps in
the whole, and the between-band check missed by 9.9 ps and by 38 ps. A path
therefore needs some 30 ps of slack in its unit's figures before the whole
can pass, and in the second run several paths of ``bk_acqq``,
``bk_host_dma``, ``bk_integ``, ``bk_lock``, ``bk_loop`` and ``bk_meas`` have
less. The register paths with negative slack in the units' figures of the
second run are these:

.. list-table:: Register paths behind the clock in the units' estimates (``make synth`` at ``2b1b07f``)
   :header-rows: 1
   :widths: 60 20

   * - Path
     - Slack (ps)
   * - ``u_corr`` ``commit_ready`` into the queue's ``commit_taken`` (``bk_top`` glue)
     - -28.9
   * - Synchronized core reset into the ``rst_n`` port of ``bk_integ`` (``bk_top`` glue)
     - -23.0
   * - Stage 5 code index of lane 0 into the ``lane_addr`` port of ``bk_code``
     - -1.7
   * - ``bk_acq`` head state into ``u_head.plan_freq``
     - -0.7

Where such a path crosses a unit boundary, the estimate splits it between two
port budgets, so these figures are rougher than those inside a unit. The
commit path figure is of the RTL before the path was redesigned, and it
has not been measured again. ``commit_ready`` was formed in
``bk_corr_config`` from the offered restart and the commit's slot and ANDed
with ``commit_valid`` in the glue into the queue's cancel logic. The queue now
takes commits and restarts from registered notices of ``bk_corr`` and decides
on its handoff in a cycle of its own while ``bk_corr`` takes no commit, so
``commit_ready`` goes to the host alone (see the acquisition specification,
Handoff). The reset
path is the fan-out of the synchronized reset to the units, which layout
buffers.

Registered outputs still miss their port budget in most units, by up to 37 ps
(the event output of ``bk_corr``, 43 ps before it lost its reset). Each of
these paths is a flop and the cell that drives the port, so no logic in
front of the flop can shorten it, and each is the first half of a crossing
path that the whole design times in one piece.

The path report before repair is led by one bit of lane 0's stage 9 visit
register, which also reaches the event merge (``u_events.drop_step``) and
another lane's retire FIFO, so synthesis has merged equal registers of the
lanes. One small inverter then drives 50 loads (263 fF). Layout buffers such
a net, and within one lane it is timed below. The full-size design as a whole
has not been laid out, so this net has not been seen buffered at full size.


Paths fixed in the RTL
----------------------

Most fixes below keep the cycle behaviour that the benches and the model
check. Two of the earlier ones add cycles to a multi-cycle step whose length
the specification does not give. Those that move a visible signal by a cycle
(an interrupt bit, a counter) come with the new timing in the interface and
integrity specifications. The before-repair figures of the first two rows are
from the earlier full-size report, which did not yet contain ``bk_snap`` and
``bk_acq``. The other figures are from full-size runs of ``make synth`` with
every unit, each before its fix, either by the estimate of the whole design
or in the units' figures.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Unit
     - Path
     - Fix
   * - ``bk_lock``
     - Symbol RAM read address, -539 ps before repair. The address (slot
       times 12 plus bank and word) was summed in the read cycle and drove
       11 macros.
     - ``bk_lock_nav`` loads a read address register with the bank's first
       word when a packet is taken and counts it up per word. The write
       address, data and enable were already registered.
   * - ``bk_lock``
     - Lock pipeline stage 5, -92 ps before repair. The PLI and magnitude
       means shifted a difference by a threshold field and then added.
     - The shifts move to stage 4, so stage 5 only adds.
   * - ``bk_acqq``
     - Request search, the latest path of the estimate (-47 ps). Every slot
       number was compared with the last slot served before two priority
       picks.
     - The slots after the last one served are kept as a registered mask.
   * - ``bk_corr``
     - Slave snapshot high word in stage 8, -33 ps by the estimate. A
       three-input 32-bit sum.
     - Both halves of the sum are formed in stage 7, and stage 8 only adds
       the low carry.
   * - ``bk_acqq``
     - Period division of a reacquisition job (``u_build.state`` to
       ``u_build.remainder``), the latest path of the estimate (-23 ps). A
       33-bit compare and subtract and the remainder select in one cycle.
     - The trial subtraction is registered and its borrow selects the new
       remainder in the next cycle. Each of the 16 steps takes two cycles, so
       building a reacquisition job takes 16 cycles more.
   * - ``bk_integ``
     - Between-band check, the latest path of the estimate (-38 ps,
       ``u_band.product_index`` to ``u_band.low_carry``). A byte shift of
       the partial product in front of the 32-bit low add.
     - The shifted partial product is registered in a state of its own, so
       each checked entry takes 8 cycles more.
   * - ``bk_acqq``
     - Handoff remainder loop (``u_handoff.samples_per_period`` to
       ``u_handoff.trial``), the latest path of the estimate (-28 ps). A
       33-bit trial subtraction between two registers.
     - The step's first cycle registers the low 16 bits of the trial with
       their borrow, and the second forms the high half and selects. A step
       still takes two cycles.
   * - ``bk_integ``, ``bk_top`` glue
     - Parity count into the unit counters of ``bk_host_regs``, -21.4 ps in
       the units' figures. The two counts of ``bk_integ`` were summed at its
       output, and the glue added those of ``bk_corr`` and ``bk_lock``.
     - Both sums are registered, so ``STATE_PARITY_COUNT`` shows a failed
       check up to four cycles after it.
   * - ``bk_integ``
     - Event queue push and drop flags into the interrupt bits of
       ``bk_host_regs``, -25.3 and -10.8 ps in the units' figures.
     - The flags are registered at the output, so ``EVENT`` and
       ``EVENT_DROP`` are set one cycle later than before.
   * - ``bk_integ``
     - Grant of the event queue, which is the ready of five other units
       (``bk_host_dma`` missed by 2.5 ps into its held events). Each
       source's type was compared with the best so far, in a chain of eight.
     - Every pair of sources is compared at once. The grant is unchanged.
   * - ``bk_code``
     - Code parity flags into the lanes, -5.0 ps in the units' figures. The
       parity tree behind the macro read crossed into ``bk_corr``.
     - ``bk_code`` registers the flag, and the lane reads it in S7, where it
       used to register it. No cycle changes.
   * - ``bk_corr``
     - Lane stage 5 into stage 6, -6.0 ps in the units' figures. The
       relative low word is a 32-bit add with its carry.
     - The upper half is formed for both carries of the lower half and
       selected.
   * - ``bk_lock``
     - Row RAM read into lock stage 2, -7.7 ps in the units' figures. The
       magnitude's distance below its mean was a 32-bit compare and
       subtract behind the macro read.
     - The low half is formed in stage 1 and the high half with the
       compare in stage 2, each by carry select over two bytes. No cycle
       changes.
   * - ``bk_host_dma``
     - Event ready into its held events, -2.5 ps in the units' figures.
     - The event's valid flag is a register of its own, and both of its next
       values are formed before the ready arrives.
   * - ``bk_integ``
     - Late-update events of ``bk_corr`` into the per-slot late counts. The
       event's slot picked one of 112 counts, which was incremented in the
       cycle the queue took the event.
     - The event's slot is registered first, so a late count shows the event
       two cycles after the queue takes it instead of one.
   * - ``bk_integ``
     - Failed check of an epoch copy into its count, 12.7 ps to spare in the
       units' figures. The parity tree behind the RAM read drove the enable
       of a 32-bit increment.
     - The failed check is registered and counted in the next cycle.
   * - ``bk_corr``
     - Event output into ``bk_integ``, 43 ps behind its port budget.
     - The output event register has no reset, which makes its flop faster
       (37 ps behind after the fix). It is read only while ``event_valid``
       is high.
   * - ``bk_host_regs``
     - The queue's push ready into the push count, -13.1 ps in the units'
       figures of the first run above, and the decode of a refused push
       into its count, -2.3 ps. Synthesis folded the count enable into the
       increment's carry chain.
     - The handshakes are registered in front of the four host counters, so
       a count changes two cycles after its handshake instead of one.

The PE coherent sum of ``bk_acq`` (-3.1 ps in the units' figures before
these fixes) is not fixed. Adding the negated sample as its complement with
the carry below the sum spread the code chip over every bit of both sums and
put the path 28.3 ps behind in the first run, and forming the high part from
precomputed neighbours cost the 68,000 cells that made the second run worse.
Both were taken out.

The remaining groups of the earlier before-repair report had buffering as
their planned fix, and each of them now closes in a layout below. The stage
9 select of a lane is timed in the layout of ``bk_corr_lane`` and the CORDIC
sign in that of ``bk_loop``. The stale update flags of the configuration
block and the dump FIFO pop sit in the blocks that ``bk_corr`` shares
between the lanes, which only the whole ``bk_corr`` contains. That layout is
at the test size of 4 slots per lane, so these two paths have not been laid
out with the 28 slots per lane of the product, where the slot numbers that
the configuration block compares are wider.


Layout
------

The full design has about 930,000 cells, far past the 40,000 cells that a
whole-block run is meant for, so ``make pnr`` lays it out unit by unit. A
whole-design run was not tried. Each unit is synthesized alone and run
through the stock flow as its own top, from one ``syn/config.mk`` (with
``UNIT`` naming the top) and the one SDC above. A run passes when every net
is routed, the router leaves no DRC or antenna violation, and neither corner
has negative setup or hold slack. The check reads the flow's metrics, its
per-corner slack report and an open-net count on the final layout, and a
missing file or section fails the unit.

Each row of the table is one run of ``make pnr PNR_UNITS=<top>`` and one of
``make equiv PNR_UNITS=<top>`` on the netlist that it routed, with ``<top>``
the top in the first column. Cells are the standard cells of the final
layout with tap cells and without fill, area is theirs (the macros are
counted apart), and slack is the worst over the unit's paths in
picoseconds. Violations are those that the router left, and the last column
names the commit whose RTL, constraints and settings the run used. The runs
at ``2c47fdd`` went through the same scripts that ``make pnr`` and
``make equiv`` call (``tools/pnr.sh`` and ``tools/equiv.sh``), into a
build folder of their own, so that the earlier results stayed in place
while they ran.

.. list-table:: Routed units (``make pnr PNR_UNITS=<top>``, ``make equiv PNR_UNITS=<top>``)
   :header-rows: 1
   :widths: 16 8 8 6 7 7 7 7 9 9 8

   * - Top
     - Cells
     - Area (µm²)
     - Macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Router violations
     - Equivalence
     - Commit
   * - ``bk_fe``
     - 38,443
     - 5,914
     - 0
     - 90.8
     - 58.6
     - 376.7
     - 22.4
     - 0
     - equal
     - ``ebc3995``
   * - ``bk_host_dma``
     - 7,704
     - 959
     - 0
     - 148.3
     - 19.5
     - 641.6
     - 40.8
     - 0
     - equal
     - ``2c47fdd``
   * - ``bk_host_regs``
     - 62,363
     - 7,925
     - 0
     - 335.5
     - 45.4
     - 690.4
     - 15.5
     - 0
     - equal
     - ``2c47fdd``
   * - ``bk_snap``
     - 16,567
     - 1,671
     - 8
     - 194.2
     - 67.1
     - 528.6
     - 15.6
     - 0
     - equal
     - ``ebc3995``
   * - ``bk_meas``
     - 20,906
     - 2,368
     - 20
     - 201.7
     - 26.3
     - 657.7
     - 10.2
     - 0
     - equal
     - ``9b0227c``
   * - ``bk_acqq``
     - 28,515
     - 3,644
     - 4
     - 135.0
     - 22.7
     - 680.2
     - 19.6
     - 0
     - equal
     - ``5ca8feb``
   * - ``bk_loop``
     - 51,243
     - 6,034
     - 42
     - 260.3
     - 46.1
     - 706.3
     - 12.7
     - 0
     - equal
     - ``f428248``
   * - ``bk_lock``
     - 65,981
     - 8,134
     - 37
     - 137.4
     - 33.5
     - 418.2
     - 8.3
     - 0
     - equal
     - ``2c47fdd``
   * - ``bk_integ``
     - 64,714
     - 8,307
     - 22
     - 158.4
     - 41.3
     - 445.8
     - 16.3
     - 0
     - equal
     - ``2c47fdd``
   * - ``bk_code``
     - 30,523
     - 3,069
     - 28
     - 239.2
     - 37.0
     - 470.8
     - 14.0
     - 0
     - equal
     - ``2c47fdd``
   * - ``bk_corr_lane`` (one lane)
     - 77,686
     - 10,972
     - 31
     - 144.8
     - 15.4
     - 566.1
     - 12.6
     - 0
     - equal
     - ``5ca8feb``
   * - ``bk_acq`` (64 PEs)
     - 68,495
     - 9,655
     - 2
     - 112.4
     - 47.0
     - 520.7
     - 17.3
     - 0
     - equal
     - ``f428248``
   * - ``bk_corr`` (4 slots per lane)
     - 313,995
     - 45,725
     - 28
     - 35.6
     - 30.7
     - 305.0
     - 12.8
     - 0
     - equal
     - ``5ca8feb``

Every unit in the table closes: each is routed with no router violation, has
no negative setup or hold slack at WC or BC, and is proved equal to the RTL
of its commit. ``9b0227c`` and ``c79d4c0`` hold the same RTL, constraints and
settings. The merges after them changed the RTL as follows: ``f428248`` that
of ``bk_fe``, ``bk_host_regs``, ``bk_snap``, ``bk_acq`` and ``bk_acqq``,
``ebc3995`` that of ``bk_fe``, and ``2c47fdd`` that of ``bk_acqq``,
``bk_code``, ``bk_corr_lane`` (and so the whole ``bk_corr``),
``bk_host_dma``, ``bk_host_regs``, ``bk_integ`` and ``bk_lock``, with timing
fixes and counter changes. ``5ca8feb`` changed that of ``bk_acqq`` again (the
requests dropped after a restart of their slot and the cancel of a handoff
whose target is touched), and in other units only assertions, which
synthesis does not read. Every row is therefore of the RTL that its unit
has at ``5ca8feb``. Against the earlier runs, ``bk_acqq``, ``bk_loop``,
``bk_lock`` and ``bk_integ`` now close (they left 3, 4, 38 and 324 router
violations), ``bk_meas`` takes far fewer hold buffers, and the whole
``bk_corr`` is laid out for the first time.

Most units are laid out at the product size. ``bk_acq`` is laid out with a
chain of 64 PEs, an eighth of the product chain, together with the full
head, token stages and result file (``VERILOG_TOP_PARAMS = NUM_PE 64`` in
``syn/config.mk``). Each PE only talks to its neighbours, so a longer chain
adds copies of the same paths. ``bk_corr_lane`` is one of the four
identical lanes of ``bk_corr`` (lane 0 with 28 slots), which holds the
lane's state, update, configuration and dump FIFO macros, the shadow tables
and the code window. The whole ``bk_corr`` (four lanes, ``bk_code`` and the
blocks that the lanes share, which are the configuration staging, the dump
arbiter and the event merge) is laid out at the test size of 4 slots per
lane (``VERILOG_TOP_PARAMS = CFG bk_pkg::BK_CFG_TEST``), where most per-slot
tables are flops and only the 28 code macros of ``bk_code`` remain. That run
is the only one that contains the shared blocks. An earlier attempt at the
product size (261,424 cells, 152 macros) was stopped during the clock tree
step.

Register files
~~~~~~~~~~~~~~

Every 1R1W table over 4,096 bits is built from the kit's register-file
macros by ``bk_ram_1r1w_macros``. Earlier, 128-word tables took
``fakeregfile_128x64``, and the router could not close ``bk_acqq``
(3 violations), ``bk_loop`` (4), ``bk_lock`` (38) and ``bk_integ`` (324).
The violations sat at the pin column of these macros, most of them at the
two neighbouring clock pins (``rclk`` and ``wclk``). The macro's M4 rails
end 24 nm behind its pin column, against 72 nm in ``fakeregfile_32x46`` and
``fakeregfile_64x64``. Where the router lands a via on such a pin, the via's
M4 pad reaches into the rails' end-of-line spacing. Wider halos, lower
utilization and an M5 strip over the pin column
(``syn/macro_pin_keepout.tcl``) brought the counts down from over a
thousand but did not close them.

The first fix we tried gave ``rclk`` and ``wclk`` separate nets, with a
buffer cell on each macro's ``wclk`` that synthesis and layout kept. On
``bk_acqq`` that left two spacing violations at the ``rclk`` pin of one
macro, where the router still reached the pin with a via from above and its
M4 pad came within 24 nm of the rail. We took the buffer out again, and the
wrapper no longer picks ``fakeregfile_128x64``. A 128-word table is now two
``fakeregfile_64x64``, or tiles of ``fakeregfile_32x46`` where those take
less area, which have the same ports and read timing. No table changes its
ports, latency or schedule, so no unit RTL and no bench changed, and the
one-port macros were not needed. The wrapper's bench
(``make test BENCH=ram_macros``) checks the new tiling, and the behaviour of
the wrapper is unchanged. The cost is macro area:

.. list-table:: Register-file macros before and after (``make pnr``)
   :header-rows: 1
   :widths: 20 40 40

   * - Top
     - With ``fakeregfile_128x64``
     - Now
   * - ``bk_acqq``
     - 2 macros, 562 µm²
     - 4 ``fakeregfile_64x64``, 936 µm²
   * - ``bk_loop``
     - 10 macros, 2,809 µm²
     - 42 ``fakeregfile_32x46``, 4,290 µm²
   * - ``bk_lock``
     - 19 macros, 5,337 µm²
     - 37 ``fakeregfile_64x64``, 8,661 µm²
   * - ``bk_integ``
     - 9 macros and 4 ``fakeregfile_32x46``, 2,937 µm²
     - 18 ``fakeregfile_64x64`` and 4 ``fakeregfile_32x46``, 4,622 µm²

In ``bk_lock`` the macros are placed by ``syn/macro_edges.tcl`` in columns
at the west and east core edges with their pin faces toward the core, and
the ports keep to the north and south edges. The columns are stacked at a
pitch on a 2.16 µm grid, where the M4 tracks of the pins and the rows line
up, so that every macro has its pins on tracks. The M5 strip over the pin
column is still applied in ``bk_acqq``, ``bk_loop`` and ``bk_lock``.

Hold at the ports
~~~~~~~~~~~~~~~~~

A unit's port delays used to count from the ideal clock edge.
Its inputs then launched 50 ps after that edge, while their sinks sat
behind a clock tree of 200 to 400 ps, so hold repair had to fill the gap.
``bk_integ`` missed hold on 6,698 port-fed endpoints (by up to 316 ps), and
its second run stopped at the buffer limit with hold still missed, while
``bk_meas`` took 10,065 hold buffers. An extra hold repair step after the
clock tree, with a higher buffer limit (``syn/hold_repair.tcl``), ran in
every unit for that reason. The port delays now count from virtual clocks
that follow the unit's own clock tree (see Constraints), with these source
latencies and hold buffers:

.. list-table:: Port clock latency and hold buffers (``make pnr``)
   :header-rows: 1
   :widths: 28 18 18 18

   * - Top
     - Early latency (ps)
     - Late latency (ps)
     - Hold buffers
   * - ``bk_acqq``
     - 100.8
     - 191.2
     - 1,500
   * - ``bk_loop``
     - 128.5
     - 237.0
     - 1,681
   * - ``bk_lock``
     - 175.4
     - 328.3
     - 5,410
   * - ``bk_integ``
     - 141.6
     - 260.2
     - 4,227
   * - ``bk_meas``
     - 99.0
     - 196.9
     - 4,217
   * - ``bk_corr``
     - 269.6
     - 496.9
     - 20,853

The latencies are those that layout wrote into the SDC of the routed
design, and the hold buffers are those that the flow's repair put in after
the clock tree and after global routing. The rows of ``bk_acqq`` and
``bk_corr`` are from their runs at ``5ca8feb`` in the layout table above.
The early latency is the soonest arrival of the clock at the unit's
registers, so a port is still taken to launch from the neighbour's register
nearest the root. In the first runs
with the new port clocks the extra hold step found no hold violation left
in ``bk_acqq``, ``bk_loop`` and ``bk_integ``, so it was removed, and every
run in the table was made without it.
``bk_meas`` now takes 4,217 hold buffers in all, where its earlier passing
run took 10,065 (3,375 in the flow's repair after the clock tree and 6,690
in the extra step), and its worst WC setup slack rose from 15.5 ps to
201.7 ps.

Whole correlator
~~~~~~~~~~~~~~~~

The whole ``bk_corr`` at 4 slots per lane synthesized to 243,378 cells with
78,294 registers and the 28 ``fakeram7_256x34`` of ``bk_code``. It is
placed at 30% utilization with 8 µm halos, and ``make pnr`` took about 14
minutes on 4 cores. Its worst WC setup path runs from the port
``acq_code_restart`` into the code unit's acquisition register
(``u_code.u_acq.following``, 35.6 ps). We also ran a path report between
registers on the routed layout of that run, outside ``make pnr``. Its worst
such path at WC (60.9 ps) runs from the check stage of lane 0 into stage 4
of the same lane. In the earlier run at ``9b0227c`` that path (54.0 ps)
ended in stage 4 of lane 1, where synthesis had merged equal registers of
the lanes. The configuration staging, dump arbiter and event merge meet
timing at both corners. The test size keeps the full pipelines of the four
lanes but not the per-slot macros of the product, so the product-size
``bk_corr`` remains covered only by ``bk_corr_lane`` and ``bk_code``.

``bk_top`` has not been laid out. ``syn/config.mk`` keeps the test size for
a run of it.


Equivalence
-----------

``make equiv`` proves each routed netlist of ``make pnr`` equal to the RTL of
its unit, and the Equivalence column of the layout table above gives each
result. Only a proof passes, and a run that ends without an answer fails.
The reference marks the places where the RTL gives x (a read past the end of
an array, for example), and there the netlist may hold any value. Registers
are compared free, not one to one, because layout may duplicate or resize
them. The macros are compared at their pins. ``bk_fe`` has two clocks, so
its run leaves glitches on clocks and resets unchecked. The synchronizer
wrappers cover those crossings.

A layout that the router left with violations still has a routed netlist,
and it is proved like the others. A run that was stopped before the end of
routing has none.

The references of ``bk_code``, ``bk_host_dma`` (at ``2c47fdd``) and the
whole ``bk_corr`` have no x, so there the netlist had to match the RTL on
every value. Every other proof ran with ``golden_x: dont_care``, because its
reference has at least one x.


Gate level
----------

``make gate`` synthesizes ``bk_top`` at the test size (4 slots per lane, 16
PEs). The units keep their own ports, as in ``make synth``, and so do the
modules that repeat: the correlator and code lanes, the acquisition PEs, the
loop's sum stages and the RAM wrappers. Synthesis writes one module for each
parameter set, so the 16 PEs come out as one module and the RAM wrappers as
18. The four correlator lanes stay four modules, because each has its own
lane number. The netlist then runs without timing on the four-state
simulator, and the run writes the commit it was made from to
``build/gate/netlist_commit.txt``.

The reset check runs with the kit's cell models and our macro models, from
unknown state. The pair test then runs on the netlist as a replay. We first
run ``top_pair::top_pair_dumps`` on the RTL exactly as ``make test`` does,
but with ``TOP_PAIR_STIMULUS`` set, so that the test also writes every input
of ``bk_top`` that changes, with the core cycle of the falling clock edge at
which it sampled it, and the cycle of every AXI4-Lite handshake. A plain
testbench (``dv/gate/bk_top_pair_replay_tb.sv``) drives those inputs into
``bk_top`` on the same cycles, with the test's clocks (2 ns core, 32 ns
sample), and writes what ``u_corr`` takes and gives to a trace file. The
trace holds the frames, commits, restarts, NCO updates, code memory writes,
dumps, the cycles in which ``dump_ready`` is low, and the tap and secondary
tables, as hexadecimal words. ``dv/gate/check_replay.py`` then runs
``check_records`` of ``dv/benches/top_pair/pair_check.py`` on the trace.
The cocotb test calls the same function on what it watched, so both paths
feed the same lane model and apply the same checks. The stimulus comes from
the RTL run, but every expected dump and dump cycle comes from the lane
model.

The testbench does not wait for a ready, so the replay is only valid while
the design answers on the recorded cycles. The checker compares the
AXI4-Lite handshake cycles of the trace with those of the recording and
fails the run where one has moved. These cycles keep the replay in step and
are not a check of the results. An unknown valid or ready bit at ``u_corr``
or at the AXI4-Lite port after reset, and an unknown bit in any traced word,
also fail the check.

The replay runs on the RTL first, from unknown state, and the netlist runs
only if the RTL trace passes. On the RTL trace we also made sure that the
check fails on corrupted copies: a flipped bit in one dump, a dropped dump,
one changed sample in one frame, every dump moved by one cycle, an unknown
bit in a dump, one moved handshake, and a trace without its end. On the
netlist, a copy in which the first XOR cell of each of the four correlator
lanes was made an XNOR failed the check with no pair dump of slot 2. These
were scratch runs and are not part of ``make gate``.

.. list-table:: Gate-level runs (``make gate THREADS=2``, netlist from commit
   ``a66801301be6``, whose RTL is that of ``9c4748a``)
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - Synthesis at the test size
     - 525,241 cells, 152,920 registers, 119,496 µm²
   * - Reset from unknown state (``dv/gate/bk_reset_x_tb.sv``): both
       resets held for 64 core cycles from time zero, then 2,000 core cycles
       watched with idle ports
     - pass, no control output (the AXI4-Lite ready and valid outputs, the
       AXI4 master's valid, last and ready, and ``irq``) unknown in any
       watched cycle
   * - ``top_pair::top_pair_dumps`` on the RTL, recording the stimulus:
       3,500 samples from sample 652, 66,974 core cycles
     - pass, 5 pair dumps, every dump at ``u_corr`` matches the model
   * - Replay on the RTL, four-state
     - trace passes the check (77 handshakes in step, 5 pair dumps, all
       5 dumps match the model), 5 s after elaboration, with no assertion
       failing since the fix given below
   * - Replay on the netlist, four-state
     - pass, the full test of 3,500 samples (66,974 core cycles, 77
       handshakes in step, 5 pair dumps, all 5 dumps match the model),
       112 s after elaboration and about 2 minutes in all, at 1.1 GB
       resident near the end

``make gate`` took 5 minutes 38 s in all. Its first run exited 1 because
three concurrent assertions fired once each in the RTL replay, on the clock
edge at which the synchronized core reset rises: ``a_start_at_zero`` and, one
edge later, ``a_cycle_steps`` in ``bk_fe_timer``, and the assumption
``a_frame_start_at_cycle_zero`` in ``bk_corr``. The ``disable iff`` of each
one reads the reset as it is after that edge, while the property reads
``frame_start`` and ``frame_cycle`` as sampled before it, and the reset still
held them there. Each property now takes the sampled reset in its
antecedent, so it skips that one edge and checks every edge after it. A
rerun of ``make gate`` with the kept netlist (``GATE_REUSE_NETLIST=1``, the
RTL replay at commit ``acb6b0b``) passed every step, with no assertion
failing in either replay.

Before the replay, the pair test was run through cocotb on the netlist in
Verilator, with every standard cell first rewritten by Yosys as the function
that its Liberty file gives. That route stays in ``make gate`` behind
``GATE_VERILATOR=1``. None of its runs got as far as compiling a model, and
each was stopped, or stopped itself, while Verilator was still converting
the netlist. The table below lists them, earliest first. cocotb on the
four-state simulator was no way round it either, as it had reached only
97 ns of the pair test when its 600 s limit stopped it.

.. list-table:: Runs of the pair test on the test-size netlist in Verilator
   :header-rows: 1
   :widths: 45 55

   * - Netlist and build
     - How far it got
   * - Units kept, kit's cell models, one flat model (two runs)
     - stopped after 55 minutes, and after over 60 minutes at 6.5 GB
   * - Units kept, cells rewritten (2,815,790 gates after an 8.1 GB
       rewrite), one flat model
     - stopped after 223 s at 11.6 GB
   * - Repeated modules kept as well, cells rewritten, hierarchical blocks
     - first pass stopped after 126 s at 8.8 GB. With an 8 GB cap it ran
       out after 116 s (RTL of ``e9d276c``, 519,583 cells) and after 123 s
       (netlist of ``8232ca1ccc9b``, RTL of ``ffa1851``, after a 216 s,
       5.3 GB cell rewrite)

The test-size netlist is half the size of the product's, although it has one
seventh of the slots and a thirty-second of the PEs, because most of the
design does not scale with the slot count. The four lanes of ``bk_corr`` keep
their full pipelines, and ``bk_fe``, ``bk_host_regs``, ``bk_lock`` and
``bk_loop`` are within 20% of their product size. Only the depths of the
per-slot tables shrink, and at 4 slots per lane most of these tables hold
under 4,096 bits, so the RAM wrapper builds them from flops rather than
macros. That is why ``bk_integ`` is larger at the test size than in the
product. By the synthesis tool's rough count, a fifth of the gates are these
flop tables (37 copies of up to 4 by 534 bits, most of them in
``bk_corr_tables``). With the units alone kept (at ``e9d276c``), ``bk_corr``
is 222,418 cells with 74,000 registers, 45% of the netlist, against 243,175
cells and 124 macros at the product size. ``bk_acq`` is the one unit that
shrinks a lot, from 474,097 cells with 512 PEs to 20,062 with 16.

Timing
======

The core runs on one clock, ``clk``, at 572.88 MHz (1,745.566 ps), and the
sample port on ``fe_clk`` at 20.46 MHz (48,875.855 ps). Both periods are
rounded down to the femtosecond, so neither clock runs slower than specified. Every path that matters
for speed is inside the ``clk`` domain. We time the design with the ASAP7 kit
at the slow corner (WC) for setup, and at both the slow and the fast corner
(BC) after layout. Times in this document are in picoseconds, and
``tools/README.rst`` lists the tools behind each make target.

The design is timed in pieces. ``make synth`` synthesizes the whole of
``bk_top`` at the product size and estimates its timing. ``make pnr`` lays
out each unit alone as its own top, because the whole design is far past
the size of a single layout run, then proves each routed netlist equal to
its RTL (``make equiv`` alone) and runs the test-size netlist of ``bk_top``
in the four-state simulator (``make gate`` alone). ``bk_top`` itself is
wiring. The reset synchronizers and the registers that take and sum the
parity counts of ``bk_corr``, ``bk_lock`` and ``bk_integ`` for the counter
registers sit in ``bk_glue``, which is laid out like the other units.

Constraints
-----------

``syn/constraints.sdc`` holds every constraint. The same file serves
``bk_top`` and each unit laid out alone, and it finds the ports by name, so
every top gets the same clocks and port delays. There are no multicycle
paths.

Clocks
~~~~~~

The constraints create ``clk`` (1,745.566 ps) on its port and, on ``bk_top``
and ``bk_fe``, ``fe_clk`` (48,875.855 ps). A unit laid out alone counts its core
port delays from ``clk`` at one of its own registers, and its sample port
delays from the virtual clock ``fe_clk_ports`` (see Clocks of the port
delays).

Both real clocks come from one reference, but every signal that crosses
between them goes through the asynchronous FIFO (``bk_async_fifo``) or a
synchronizer wrapper (``bk_sync``). The two domains, each with its virtual
clock, are therefore declared asynchronous and no path between them is
timed.

Port budgets
~~~~~~~~~~~~

Because units are laid out one at a time, no layout run sees a path that
crosses from one unit to another as a whole. We therefore split the period
at every core port into three shares that add up to one period: the
sender's share from the clock at its register to its output pin, an
allowance for the wire between the two units, and the receiver's share
from its input pin to the setup of its register. The split is the same at
every core port and in both directions.

.. list-table:: Core port budget
   :header-rows: 1
   :widths: 60 20

   * - Share
     - Setup (ps)
   * - Sender, register to output pin
     - 350
   * - Wire between the units
     - 150
   * - Receiver, input pin to register setup
     - 1,245.566
   * - Period
     - 1,745.566

The sender's share holds a flop, the buffer that drives the pin and a few
gates, which is all that the rule that unit outputs come from registers
needs. The receiver keeps most of the period, because units often decode a
request or a ready before it reaches a register. The wire allowance rests on
the crossing paths of a full-size synthesis estimate, in which the units
are kept apart and the part of each crossing path between the two units'
pins is timed in ``bk_top``. The estimate places no unit, so it cannot tell
how far apart two units sit. We took 150 ps, about twice the longest such
part, so that a wire across the die with its repeaters still fits.

Hold is budgeted apart from setup. The sender guarantees that an output does
not change until 30 ps after the clock at its registers, and the receiver
counts on no more, with no credit for the wire. Every output is held to the
guarantee with a minimum delay of -30 ps, in a unit's own layout, in
synthesis and at ``bk_top``, so an integrator who times the AXI outputs with
these constraints gets a real hold check. The kit's flops take at least
34 ps from clock to output at BC (``DFFHQNx1`` at its smallest load), so an
output register near its pin needs little or no padding. Synthesis does no
hold repair, so its hold figures at the outputs are only a guide.

.. list-table:: Port delays of a unit laid out alone
   :header-rows: 1
   :widths: 40 20 20 20

   * - Ports
     - Clock
     - Maximum delay (ps)
     - Minimum delay (ps)
   * - every core input
     - ``clk`` at the reference register
     - 500
     - 30
   * - every core output
     - ``clk`` at the reference register
     - 1,395.566
     - -30
   * - ``fe_valid``, ``fe_data`` and ``fe_rst_n``
     - ``fe_clk_ports``
     - 12,000
     - 1,000

``bk_top`` takes the same figures against ``clk`` and ``fe_clk``, and
synthesis of a unit alone against its virtual clocks (see Clocks of the port
delays). The sample port faces the front end, whose timing is far from
critical at the ``fe_clk`` period. A unit without ``fe_clk`` has only core
ports, so the ingress flags that ``bk_integ`` takes (``fe_overflow``, for
example) and the ingress interrupt sources of ``bk_host_regs`` are timed as
core inputs even though their names start with ``fe_``.

Port loads and drivers
~~~~~~~~~~~~~~~~~~~~~~

A unit laid out alone would otherwise see ideal pins. An output that drives
nothing needs no buffer, and an input switches in no time. The constraints
therefore load every output of the top with what it drives in the
assembled design, and give every input but the clocks the cell that drives
it there.

.. list-table:: Port loads and drivers (``syn/constraints.sdc``)
   :header-rows: 1
   :widths: 25 25 50

   * - Figure
     - Value
     - Reason
   * - Receiving pins
     - 2.55 fF
     - five port buffers of 0.51 fF (the input of ``BUFx2`` or ``BUFx4``)
   * - Crossing wire
     - 217 µm, 37.6 fF
     - the longest wire that the 150 ps wire allowance holds without a
       repeater
   * - Load on every output
     - 40.2 fF
     - the receiving pins and the crossing wire
   * - Driver of every input but ``clk`` and ``fe_clk``
     - ``BUFx4_ASAP7_75t_R``, pin ``Y``
     - the buffer that layout leaves on most loaded outputs

Layout puts a buffer on every port, so a unit's input pin is the input of
one small buffer, and repair leaves it there. In the full-size synthesis
netlist most nets between units reach one unit and some reach two, and the
sample frame of ``bk_fe`` (``frame``) reaches five, the most of any. The
receiving pins are therefore five port buffers.

The wire follows from the allowance and the kit's signal wire, 0.0323 kΩ
and 0.173 fF per µm (the platform's RC figures). By Elmore delay a wire of
length L into the receiving pins C takes 0.5 r c L² + r L C, which reaches
150 ps at 217 µm. The constraints compute the length from the allowance in
this way. The longest crossing part of the full-size synthesis estimate is
about half the allowance (see Port budgets), so the figure is an upper
bound. A longer crossing wire gets repeaters in the layout of the assembled
design, and the sender's pin buffer then drives only its first stretch. The
load is capacitance alone, so the sender pays for its buffer driving the
wire, and the wire's own delay stays in the allowance.

The flow first puts the kit's smallest usable buffer (``BUFx2``, as cells of
the ``x1p`` and ``xp`` sizes are not used) on every port, and repair sizes
it against the load. Under these loads repair left nearly every output of
the units on ``BUFx4`` or larger (``make pnr``), and the only smaller ones
were a fifth of the outputs of ``bk_corr_lane`` on ``BUFx3``. That buffer is
therefore the driver of an input. Its name is the same in the WC and BC
libraries, so each corner times it from its own library. The timer adds the
driving cell's delay into the input's own pins to the input delay, a few
picoseconds that the sender's share already holds, and we keep that small
pessimism. The slew at the input is that of the buffer into the receiving
unit's pins, not that at the far end of the wire, which the allowance
covers. The clock ports get no driver, because the clock tree starts at the
port and the port delays count from the clock at a register.

``bk_top`` gets the same load on its outputs and the same driver on its
inputs. Its AXI ports and its sample port face the integrator's logic,
which we treat as one more neighbour across a crossing of the same budget.
An integrator whose interconnect drives or loads the ports differently
should replace the two figures.

Our synthesis reads the same lines. It places an output's load behind the
port buffer that layout will add, taken as a ``BUFx4`` for the reason
above, and adds the driving cell's delay to each input, so the estimate of
every unit and of ``bk_top`` counts them. The stock flow's synthesis would
take a driver and a load from its own variables (``ABC_DRIVER_CELL`` and
``ABC_LOAD_IN_FF``), which are not used.

Port audit
~~~~~~~~~~

Every unit output must come from a flop, or from a short cone on flops that
fits the sender's share, and every input must reach its registers within the
receiver's share. ``make port-audit`` checks this. It synthesizes each unit
of ``PNR_UNITS`` alone at its layout size under the budgets and lists the
port paths that miss them, both by the synthesis estimate of the layout and
by the path report before repair (see Full-size synthesis). Note that a path
from an input through logic alone to an output can never meet the plain
budgets, because it starts 500 ps after the edge and must leave by 350 ps.

Most paths that the audit found were fixed in the RTL (see Paths fixed in
the RTL). The rest keep their logic and get their own budget, taken from the
neighbour on the other side of the crossing so that the shares still add up
to one period. There are three kinds of exception:

* A sender's share of S ps sets the unit's output delay to 1,745.566 - S and
  the neighbour's input delay to S + 150, which leaves the neighbour a
  receiver's share of 1,595.566 - S.
* A receiver's share of R ps sets the unit's input delay to 1,745.566 - R and
  the neighbour's output delay to R + 150, which leaves the neighbour a
  sender's share of 1,595.566 - R.
* A feedthrough of F ps sets a max delay from the input to the output of
  500 + F + 1,395.566, because a path delay counts the input and output
  delays of its ports. The neighbour that the output feeds gets an input
  delay of 650 + F, which leaves it a receiver's share of 1,095.566 - F.

``syn/constraints.sdc`` carries the exceptions in one list,
``port_exceptions``, keyed by unit and port, with the neighbour port that
gives up the same time. It applies each row only to the unit laid out alone
and to that neighbour, and ``bk_top`` uses none of them.

.. list-table:: Port budget exceptions, as the constraints carry them (ps)
   :header-rows: 1
   :widths: 11 21 18 22 28

   * - Unit
     - Port
     - Exception
     - Neighbour's budget
     - Path that keeps its logic
   * - ``bk_lock``
     - ``nav_packet``
     - output delay 1,385.566 (share 360)
     - ``bk_host_dma`` ``record`` input delay 510, on the whole bus
     - packet select of the symbol buffer (``u_nav.symbols``)
   * - ``bk_code``
     - ``lane_chips``
     - output delay 1,350.566 (share 395)
     - ``bk_corr_lane`` ``code_chips`` input delay 545
     - row select behind the code macros
   * - ``bk_code``
     - ``acq_code_restart``
     - input delay 470.566 (share 1,275)
     - ``bk_snap`` ``replay_start`` output delay 1,425 (share 320.566)
     - into the acquisition code register
   * - ``bk_corr``
     - ``acq_code_restart``
     - input delay 470.566 (share 1,275)
     - none, ``bk_snap`` is set by the row above
     - the same path, with ``bk_code`` inside ``bk_corr``
   * - ``bk_integ``
     - ``band_ready``
     - output delay 1,340.566 (share 405)
     - ``bk_meas`` ``band_ready`` input delay 555
     - the collecting flag of ``u_band`` gated by the unit's reset, so
       that the ready is low while the unit is in reset
   * - ``bk_integ``
     - ``corr_event``
     - input delay 485.566 (share 1,260)
     - ``bk_corr`` ``event_out`` output delay 1,410 (share 335.566)
     - into the event queue's drop count
   * - ``bk_corr``
     - ``state_error_valid``
     - output delay 1,290.566 (share 455)
     - ``bk_integ`` ``state_error_valid`` input delay 605
     - lane ``r6`` to the port, at the test size of 4 slots per lane
   * - ``bk_corr_lane``
     - ``fifo_data``
     - output delay 1,290.566 (share 455)
     - none, the receiver sits inside ``bk_corr``
     - the retire FIFO's read data, which comes straight from its
       register-file macro (218 ps from the clock at WC). The port faces
       the dump arbiter that the lanes share, which the layout of the
       whole ``bk_corr`` times whole.

A feedthrough's max delay covers only the path from its input. The part of
the ready that starts at the unit's own flops keeps the plain sender's share.
Note that the static timer adds the clock's arrival at the reference
register to an input's arrival but not to the required time of a path
delay, so in a unit's own layout a feedthrough is held to F less that
arrival. This errs on the tight side, and we keep it rather than guess the
arrival in the constraints.

A few port paths of the audit are neither fixed nor carried, so a unit's
own layout holds them to the plain split:

* ``bk_corr``: ``u_config.visit_valid`` to ``state_error_slot``.
* ``bk_integ``: ``corr_status_generation`` into the update writer's discard
  count.
* ``bk_fe``: ``u_events.event_valid`` to ``event_valid``, a flop with 28
  loads.

No feedthrough is left among them. These paths are
close to their shares and may meet them after layout.

Clocks of the port delays
~~~~~~~~~~~~~~~~~~~~~~~~~

At ``bk_top`` the port delays count from the ideal edge of ``clk`` or
``fe_clk``. A unit laid out alone stands for a block whose ports face the
registers of its neighbours, and those sit behind a clock tree like the
unit's own. Its core port delays therefore count from ``clk`` as it
arrives at one of the unit's own registers, given to every core port as a
reference pin. The reference is the clock pin of the first flip-flop of
``clk`` in name order (macros are passed over), picked when layout first
reads the constraints and kept in each stage's SDC. Before the clock tree
the arrival is the ideal edge, and after it each corner takes the arrival
that its own tree gives, so a port at WC counts from the WC tree and a port
at BC from the BC tree. Note that the reference is a single register, so
its skew to the unit's other registers (tens of picoseconds after the
clock tree) moves every port's share by that much, in whichever direction
it falls. If the ports counted from the ideal edge, an input
would launch hundreds of picoseconds before the clock reached its sinks,
and hold repair would fill that gap with thousands of buffers.

We do not count the core ports from a virtual clock whose source latency
follows the tree. Layout gives such a latency one figure for all corners,
the soonest arrival of any corner (the BC tree) as its early value and the
latest (the WC tree) as its late value. An output's setup check captures on
the early value and its hold check on the late one, so every output would
lose about 140 ps, the difference between the two trees, at WC setup and
again at BC hold. For example, a path of 338 ps from the clock at its
register, within the 350 ps share, reads as a miss of 138.8 ps at WC, and
the hold buffers that every output then needs at BC cost it setup at WC.

The sample port of ``bk_fe`` still counts from ``fe_clk_ports``, whose
source latency follows the arrival of ``fe_clk`` at the unit's registers.
That port's delays are far from critical at the ``fe_clk`` period.

Synthesis reads the same constraints before there is a tree to refer to,
so there every core port counts from the virtual clock ``clk_ports``, with
no latency. ``PORT_CLOCK_REFERENCE`` in ``syn/config.mk`` selects the
reference register for layout.

The port budgets count from the same clocks. Each share counts from the
clock at the registers on its own side of the crossing, and with every
unit's tree built to about the same insertion delay, that is the same edge
on both sides. Against the ideal edge the sender's share would have to hold
its own clock tree as well.

Resets and the reset stage
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit takes the synchronized core reset at its ``rst_n`` port into a
registered reset stage of one flop, and drives its own asynchronous resets
from that flop (architecture, Clocks and the sample frame). The stage adds
one cycle to each unit's reset, which the architecture specification
counts.

The core synchronizer in ``bk_glue`` (``bk_reset_copies``) builds its last
stage once for each unit and once for the parity registers beside it, all behind one
first stage, so each net from the synchronizer drives a single flop and no
reset net runs from one flop to every unit across the die. The copies load the same first-stage
value in the same cycle, so every unit still leaves reset together. They
carry ``keep``, because synthesis would otherwise join the equal registers
again.

At ``bk_top`` the reset ports (``rst_n`` and ``fe_rst_n``) are false paths,
because they reach only the reset synchronizers, whose first stage is
allowed to go metastable. A unit laid out alone has the synchronized core
reset at its ``rst_n`` port and feeds it only to its reset stage, so there
``rst_n`` is timed like any other core input.

In ``bk_fe`` laid out alone, ``fe_rst_n`` is the output of the sample-side
synchronizer of ``bk_top``, and it enters the core domain only at the data
input of two synchronizers (the unit's own and the read side of the FIFO). Synthesis times such an entry as data even across the clock groups,
and it ignores a false path that ends at a clock, so the constraints cut
every path from the ``fe_rst_n`` port of ``bk_fe``. That also leaves the
release into the sample-side write registers (``bk_fe_write``) untimed in
the unit alone. ``bk_top`` times that release from the register of its
synchronizer, within the 48,875.855 ps of ``fe_clk``. No other reset port of a
unit feeds only a synchronizer.

Full-size synthesis
-------------------

``make synth`` builds ``bk_top`` at the product size (28 slots per lane and
512 PEs, every unit) against the WC libraries. Each unit is kept as a module
with its own ports, so the run reports each one, and the netlist keeps the
unit boundaries that the top-level benches watch. Note that ``bk_code`` sits
inside ``bk_corr``, and its figures are not part of the ``bk_corr`` row.

The units come out of ``make synth`` as follows, with cells counted without
the macros. Synthesis keeps each unit with its ports but ``bk_glue``, which
it flattens into ``bk_top`` (see Paths fixed in the RTL):

.. list-table:: Full-size synthesis by unit (``make synth`` at ``75f300f``)
   :header-rows: 1
   :widths: 22 14 14 14 36

   * - Unit
     - Cells
     - Registers
     - Area (µm²)
     - Macros
   * - ``bk_host_dma``
     - 6,486
     - 2,720
     - 1,237
     - none
   * - ``bk_host_regs``
     - 35,772
     - 9,578
     - 6,089
     - none
   * - ``bk_meas``
     - 11,503
     - 3,574
     - 3,550
     - 20 fakeregfile_32x46
   * - ``bk_lock``
     - 43,423
     - 13,825
     - 15,435
     - 37 fakeregfile_64x64
   * - ``bk_acqq``
     - 27,582
     - 6,145
     - 4,926
     - 4 fakeregfile_64x64
   * - ``bk_fe``
     - 33,199
     - 8,948
     - 5,562
     - none
   * - ``bk_integ``
     - 46,759
     - 11,554
     - 12,289
     - 4 fakeregfile_32x46, 18 fakeregfile_64x64
   * - ``bk_acq``
     - 489,823
     - 107,035
     - 69,628
     - 2 fakeregfile_64x64
   * - ``bk_code``
     - 16,905
     - 4,358
     - 12,738
     - 28 fakeram7_256x34
   * - ``bk_corr``
     - 287,712
     - 88,475
     - 57,875
     - 124 fakeregfile_32x46
   * - ``bk_loop``
     - 36,629
     - 8,166
     - 8,934
     - 42 fakeregfile_32x46
   * - ``bk_snap``
     - 8,385
     - 2,017
     - 23,266
     - 8 fakeram7_256x256
   * - ``bk_top`` with ``bk_glue``
     - 329
     - 143
     - 75
     - none
   * - Total
     - 1,044,507
     - 266,538
     - 221,604
     - 287

Synthesis gives two kinds of slack, and on this design they differ by a
lot:

* The estimate of the layout counts wire load from the placed area, a clock
  tree and the buffers that layout will put on wide nets and ports. With the
  units kept apart, it also budgets each unit's ports, so a crossing path is
  split between the two units. For each unit it lists the four latest paths
  of each kind (from a port or a register, to a port or a register). The
  whole design is timed again with the estimate's wires, and the clock
  verdict of ``make synth`` is the lower of the two slacks. The target
  passes only if the verdict meets the clock.
* The path report before repair takes ideal clocks and leaves every net as
  synthesis built it, so an inverter that drives fifty loads shows a slew
  of several nanoseconds. It lists every endpoint below 100 ps.

Neither is the sign-off figure, which is the routed timing of each unit
under Layout. ``make synth`` also fails when synthesis relaxes the clock
because one path misses it by far, and when a line of the constraints is
skipped. ``build/synth/slack.rpt`` holds the verdict and both lists, grouped
by unit and by start and end register.

Synthesis builds each unit just fast enough by the unit's own estimate, and
the timing of the whole reads some tens of picoseconds worse, so the latest
path of the whole is often one that the units' figures put above zero. A
path therefore needs margin in its unit's figures before the whole can
pass. The same inputs give the same netlist at any thread count, so a
commit's verdict repeats.

The slack of ``make synth`` at WC under the port loads and drivers is as
follows:

.. list-table:: Full-size slack at WC (``make synth`` at ``75f300f``)
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Value
   * - Slack by the estimate of the layout, ``clk`` (the clock verdict)
     - 37.0 ps, met
   * - Latest path of the whole
     - ``bk_integ`` ``u_tail.job`` to ``u_tail.apply_index``
   * - Estimate paths listed, below 100 ps, below 50 ps
     - 156, 94, 76
   * - Worst estimate path of the units' figures
     - -40.7 ps, ``bk_acq`` ``u_head.search_ready`` to the
       ``search_ready`` port
   * - Worst slack before repair
     - -1,668.2 ps, behind the wide fan-out of a correlator lane's ``r9``
   * - Endpoints before repair below 100 ps, below 50 ps, negative
     - 2,310, 1,875, 1,277

The estimate paths below 100 ps spread over slack as follows:

.. list-table:: Estimate paths below 100 ps (``make synth`` at ``75f300f``)
   :header-rows: 1
   :widths: 50 50

   * - Slack (ps)
     - Paths
   * - -50 to 0
     - 48
   * - 0 to 50
     - 28
   * - 50 to 100
     - 18

The worst endpoints before repair sit behind a few nets with large fan-out,
such as a correlator lane's ``r9`` offset or a bit of the integrity head's
job register (``u_head.loop_job_dump``), which drives the address pins of
the loop's state macros. Layout buffers such nets, and the estimate does not
list them. Because of such nets the counts before repair move by several
hundred from one run to the next.

The units' figures time a crossing path in two parts, one in each unit,
and the estimate gives each part a share of the period before the units
are built. Where the receiving unit has logic between its input and its
first register, the sending unit's share of a path that starts at a flop is
only a little more than the delay that the estimate expects of that flop
and its port buffer. A flop in a large unit drives a longer wire to its
port than that, so these paths read a few tens of picoseconds below zero
whatever kind of flop drives them, while the whole path meets the clock.
All 48 estimate paths below zero are of this kind: a flop and its port
buffer (the readies, valids and counts of the units, from -40.7 ps), the
commit notice of ``bk_corr`` on the wire into ``bk_integ`` (-7.9 ps), and
inputs that ``bk_corr`` passes to ``bk_code`` (the tap table and the lanes'
code address, -9.9 and -6.5 ps). No path inside a unit is listed below
zero.

Paths fixed in the RTL
~~~~~~~~~~~~~~~~~~~~~~

The fixes below came from the full-size endpoint list, the units' estimate
figures and the port audit. Each shortens a path without a change of
result. Where a fix moves a visible signal by a cycle (an interrupt bit or
a counter) the interface and integrity specifications give the new timing,
and the table says so. Otherwise no cycle that a port shows changes.

.. list-table:: Paths fixed in the RTL
   :header-rows: 1
   :widths: 16 34 50

   * - Unit
     - Path
     - Fix
   * - ``bk_fe``
     - histogram read, ``hist_read_bin`` to ``hist_read_data`` through the
       bin select
     - The count is registered in ``bk_fe`` and the register block takes it
       in its execute cycle, so a read takes no extra cycle.
   * - ``bk_snap``
     - ``segment_valid`` to ``capture_req_ready``
     - The ready comes from a register that follows the idle state of the
       cycle before.
   * - ``bk_snap`` and ``bk_acq``
     - ``replay_valid`` and ``replay_first`` through ``bk_acq`` to
       ``acq_code_restart``
     - The replay registers the restart beside ``replay_first``
       (``replay_start``) and ``bk_snap`` drives ``acq_code_restart``
       itself, in the cycle of the replay's first sample.
   * - ``bk_acq``
     - pass plan of the head (``u_head.plan_left`` to
       ``u_head.segment_length``, ``u_head.state`` to ``u_head.plan_freq``)
     - The pass extension and the next bin frequency, hypothesis count and
       address are summed every cycle, and a state after the planning state
       adds the code length. The first segment of a job takes one more cycle
       to be offered (acquisition specification), and no later pass moves.
   * - ``bk_acq``
     - PE coherent sums (``code_q`` and ``fresh`` to ``sum_i`` and
       ``sum_q``)
     - The sample times the code is registered beside the stream registers,
       from the upstream PE's registers, and a fresh interval picks the term
       after the add. The term is added to the low five bits only, and the
       carry and the term's sign step the upper bits up, down or not at all.
       Written as a 20-bit add, the sum became a ripple adder with
       ``fresh`` in front of it.
   * - ``bk_acqq``
     - request search
     - The slots after the last one served are kept as a registered mask
       rather than compared with it before the priority picks.
   * - ``bk_acqq``
     - period division of a reacquisition job (``u_build.divisor`` to
       ``u_build.difference`` and ``u_build.remainder``)
     - The trial subtraction is registered as a carry select (the low 17
       bits with their borrow, the high half for either borrow), and the
       step's second cycle picks the high half and then the remainder. Each
       of the 16 steps takes two cycles.
   * - ``bk_acqq``
     - job build (bin centring, coherent and total lengths, request word
       to ``u_build.job``)
     - The bin centring and the length sums are carry selects of two 16-bit
       halves. Each length starts from a first-term flag set when its count
       is loaded, and the flag picks the first term after the add. A
       reacquisition job's five-times code rate is formed in the load state
       from the registered rate.
   * - ``bk_acqq``
     - handoff remainder loop (``u_handoff.samples_per_period`` to
       ``u_handoff.trial``)
     - The step's first cycle registers the low 16 bits of the trial with
       their borrow, and the second forms the high half and selects.
   * - ``bk_code``
     - code parity flags into the lanes
     - ``bk_code`` registers the flag, and the lane reads it in S7.
   * - ``bk_code``
     - row select behind the code macros to ``lane_chips``
     - The one-port RAM wrapper registers the read row one-hot and picks
       the macro outputs with an AND-OR, so no row decode follows the
       register. The chips still arrive in S6.
   * - ``bk_code``
     - ``lane_read`` to ``code_req_ready``, the host port's arbitration
     - The port has a skid entry behind the held request, and the ready is a
       register that is high while the skid entry is free. A request offered
       while another is held is taken at once rather than in the cycle that
       the held one finishes (tracking specification, Code RAM access), and
       no RAM access moves.
   * - ``bk_snap``
     - ``multiplied`` to ``busy`` and ``took`` to ``segment_ready``, through
       the OR of the capture and replay flags
     - Both ports are registers loaded from the next-cycle value of the
       flags, so no cycle changes.
   * - ``bk_acq``
     - ``u_head.job`` to ``bin_result``, the hypothesis adds of a closed bin
     - The job's first hypothesis is added to the best and to every
       runner-up candidate while the bin closes, so the result leaves from
       registers and no cycle changes.
   * - ``bk_corr``
     - slave snapshot high word (stage 8) and relative low and high words
       (stage 6)
     - The halves of each sum are formed a stage ahead or for both carries,
       so the later stage only adds the carry or selects. The top 16 bits of
       the snapshot step by one at most, and the master registers both
       neighbours of its own top bits in S7, so the slave only selects. The
       relative high word also steps by one at most, and S5 registers both
       of its neighbours.
   * - ``bk_corr``
     - lane ``flag_update``, ``commit_parity`` and ``commit_parity_slot``,
       from ``r6`` and ``r7`` through the master compare, the dump and
       commit decisions and the role change
     - The decisions are taken in S5, a slave's from its master's registered
       decisions one stage ahead, and the flags and the commit parity event
       are registered there, so they still change in S6.
   * - ``bk_corr``
     - lane ``overrun_slot``, the pair select of the dump slot behind the
       widely loaded ``r9`` offset
     - The slot is registered from the visit in S8 and the pair register's
       next value, so it shows the same slot in the same cycle.
   * - ``bk_corr``
     - lane check, ``r1_offset`` to ``u_check.r2``
     - The parity of each shadow word is taken as read, and the offset bit
       picks the parity bit and the word.
   * - ``bk_corr``
     - event output into ``bk_integ``
     - The output event register has no reset, which makes its flop faster.
       It is read only while ``event_valid`` is high. ``event_valid`` itself
       comes from a copy of the internal valid in a flop without a reset,
       which loads low while the unit is in reset and is masked by the
       reset, so the port still falls as the reset asserts.
   * - ``bk_corr``
     - commit notice, ``u_config.commit_q`` to ``commit_written``
     - The port has its own copy of the commit entry, loaded with it, so the
       entry's loads in the lanes stay off the port. The copy is kept apart
       in synthesis (``keep``).
   * - ``bk_corr``
     - ``commit_ready`` and ``restart_ready``
     - Each port is a copy of the internal ready in a flop without a reset,
       loaded low while the unit is in reset and masked by the reset, as for
       ``event_valid``. The ports show the same values in every cycle.
   * - ``bk_corr``
     - update generation test (``u_config.update_q`` to ``record_seq``,
       ``entry_seq``, ``stale_update`` and the update table's write enables)
     - The update's lane, offset and slot (one-hot) are decoded as the entry
       is taken, and every slot compares its own generation, so no
       112-input select precedes the compare.
   * - ``bk_corr``
     - lane table checks (the state read to ``u_check.r2``, the update read
       to ``u_check.r2_update_low``)
     - S1 takes the parity of each 64-bit part of the state, config, update
       and restart words (``part_parity``), and S2 joins the parts. Synthesis
       builds a wide parity tree from chains of full adders, and the whole
       tree missed the clock in either stage. The due tests are subtracted in S1 in
       16-bit parts, each with its own borrow, and the high part both with
       and without a borrow. S2 joins the borrows and picks the high part.
   * - ``bk_corr``
     - the master test of S3 (``r4`` valid to ``r4`` through the apply)
     - S2 compares the offset of the visit in S3 with its own and registers
       whether it is the slot's master, so S3 reads one flag.
   * - ``bk_corr``
     - secondary-code adjust of S3 (``u_check.r3`` to ``r4``)
     - The secondary-code length of each config that the visit can end up
       with (the active one, the parity reload, the pair commit and the own
       commit) is looked up beside the decisions and travels with the config
       through them, so no table lookup follows the config pick.
   * - ``bk_corr``
     - lane state write-back, ``r9`` to the state table's write data
     - S8 takes the parity of the fields that the write-back keeps from
       ``r8`` in 64-bit parts and registers them beside ``r9``. S9 adds the parity of the
       accumulators and then picks in the same way as the word, so the wide
       selects do not precede a parity tree.
   * - ``bk_corr``
     - active config write-back, ``u_end.flag_update`` to the config
       table's write data
     - S5 takes the parity of each candidate config in 64-bit parts, and S6
       joins the parts of the config that the role test picks, because that
       test drives the whole word.
   * - ``bk_corr``
     - Gold step of the lane code path (``r4`` to ``u_code.s5_lfsr1`` and
       ``u_code.s5_lfsr2``)
     - The fetch of chip 0 is found as chip n + 2 equal to the code length
       in the low bits, which holds exactly when the wrapped index is zero,
       and the wrapped index is summed beside chip n + 2. That test and the
       count test of the first register (count + 1 equal to the reset
       count) compare a sum without a carry chain (``sum_equals``). The code
       fraction add takes its carry from a prefix network.
   * - ``bk_corr``
     - restart entry write, ``u_config.handoff_write`` to the lanes' restart
       tables
     - The parity of the entry is taken on the registered fields of the
       handoff and of the commit and then picked, with the generation's
       parity added last, so the source select does not precede the parity
       tree.
   * - ``bk_code``
     - code response (``code_rsp``)
     - The response word has no reset, and the register block reads it only
       while ``code_rsp_valid`` is high.
   * - ``bk_loop``
     - CORDIC iterations, the sign of y into the operand selects of the
       next stage
     - Each update of x and y is one parallel-prefix (Kogge-Stone) adder
       behind the sign's operand select. Synthesis merged the two directions
       of the earlier form, and the halves of a carry select, back into one
       ripple adder.
   * - ``bk_loop``
     - ``ctx_head`` to ``out``, the select of the context entries
     - The result port is driven from a registered copy of the head
       context, loaded every cycle from the context that will be at the
       head.
   * - ``bk_lock``
     - symbol RAM read address
     - ``bk_lock_nav`` loads a read address register with the bank's first
       word when a packet is taken and counts it up per word.
   * - ``bk_lock``
     - lock pipeline stages 2, 3 and 5
     - The distance below the mean is the reverse magnitude difference of
       stage 2, clamped at zero, and its leading one is found on the two
       halves of that difference beside their borrows. The old deviation's
       leading one is found on the row as read. Stage 3 holds the power
       levels' table part and the upper part for either carry. The shifts
       of the PLI and magnitude means move to stage 4.
   * - ``bk_lock``
     - row RAM read into stage 2 (the row parity)
     - Stage 1 takes the parity of the row as read in 32 parts. Stage 2
       finishes it and clears a row that fails, and it forces the means to
       start and the power test off, as for a reset row. ``parity_count``
       still counts in the cycle the part leaves stage 2.
   * - ``bk_lock``
     - row error to ``parity_count``
     - The count plus one is formed apart from the late row error, which
       only picks between the two.
   * - ``bk_lock``
     - ``slave_issue`` to ``u_part.stage[1]``
     - The PLI and the frequency test are found in stage 1 from the
       registered part instead of behind the part select.
   * - ``bk_lock``
     - sync front end of stage 5 (``u_part.stage[5]`` PLI average to the
       histogram and window bits)
     - Stage 4 takes the phase lock and PLI drop flags from the new PLI
       average, so stage 5 starts from their registers. The symbol sum
       adds its low half in stage 4 and its high half in stage 5. The
       magnitude mean's add in stage 4 is a carry select of two 16-bit
       halves.
   * - ``bk_lock``
     - row write of stage 13 (the stored parity)
     - The parity of the finished row is registered in stage 12.
   * - ``bk_lock``
     - packet close (``u_part.stage[11]`` slot to ``u_nav.number``)
     - ``bk_lock_nav`` reads the bank and packet number of a close a cycle
       ahead, from the slot in stage 10, so the close only counts up and
       flips. When the slot in stage 11 closes in that cycle and is the
       same slot, its new values are taken instead of the read.
   * - ``bk_lock``
     - ``thresholds`` into stage 6
     - The threshold words are registered on entry, so ``bk_lock`` sees a
       threshold write one cycle later than the other units (integrity
       specification).
   * - ``bk_lock``
     - ``out_tag`` to ``result_valid`` and ``result``
     - A registered result head takes the same writes as the two result
       entries.
   * - ``bk_integ``
     - between-band product (``u_band.product_index`` and
       ``u_band.ratio_byte`` to ``u_band.partial``, ``u_band.addend`` and
       ``u_band.product`` to ``u_band.product``)
     - The operands are picked a cycle ahead. Each 16 x 8 partial product is
       formed as two 16 x 4 products of the ratio byte's nibbles, which are
       joined and shifted in a state of their own. The 64-bit add takes four
       steps of 16 bits, in which the product and the addend rotate down by
       16 bits, so each of the eight partial products takes six cycles.
   * - ``bk_integ``
     - between-band changes and comparison (``u_band.first_before`` to
       ``u_band.first_change``, ``u_band.negative`` to
       ``u_band.difference``)
     - The low 24 bits of each phase change are formed while the status
       flags come in, and the high bits take their borrow in the next
       state. The comparison adds the expected change or its complement in
       two halves of 18 bits, and its magnitude has a state of its own, so
       each checked entry takes two cycles more.
   * - ``bk_integ``
     - stamp tests of the status and the tail (``u_tail.job`` to
       ``u_tail.after_previous``)
     - The sign of a 48-bit difference is taken as a compare of the low 47
       bits and the XOR of the top bits, and the compare is made of two
       halves. The tail registers the halves in the state that reads the
       stamp and joins them in the next one, before the flags are first
       read.
   * - ``bk_integ``
     - status read into the between-band flags (the live status read to
       ``u_band.first_ok`` and ``u_band.second_ok``)
     - The status table registers the halves of the stamp compares and the
       results of the parity checks of each response, and gives the
       between-band check its flag as of the epoch one cycle later. Each checked entry waits one
       cycle more for its second flag.
   * - ``bk_integ``
     - between-band reads (``u_band.entry`` to ``u_status.copy_known_q`` and
       ``u_status.live_known_q``, through the partner table and the read
       grant)
     - The walk looks up the partner of the next entry as it moves on and
       keeps it in a register. The status table registers the granted
       index and looks the written flags up in the response cycle, beside
       the RAM read. A write to the read slot in the read cycle is undone
       with the old flag, which is registered with the read.
   * - ``bk_integ``
     - status writes of the tail (``u_tail.state`` to the epoch copy RAM's
       ``wdata``, to ``u_status.known``, ``u_status.copy_known`` and
       ``lost_map``), and the status read into the check trees
     - The write controls are registered in the state before each write.
       A new entry's parity is formed in the state before its write, and an
       epoch copy takes the parity that its entry was read with. The
       entries carry 13 parity bits over groups of 19 bits (integrity
       specification), so each check tree is short.
   * - ``bk_integ``
     - ``u_tail.state`` to ``corr_status_slot``, the tail, writer and host
       lookup select
     - The port is a register loaded from the lookups of the next cycle,
       which the tail and the writer know a cycle ahead. It shows the same
       slot in every cycle.
   * - ``bk_integ``
     - valid outputs decoded from a state (``loop_wb_valid``,
       ``verdict_valid``, ``update_valid``, ``event_valid``,
       ``host_status_rsp_valid``)
     - Each is a register loaded with its value of the next cycle.
   * - ``bk_integ``
     - ``dump_valid`` into the head's job registers, and ``dump_ready`` and
       ``band_ready``
     - The head loads the offered dump in every idle cycle, so the wide
       load does not wait for the valid. The idle state of the head and the
       collect state of the between-band check each have a flop of their
       own, and each ready is that flop gated with the unit's reset, so the
       readies still rise in the first cycle after reset.
   * - ``bk_integ``
     - host status response (``host_generation`` and
       ``host_config_pending`` to ``host_status_rsp``)
     - The response words are read only while ``host_status_rsp_valid`` is
       high, so their registers have no reset, which makes the flops
       faster.
   * - ``bk_integ``
     - ``thresholds``, ``band_ratio`` and ``partner_pair`` into the tail,
       and ``host_slot`` to ``host_status_rsp``
     - The words are registered at the port, and the late count before the
       response, which shows it as it stood one cycle earlier (integrity
       specification).
   * - ``bk_integ``
     - ``host_role`` to ``host_status_rsp``, the role and usable gating of
       the host readback after the status read
     - The gating is formed from the values that the entry, its check and
       the role take at the next edge, and registered beside them, so the
       response leaves from flops and shows the same word in every cycle.
   * - ``bk_integ``
     - ``meas_status_req_valid`` to ``meas_status_req_ready``, through the
       status table's read arbitration
     - The request is taken into a register of its own, which the
       arbitration reads, and the ready is a register that is high while it
       is empty. A status read is answered three or more cycles after the
       take (integrity specification).
   * - ``bk_integ``
     - ``reacq_ready`` to ``lock_ready``
     - ``lock_ready`` is a register, high while the tail is idle. A taken
       result waits in the tail's job register until the reacquisition
       request, the events and the writer leave room, so the job still
       starts in the first cycle that has room (integrity specification).
   * - ``bk_integ``
     - ``loop_job_ready`` to ``ctx_valid``
     - ``ctx_valid`` is registered and pulses in the cycle after the loop
       takes the job. The head loads its next job no sooner than the cycle
       after, so ``ctx`` still holds the taken one.
   * - ``bk_lock``
     - ``result`` to the ``result`` port, a register with loads inside
     - The result head is built from the two entries alone, so its register
       drives only the port.
   * - ``bk_lock``
     - ``ctx_level`` to ``loop_ready``, for hold at BC
     - ``loop_ready`` is a register loaded with the room of the next cycle,
       so it is high in the same cycles as a ready formed from the state. Its register drives only the port, so
       layout can delay it for hold without touching a setup path.
   * - ``bk_integ``
     - event inputs of the five sources to their ``*_event_ready``
     - Every ready is a register behind one skid entry per source, and the
       arbiter compares every pair of sources at once. An event that meets
       no other still enters the queue in the cycle it is offered
       (integrity specification, Events).
   * - ``bk_integ``
     - event push and drop flags into the interrupt bits
     - The flags are registered, so ``EVENT`` and ``EVENT_DROP`` are set one
       cycle after the push or drop.
   * - ``bk_integ``
     - late-update events into the per-slot late counts (``late_index`` to
       ``late_counts``)
     - The event's slot and its count are registered first, and the count
       is incremented and written in the next cycle, so a late count shows
       the event two cycles after the queue takes it. An event for the slot
       that is being counted takes the new count.
   * - ``bk_glue``
     - parity sum (``corr_parity_held`` to ``parity_total``)
     - Synthesis flattens ``bk_glue`` into ``bk_top``, where these registers
       sat before. Kept as a module of its own, it was built with a ripple
       add that met its own estimate and missed the clock in the whole
       design, also when the sum was written as a prefix network.
   * - ``bk_integ``
     - tail events into the drop count (``u_tail.events_pending`` to
       ``u_events.drop_count``)
     - The count plus one, two and three are formed from the count alone
       (kept apart from the add), and the take and push of the cycle only
       pick one. The count steps in the same cycle as before.
   * - ``bk_integ`` and ``bk_glue``
     - parity counts into the counters of ``bk_host_regs``
     - Both sums are registered, and ``bk_glue`` registers each unit's count
       as it arrives before it sums them, so ``STATE_PARITY_COUNT`` shows a
       failed check up to five cycles after it.
   * - ``bk_integ``
     - reacquisition test of the tail (``u_tail.job`` and
       ``u_tail.master_old`` to ``u_tail.reacq_elapsed``)
     - The elapsed samples since the last request are registered in the
       compare state in 16-bit parts, each upper part also with a borrow
       taken. The next state picks the parts and registers the halves of
       the compare with the delay, and the flag is joined where it is first
       read.
   * - ``bk_integ``
     - parity counts into ``parity_count`` (``read_parity_count`` to
       ``parity_count``)
     - The tail sends the failed checks of each job as a count one cycle
       after its write, a failed read check is held one cycle more, and the
       total adds both to itself, so it still shows a failed check up to
       three cycles after it (integrity specification).
   * - ``bk_integ``
     - apply index of the tail's update (``u_tail.job`` to
       ``u_writer.queue``)
     - The index is summed in the slave step and registered, and the update
       offered in the next state takes it from there.
   * - ``bk_integ``
     - new status entries of the tail (``u_tail.job`` and
       ``u_tail.master_done`` to the new entries' parity)
     - The slave's slip count one and two higher is formed in the slave
       step, and the new entry picks one. The master step's new state is
       kept decoded beside it.
   * - ``bk_integ``
     - band magnitude (``u_band.entry`` to ``u_band.magnitude``)
     - Both changes are negated from their registers, and the band of the
       entry picks one after the negation.
   * - ``bk_acqq``
     - next bin frequency (``u_build.job`` to ``bin_freq``)
     - The frequency is kept as two 16-bit halves and the carry that the
       high half has yet to take, so a bin's step is two adds side by side.
       The winner's word is made whole in the cycle after it is taken, long
       before the restart or the record reads it.
   * - ``bk_lock``
     - threshold shifts of the means (``limits`` to ``u_part.stage[4]`` and
       ``u_part.stage[5]``)
     - The step is shifted by both the threshold shift and the start shift,
       and their compare only selects. The deviation step's shift is picked
       in stage 3, so stage 4 shifts by one register.
   * - ``bk_lock``
     - magnitude of the mean difference (``u_part.stage[3]`` to
       ``u_part.stage[4]``)
     - The reverse difference is formed beside the difference, so the
       magnitude is a select.
   * - ``bk_lock``
     - symbol and secondary-code phase remainders (``u_part.stage[8]`` to
       ``u_part.stage[9]``, ``u_part.stage[11]`` to ``u_part.stage[12]``)
     - Each restoring step is one 8-bit subtraction whose borrow decides it.
       The bit sync stage steps the phase with both symbol lengths that it
       can leave and selects. The last four secondary-code steps are taken
       two at a time against one, two and three times the divisor, with
       the triple formed a stage ahead.
   * - ``bk_loop``
     - parity of the state word (``pipe_ctx`` to ``state_wdata``)
     - The parity of the fields that come from a context, and of the code
       word, is taken for all four contexts and selected a step before the
       write, when those fields are final. The state word's address and data
       load in every cycle, and only ``state_we`` follows the step's valid.
   * - ``bk_host_dma``
     - record inputs of the three rings
     - Each record is registered as it arrives, and the burst takes the
       registered copy. A grant follows a cycle in which the record was
       offered and not taken, so the copy equals the port.
   * - ``bk_glue``
     - synchronized core reset into each unit's reset stage (``rst_n`` to
       ``u_reset_stage.stage_q``)
     - The synchronizer has a last stage for each unit and one for the
       parity registers (see Resets and the reset stage).
   * - ``bk_meas``
     - epoch step (``u_epoch.state`` to ``u_epoch.epoch_index``)
     - The 48-bit step is formed in the test cycle into ``next_stepped``,
       and the step cycle only loads it.
   * - ``bk_meas``
     - ``u_build.entry_read`` and ``record_ready`` to ``record``
     - The head of the output FIFO is a register. The entry at the read
       pointer and the one behind it are both formed, and the ready only
       picks between them.
   * - ``bk_host_regs``
     - register read mux (``u_bus.word_addr`` to ``u_bus.local_read_q``)
     - Each group's read word is registered in the decode cycle, and the
       group is picked in the execute cycle.
   * - ``bk_host_regs``
     - push handshakes into the four host counters
     - The handshakes are registered, so a count changes two cycles after
       its handshake.
   * - ``bk_host_regs``
     - address decode of the register groups (``u_bus.word_addr`` to
       ``global_read_q``, ``u_global.scratch`` and ``tables_read_q``)
     - The window, the global word and the fields of a table word are
       decoded into one-hot selects while the bus engine loads the address
       from its held channel address. The read muxes of the decode cycle and
       the write enables of the execute cycle then start at flops, and no
       cycle changes.
   * - ``bk_host_regs``
     - AXI4-Lite valids and readies (``u_bus.op_write`` and ``u_bus.state``
       to ``s_axil_bvalid`` and ``s_axil_rvalid``, ``u_bus.bus_ready`` to the
       three readies)
     - Each is a flop of its own. A valid is set as the engine enters its
       respond state and cleared when the response is taken, and a ready
       follows its channel's holding register a cycle ahead.
   * - ``bk_host_dma``
     - ``beat`` to ``m_axi_wlast``
     - ``WLAST`` is a flop, set when the seventh beat is accepted.
   * - ``bk_host_dma``
     - ``grant_q`` to a ring's write index and drop count, through the take
       decision that loads the burst
     - The record and address of a burst are picked by a second grant
       register that holds only grants to write, and each ring's issue
       comes from its own grant bit, enable and error. The take decisions
       no longer wait for the buffers of the 512-bit select.
   * - ``bk_host_dma``
     - drop count of a ring
     - The count plus one and plus two are formed from the count alone, and
       the drop flags only select.
   * - ``bk_host_dma``
     - ``event_held`` to ``event_out``, through the ring select
     - The next presented event is formed for both answers of the queue's
       ready and registered, so the port starts at flops. A drop of a lower
       ring while an event waits does not change the presented event.
   * - ``bk_lock``
     - magnitude differences of stage 2 (``u_part.stage[2]`` row magnitude
       to ``mag_diff`` and ``mag_negated`` of stage 3)
     - Both 33-bit differences are carry selects of two 16-bit halves, the
       high half formed for either borrow, and each half is itself a carry
       select over bytes.
   * - ``bk_lock``
     - deviation mean of stage 5 (``u_part.stage[5]`` start shift to the
       row deviation of stage 6)
     - The deviation step is subtracted in two halves, the low one in
       stage 3 and the high one in stage 4, which also shifts it. Stage 5
       only adds, as a carry select of two 16-bit halves.
   * - ``bk_acqq``
     - handoff sums (``u_handoff.state`` to ``u_handoff.base``,
       ``u_handoff.target``, ``u_handoff.apply_index`` and the low halves)
     - Every half sum of the handoff is registered in every cycle from its
       operands, and each state takes the one that it needs. A carry into
       a high half selects that half plus one, which is registered in the
       same way. No cycle of the handoff moves.
   * - ``bk_meas``
     - epoch step and distance high halves (``u_epoch.state`` to
       ``u_epoch.diff_high`` and ``u_epoch.next_stepped``)
     - The high half of the step is summed with and without the low half's
       carry in the cycle that sums the low half, and the test cycle only
       selects. Synthesis had shared one adder between the step and the
       distance behind the state decode.
   * - ``bk_corr_lane``
     - carrier phase high word of S5 (``r5`` to ``r6``)
     - The high word moves by one at most, so S4 registers it plus one and
       minus one, and the sign of the frequency and the low word's carry
       select in S5.
   * - ``bk_corr_lane``
     - accumulators of S8 (``r8`` to ``r9_acc``)
     - S7 registers each wipe sum and its negation, so the replica bit only
       picks the term, and the accumulator add takes its carries from a
       prefix network.
   * - ``bk_acqq``
     - request bits and the request macro's write enable, from the restart
       notice of ``bk_corr`` (``restart_written_generation`` to
       ``u_requests.requested`` and ``u_requests.cancelled``)
     - Each slot compares the request's generation with its own present
       generation, this cycle's notices included, so the notice passes no
       slot mux. The macro's write enable makes the same test for the
       request's own slot.
   * - ``bk_acqq``
     - request search and take (``u_requests.waiting`` to
       ``u_requests.pending_slot``, ``u_requests.pending_slot`` to
       ``job_number``)
     - Each group of eight slots also keeps whether one of them waits, and
       whether one waits after the last slot served, so the search picks a
       group and then a slot in it. The pick is kept one-hot beside its
       number, and the take reads the request and lost bits through it.
       The next bits and flags are formed with and without a take, which
       only selects. A request is still seen from the third cycle after it
       is taken.
   * - ``bk_acqq``
     - ratio test (``u_build.job`` and ``winner`` to ``part``)
     - The first step forms eight 8 x 8 products from two copies of the
       ratio, the second joins them into the four 16 x 8 parts, and the
       compare and the decision share the last step. The test still ends
       six cycles after the last bin.
   * - ``bk_acqq``
     - five periods of the handoff (``u_handoff.fine_period`` to
       ``u_handoff.samples_per_period``)
     - The product by five is summed as two 16-bit halves, the high one
       for either carry, and the state after the one that forms the fine
       period selects. No cycle of the handoff moves.
   * - ``bk_acqq``
     - whole step of the handoff (``u_handoff.remainder`` to
       ``u_handoff.step_up``)
     - The step's halves are summed in every cycle, and the step state
       selects. The remainder is final in the last cycle of the modulo
       state.
   * - ``bk_acqq``
     - take to ``job_number``, through the pending check of the request
       search
     - The job number steps in the cycle after the take. Only the event
       and the record show it, at the end of the job.
   * - ``bk_acqq``
     - capture span of the job build (``u_build.total_length`` to
       ``u_build.span``)
     - The capture holds 2^16 samples, so only the low 16 bits of the span
       are summed, beside a flag for any higher bit.
   * - ``bk_acqq``
     - state decodes and ``handed_off`` to the valid, busy and hold
       outputs, ``event_out`` and ``record``
     - These outputs are registers that change with the state. The event
       kind and the pass flag are loaded as the queue enters the event
       states, and the record's apply index as the restart is taken. No
       cycle changes.
   * - ``bk_acqq``
     - ``capture_freq`` to ``search_job``, and the FIFO level to
       ``job_ready`` and ``job_queue_full``
     - The capture word has no reset, which makes its flop faster. It is
       read only after a capture has loaded it. The FIFO is full exactly
       when the top bit of its level is set.
   * - ``bk_snap``
     - ``u_replay.replay_first`` to ``replay_first``
     - The flag has no reset, because ``bk_acq`` reads it only with
       ``replay_valid``.
   * - ``bk_snap``
     - replay wipe phase (``u_replay.wipe_freq`` to
       ``u_replay.wipe_phase``)
     - The phase is kept as two 16-bit halves and the carry that the high
       half has yet to take, so a step is two adds side by side. The
       octant adds that carry into the top three bits, so every sample is
       wiped with the octant of the whole 32-bit phase.
   * - ``bk_loop``
     - state RAM read to the context fields (``u_state_ram`` read row to
       ``ctx_rel``, ``ctx_vel``, ``ctx_acc`` and ``ctx_code``)
     - The word goes into its context as read. Its parity is taken in
       16-bit groups in the read cycle and finished in the next, and two
       steps after the read the initial state replaces the word where the
       check fails. The filters read these fields 26 steps later.
   * - ``bk_loop``
     - ``pipe_valid`` to ``u_disc.cordic_in_x`` and ``cordic_in_y``, the
       normalizer
     - All four vectors are normalized in the prompt's step, and slave,
       early and late wait in registers for their own steps. Normalized in
       their steps, they shared two shifters behind the step select.
   * - ``bk_loop``
     - gain word into the byte products (``u_gains.mac_gain`` to
       ``u_gains.u_mac.low_byte_product`` and ``high_byte_product``)
     - The gain issue registers each operand byte as radix-4 Booth digits,
       and the multiplier selects the mantissa's multiples by them. Left to
       synthesis, the mantissa was recoded, and its bits drove the encoders
       of all eight products.
   * - ``bk_loop``
     - CORDIC output tag to ``rel_error``, ``freq_error`` and the context
       discriminators
     - The operation of each result is decoded from the CORDIC's last stage
       a cycle ahead, and the previous prompt angle and chain flag are read
       from their context a step ahead. Synthesis shares one subtractor
       between the two angle differences behind that decode.
   * - ``bk_loop``
     - filter sums (``old_vel`` to ``u_filter.u_vel_sum.upper_chunk_held``)
     - The sums are added in six chunks of 12 bits, each upper chunk for
       either carry.
   * - ``bk_loop``
     - step valids into the context writes of the filter results (for
       example ``u_filter.u_rel_sum.out_valid`` to ``ctx_rel``)
     - Every write enable of a filter result is decoded per context into a
       register a step ahead, from the step before and the context's modes.
   * - ``bk_loop``
     - ``job_valid`` and ``out_ready`` into the contexts and ``out``, and
       the ``job_ready`` and ``out_valid`` ports
     - ``job_ready`` and ``out_valid`` are registers loaded with their next
       values. A job's fields are written into the free context in every
       cycle with ``job_ready``, job or not, and ``out_ready`` only picks
       between the head entry and the one behind it. The verdict port's
       flags are decoded per slot.
   * - ``bk_acq``
     - runner-up pick (``u_results.pick`` to ``u_results.runner_power``
       and ``runner_hyp``)
     - The candidate's power is picked into a register a cycle ahead, so the
       compare starts from a register.
   * - ``bk_acq``
     - frequency and code phase sums of the head (``u_head.plan_freq`` to
       ``next_freq`` and ``segment_freq``, ``u_head.job`` to
       ``code_phase``)
     - The 32-bit sums are parallel-prefix (Kogge-Stone) adders.
   * - ``bk_acq``
     - ``u_head.state`` to ``search_ready``, ``busy`` and
       ``acq_copy_start``
     - The three ports are registers loaded from the head's next state.
   * - ``bk_acq``
     - token stages, ``token_out_valid`` of a group into the token of the
       next
     - The update phase of an active token is a register of its own, so the
       token's enables start from it and from the arriving valid alone.
   * - ``bk_meas``
     - ``status_rsp_valid`` into the snapshot banks' read addresses and the
       first record stage
     - Responses come only in the record pass and its drain, so the pass
       picks the bank address and the response only enables the read. The
       first stage loads in every cycle and counts only with its valid.
   * - ``bk_meas``
     - lock time and epoch sums (``u_epoch.epoch_last`` to
       ``u_build.lock_low`` and ``record``, ``u_epoch.epoch_index`` to
       ``u_epoch.diff_high`` and ``sum_low``)
     - The 24-bit halves are parallel-prefix (Kogge-Stone) adders, and the
       low half's borrow or carry still goes to the high half a cycle later.
   * - ``bk_meas``, ``bk_acq`` and ``bk_fe``
     - ``event_out``, ``result_rsp`` and ``hist_read_data`` to their ports
     - These registers have no reset, which makes their flops faster.
       ``event_out`` and ``result_rsp`` are read only under their valids,
       and ``hist_read_data`` loads in every cycle, in reset too.
   * - ``bk_fe``
     - soft enable into ``lane_frame`` (``frame_enable`` to the port)
     - The lanes' copy of the frame is a register of its own, loaded with
       the enable applied at the same edge as the frame.
   * - ``bk_corr_lane``
     - wide sums of S4 and S7 (``r4`` to ``r5_carr_low`` and
       ``r5_rel_inc``, ``r7`` and ``r8`` to ``r8_snap_low``)
     - The carries come from a prefix network of generate and propagate
       terms (``prefix_sum``). Synthesis built a plain add, and a carry
       select of two halves too, as one ripple.

Layout
------

The whole design is about a million cells (``make synth``), far past the
40,000 cells above which the requirements allow a design to be laid out
unit by unit or at reduced sizes, so we lay it out unit by unit.
``make pnr`` lays out each unit of ``PNR_UNITS`` alone (by default the
twelve units and ``bk_corr_lane``). Each unit is synthesized alone and run
through the stock flow as its own top, from one ``syn/config.mk`` (``UNIT``
names the top) and the one SDC above. Every unit is laid out whole at the
product size but for the two largest. ``bk_acq`` is laid out at a reduced
size, and ``bk_corr`` in parts, one of them at a reduced size.

.. list-table:: How each unit of ``bk_top`` is laid out (``PNR_UNITS``)
   :header-rows: 1
   :widths: 22 39 39

   * - Unit
     - Layout runs
     - Size
   * - ``bk_fe``, ``bk_host_dma``, ``bk_host_regs``, ``bk_snap``,
       ``bk_meas``, ``bk_acqq``, ``bk_loop``, ``bk_lock``, ``bk_integ``
     - the unit alone
     - product size
   * - ``bk_code``
     - the unit alone, and inside the whole ``bk_corr``
     - product size alone, test size inside ``bk_corr``
   * - ``bk_corr``
     - ``bk_corr_lane`` (lane 0), and the whole ``bk_corr``
     - the lane at the product size (28 slots), the whole at the test size
       (4 slots per lane, ``CFG bk_pkg::BK_CFG_TEST``)
   * - ``bk_acq``
     - the unit alone
     - 64 of its 512 PEs (``NUM_PE 64``)
   * - ``bk_glue``
     - the unit alone
     - product size
   * - ``bk_top``
     - none, it is wiring between the units
     - not laid out

``bk_acq`` is laid out with a chain of 64 PEs, an eighth of the product
chain, together with the full head, token stages and result file. Each PE
talks only to its neighbours, so a longer chain adds copies of the same
paths. ``bk_corr_lane`` is lane 0 of ``bk_corr`` with 28 slots, which holds
the lane's state, update, configuration and dump FIFO macros, the shadow
tables and the code window. The whole ``bk_corr`` (four lanes, ``bk_code``
and the blocks that the lanes share, which are the configuration staging,
the dump arbiter and the event merge) is laid out at the test size, where
most per-slot tables are flops and only the 28 code macros of ``bk_code``
remain. It is the only run that contains the shared blocks. The
product-size ``bk_corr`` is therefore covered by ``bk_corr_lane``,
``bk_code`` and this run together.

``bk_top`` holds no register of its own, only the wiring between the
units, and the first part of ``make pnr`` (see Release check) fails if it
ever holds one. The wires between
the units are covered by the port budgets above. ``syn/config.mk`` keeps
the test size for a run of ``bk_top``.

Release check
~~~~~~~~~~~~~

``make pnr`` runs four parts in turn and fails if any of them failed. Each
part runs whatever the parts before it gave, so one run shows every
failure, and a summary at the end names each failing part and unit.

1. Every unit of ``bk_top`` must be in ``PNR_UNITS``. These are the units
   that ``bk_top`` instantiates and ``bk_code``, and ``bk_top`` must hold
   no register of its own.
2. Each unit is laid out and checked as below. A unit that fails is
   reported, and the run goes on to the next unit.
3. Each routed netlist is proved equal to its RTL (see Equivalence).
4. The gate-level runs (see Gate level).

``make layout`` runs the second part alone, ``make equiv`` the third and
``make gate`` the fourth, for partial runs such as
``make layout PNR_UNITS=bk_fe``. Note that ``make pnr`` with a shorter
``PNR_UNITS`` fails its first part.

A unit passes its layout check when every net is routed, the router leaves
no DRC or antenna violation, and neither WC nor BC has negative setup or
hold slack, at the specified clocks and with minimum and maximum delays on
every port. The check therefore also reads the constraints that the final
timing ran with. It fails the unit when a clock period differs from those of
Clocks (the virtual clocks of the port delays included) or an unknown clock
is present, when a port other than a clock lacks a minimum or a maximum
input or output delay, and when an endpoint is left untimed. It reads the
flow's metrics, the reports that the flow's last step writes
(``syn/corner_slack.tcl``) and an open-net count on the final layout, and a
missing report, a report cut short or a line that does not parse fails the
unit. ``tools/README.rst`` lists the reports.

One endpoint is waived, by name and with its reason, in the layout check of
``bk_fe``. The false path from ``fe_rst_n`` (see Resets and the reset stage)
leaves the first stage of the FIFO's read-side reset synchronizer with no
timed path, which is as intended, because that stage may go metastable.
Note that the check does not report an endpoint whose only paths cross
between the two asynchronous clock groups, such as the first stages of the
FIFO's gray-pointer synchronizers. Those rest on the synchronizer wrappers.

Register files
~~~~~~~~~~~~~~

Every 1R1W table over 4,096 bits is built from the kit's register-file
macros by ``bk_ram_1r1w_macros``, which picks ``fakeregfile_32x46`` or
``fakeregfile_64x64``, whichever covers the table in the least macro area.
A 128-word table is two ``fakeregfile_64x64``, or tiles of
``fakeregfile_32x46`` where those take less area. The kit's
``fakeregfile_128x64`` is not used. Its M4 rails end 24 nm behind its pin
column, against 72 nm in the two 64-word and 32-word macros, so a via that
the router drops onto one of its pins reaches into the rails' end-of-line
spacing, and the router leaves spacing violations at its clock pins
(``rclk`` and ``wclk``). Smaller tables are flops, and one-port tables use
the ``fakeram`` macros through ``bk_ram_1rw_macros``. The wrapper's bench
(``make test BENCH=ram_macros``) checks the tiling.

Floorplan settings
~~~~~~~~~~~~~~~~~~

Every unit is timed at WC and BC, with the defaults below unless its row
says otherwise. Pins go on two layers each way (M4 and M6 horizontal, M5
and M7 vertical), because some units have several thousand port bits.

.. list-table:: Layout settings by top (``syn/config.mk``)
   :header-rows: 1
   :widths: 18 12 12 58

   * - Top
     - Utilization
     - Macro halo (µm)
     - Other settings and reason
   * - every unit
     - 40%
     - 2
     - placement density 0.60, worst slack of each corner reported for the
       layout check (``syn/corner_slack.tcl``)
   * - ``bk_host_regs``
     - 25%
     - 2
     - 9,420 port bits, so the die is sized by its pins
   * - ``bk_loop``
     - 25%
     - 6
     - ten or more register-file macros, which need room at their pin
       faces, and M5 kept off each macro pin column
       (``syn/macro_pin_keepout.tcl``) so that the pins are reached from
       the side
   * - ``bk_lock``
     - 25%
     - 6
     - as ``bk_loop``. The macros are placed in columns at the west and
       east core edges with their pins toward the core
       (``syn/macro_edges.tcl``), stacked on a 2.16 µm grid where the M4
       tracks of the pins and the rows line up, with a row halo of 4 µm.
       The ports keep to the north and south edges.
   * - ``bk_integ``
     - 25%
     - 6
     - 22 register-file macros. Halos wider than 6 µm leave the router more
       violations at the pin faces.
   * - ``bk_code``
     - 25%
     - 6
     - 28 code macros
   * - ``bk_acqq``
     - 40%
     - 2
     - M5 kept off each macro pin column, as ``bk_loop``
   * - ``bk_meas``
     - 40%
     - 2
     - a hold margin of 10 ps for repair, because the snapshot inputs reach
       registers on late leaves of the clock tree (``write_snapshot``) and
       were left short of hold at WC without it
   * - ``bk_acq``
     - 40%
     - 2
     - 64 PEs (``NUM_PE 64``)
   * - ``bk_corr``
     - 30%
     - 8
     - test size (``CFG bk_pkg::BK_CFG_TEST``), and a setup margin of 30 ps
       for repair, without which repair left WC setup negative under the
       port loads
   * - ``bk_top``
     - 40%
     - 2
     - test size (``SLOTS_PER_LANE 4``), not run by ``make pnr``

Results
~~~~~~~

Every row comes from one run of ``make pnr`` at ``75f300f`` on a clean
checkout, after ``make synth``, with the default ``PNR_UNITS``. The run's
coverage check, layout checks and equivalence proofs all passed. Cells are
the standard cells of the final layout with tap cells and without fill, area
is theirs (the macros are counted apart), and slack is the worst over the
unit's paths.

.. list-table:: Routed units under the port budgets (``make pnr`` at ``75f300f``)
   :header-rows: 1
   :widths: 16 8 8 6 7 7 7 7 8 7 9 10

   * - Top
     - Cells
     - Area (µm²)
     - Macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Router violations
     - Checks
     - Equivalence
     - Commit
   * - ``bk_glue``
     - 595
     - 91
     - 0
     - 83.7
     - 21.7
     - 249.7
     - 24.3
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_fe``
     - 39,005
     - 5,956
     - 0
     - 95.7
     - 29.3
     - 233.6
     - 26.0
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_host_dma``
     - 9,744
     - 1,470
     - 0
     - 86.2
     - 9.4
     - 225.8
     - 11.9
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_host_regs``
     - 52,659
     - 7,463
     - 0
     - 69.7
     - 30.1
     - 213.4
     - 22.4
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_snap``
     - 15,391
     - 1,565
     - 8
     - 147.4
     - 36.3
     - 239.7
     - 14.6
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_meas``
     - 17,826
     - 2,318
     - 20
     - 74.2
     - 14.8
     - 217.2
     - 13.0
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_acqq``
     - 34,248
     - 4,435
     - 4
     - 103.8
     - 20.1
     - 235.4
     - 21.6
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_loop``
     - 52,360
     - 6,287
     - 42
     - 105.3
     - 39.8
     - 235.9
     - 22.9
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_lock``
     - 63,823
     - 8,106
     - 37
     - 109.3
     - 16.7
     - 234.8
     - 9.1
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_integ``
     - 66,617
     - 8,983
     - 22
     - 47.4
     - 10.0
     - 220.4
     - 16.4
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_code``
     - 31,087
     - 3,151
     - 28
     - 32.7
     - 41.8
     - 148.7
     - 32.1
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_corr_lane``
     - 88,892
     - 12,683
     - 31
     - 14.0
     - 15.0
     - 183.4
     - 15.5
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_acq``
     - 73,844
     - 10,043
     - 2
     - 59.8
     - 41.8
     - 212.0
     - 23.3
     - 0
     - pass
     - equal
     - ``75f300f``
   * - ``bk_corr``
     - 311,682
     - 46,800
     - 28
     - 42.8
     - 25.8
     - 198.7
     - 11.9
     - 0
     - pass
     - equal
     - ``75f300f``

Each unit ran under the port loads and drivers, with the core ports counted
from a register's clock pin at each corner (see Clocks of the port delays),
with the settings of Floorplan settings, and under the check of clocks, port
delays and untimed endpoints of the final timing.

All fourteen runs close at both corners with every net routed and no router
or antenna violation. The closest figures are ``bk_corr_lane`` at WC setup
(14.0 ps), ``bk_code`` at WC setup (32.7 ps), ``bk_host_dma`` at WC hold
(9.4 ps) and ``bk_lock`` at BC hold (9.1 ps). Commits after ``75f300f``
change no RTL but simulation-only assertions of ``bk_host_dma``,
``bk_corr`` and ``bk_code`` (which synthesis does not read), the mutant
table and documents. In that ``make pnr`` run the gate-level part failed,
because four of the correlator's retimed checks compared unreset data words
that start unknown in the four-state RTL replay. The checks now hold only
where their operands are known, and ``make gate`` passes at ``bc3365a``
(below). The whole ``make pnr`` was not run again at that commit.

Equivalence
-----------

``make equiv`` proves each routed netlist of ``make pnr`` equal to the RTL
of its unit, with the same parameters as its layout. Only a proof passes,
and a run that ends without an answer fails. Registers are compared free
rather than one to one, because layout may duplicate or resize them, and
the macros are compared at their pins. Where the RTL gives x (a read past
the end of an array, for example), the netlist may hold any value.

Every unit is proved with the equivalence checker's control rule off. Each
unit drives its asynchronous resets from its own reset stage flop, and with
the rule on the checker finds no partner for that flop and gives no answer.
``bk_fe`` also needs the rule off for its two clocks. Glitches on resets and
the crossings between the clocks are thus left unchecked here, and rest on
the reset stage and the synchronizer wrappers.

Gate level
----------

``make gate`` synthesizes ``bk_top`` at the test size (4 slots per lane and
16 PEs) and runs the netlist, without timing, on the four-state simulator.
The units keep their own ports, as in ``make synth``, and so do the modules
that repeat: the correlator and code lanes, the acquisition PEs, the loop's
sum stages and the RAM wrappers. Synthesis writes one module for each
parameter set, so the 16 PEs come out as one module, while the four
correlator lanes stay four modules because each has its own lane number. The
run writes the commit it was made from to ``build/gate/netlist_commit.txt``.
The clock check of ``make synth`` is not repeated.

The reset check (``dv/gate/bk_reset_x_tb.sv``) runs the netlist with the
kit's cell models and our macro models, from unknown state. Both resets are
held for 64 core cycles from time zero, and then 2,000 core cycles are
watched with idle ports. It fails if any control output (the AXI4-Lite
ready and valid outputs, the AXI4 master's valid, last and ready, and
``irq``) is unknown in a watched cycle.

The pair test runs on the netlist as a replay. ``top_pair::top_pair_dumps``
first runs on the RTL with ``TOP_PAIR_STIMULUS`` set, so that it records
every input of ``bk_top`` that changes, with its core cycle, and the cycle of
every AXI4-Lite handshake. A plain testbench
(``dv/gate/bk_top_pair_replay_tb.sv``) drives those inputs into ``bk_top``
on the same cycles, with the test's clocks (2 ns core, 32 ns sample), and
writes what ``u_corr`` takes and gives to a trace: the frames, commits,
restarts, NCO updates, code memory writes, dumps, the cycles in which
``dump_ready`` is low, and the tap and secondary tables.
``dv/gate/check_replay.py`` then applies ``check_records`` of
``dv/benches/top_pair/pair_check.py`` to the trace, the same lane model and
checks that the test applies to what it watched. The stimulus comes from
the RTL run, but every expected dump and dump cycle comes from the model.

The testbench does not wait for a ready, so the replay is valid only while
the design answers on the recorded cycles. The checker compares the
AXI4-Lite handshake cycles of the trace with those of the recording and
fails the run where one has moved. An unknown valid or ready bit at
``u_corr`` or at the AXI4-Lite port after reset, and an unknown bit in any
traced word, also fail the check. The replay runs on the RTL first, from
unknown state, and the netlist runs only if the RTL trace passes. A
concurrent assertion that fails in the RTL replay fails ``make gate``.

``make gate`` gave these results:

.. list-table:: Gate-level runs (``make gate``, netlist of commit ``bc3365a``)
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - Synthesis at the test size
     - 556,062 cells, 164,482 registers, 125,122 µm²
   * - Reset from unknown state: both resets held for 64 core cycles from
       time zero, then 2,000 core cycles watched with idle ports
     - pass, no control output unknown in any watched cycle
   * - ``top_pair::top_pair_dumps`` on the RTL, recording the stimulus:
       3,500 samples from sample 652, 66,977 core cycles
     - pass
   * - Replay on the RTL, four-state
     - pass: 77 handshakes in step, 5 pair dumps, all 5 equal to the model,
       no assertion failing
   * - Replay on the netlist, four-state
     - pass: the same 77 handshakes, 5 pair dumps, all 5 equal to the model

Known limitation
~~~~~~~~~~~~~~~~

The pair test does not run through the two-state simulator on the netlist.
That route stays in ``make gate`` behind ``GATE_VERILATOR=1``, with every
standard cell first rewritten as the function that its Liberty file gives,
but the two-state simulator did not finish converting the netlist in any
run within the time and memory limits of ``make gate``. The test-size
netlist is large for its slot count, because most of the design does not
scale with it. The four
lanes keep their full pipelines, and at 4 slots per lane most per-slot
tables fall under 4,096 bits and are built from flops. The four-state
replay above is the gate-level test.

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
by name, so every top gets the same clocks and port delays.

Port budgets
~~~~~~~~~~~~

Units are laid out one at a time, so a path that crosses from one unit to
another is never timed whole by layout. We therefore split the period at
every core port into three shares that add up to one period: the sender's
share from the clock at its register to its output pin, an allowance for the
wire between the two units, and the receiver's share from its input pin to
the setup of its register. The same split holds at every core port, in both
directions.

.. list-table:: Core port budget (ps)
   :header-rows: 1
   :widths: 50 20

   * - Share
     - Setup
   * - Sender, register to output pin
     - 350
   * - Wire between the units
     - 150
   * - Receiver, input pin to register setup
     - 1,245.6
   * - Period
     - 1,745.6

For a unit laid out alone this gives ``set_output_delay -max 1395.6`` on
every core output (the period less the sender's share) and
``set_input_delay -max 500`` on every core input (the sender's share and the
wire). The sender's share holds a flop, the buffer that drives the pin and a
few gates, which is what the rule that unit outputs come from registers
allows. The receiver keeps most of the period, because units often decode a
request or a ready signal before it reaches a register.

Hold is budgeted apart from setup. The sender guarantees that an output does
not change until 30 ps after the clock at its registers, and the receiver
counts on no more, with no credit for the wire, so every core input has
``set_input_delay -min 30``. The guarantee holds by construction. The kit's
flops take at least 34 ps from clock to output at the fast corner (DFFHQNx1
at its smallest load), and an output that an input drives changes no sooner
than that input. We meant the sender's own layout to check it too, with
``set_output_delay -min -30``, but the trial layout of ``bk_fe`` showed that
this cannot work with the port clocks below. Layout gives the port clock one
latency for both corners, close to the late arrival of the WC tree, and the
hold check at an output captures at that latency. At BC the clock reached
the register of ``frame_start`` at 106 ps against a port clock latency of
196 ps, so the output missed hold by 58.4 ps and every output would have
needed buffers worth the WC skew of the tree. The outputs therefore keep the
minimum of 50 ps that they had before the budgets.

.. list-table:: Port delays of a unit laid out alone (ps)
   :header-rows: 1
   :widths: 35 20 15 15

   * - Ports
     - Clock
     - Maximum delay
     - Minimum delay
   * - every core input
     - ``clk_ports``
     - 500
     - 30
   * - every core output
     - ``clk_ports``
     - 1,395.6
     - 50
   * - ``fe_valid``, ``fe_data`` and ``fe_rst_n``
     - ``fe_clk_ports``
     - 12,000
     - 1,000

``bk_top`` takes the same figures against ``clk`` and ``fe_clk``. A unit
without ``fe_clk`` has only core ports, so the ingress flags that
``bk_integ`` takes (``fe_overflow``, for example) and the ingress interrupt
sources of ``bk_host_regs`` are timed as core inputs.

The wire allowance rests on the crossing paths of the full-size synthesis
estimate (``make synth`` at ``b3f306e``, before the budgets changed). With the
units kept apart, the estimate splits each crossing path between the units
and times the part between their pins in ``bk_top``. The longest such parts
were these:

.. list-table:: Crossing paths in ``bk_top`` by the full-size estimate (``make synth`` at ``b3f306e``)
   :header-rows: 1
   :widths: 55 15 30

   * - Path
     - Delay (ps)
     - Made of
   * - ``u_corr/commit_ready`` to ``u_acqq/commit_taken``
     - 75.5
     - 48.7 of wire and buffer, 26.8 in the glue's AND of the handshake
   * - ``s_axil_wvalid`` to ``u_host/s_axil_wvalid``
     - 44.6
     - port buffer and wire
   * - ``m_axi_wready`` to ``u_dma/m_axi_wready``
     - 41.2
     - port buffer and wire
   * - ``u_host/s_axil_bvalid`` to ``s_axil_bvalid``
     - 38.2
     - wire and port buffer
   * - Core reset synchronizer to ``u_integ/rst_n``
     - 25.8
     - inverter after the synchronizer flop

The estimate places no unit, so it does not know how far apart two units
are. We took 150 ps, twice the longest crossing part above, so that a wire
across the die with its repeaters still fits.

Clocks of the port delays
~~~~~~~~~~~~~~~~~~~~~~~~~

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
``bk_meas`` took 10,065 hold buffers.

The budgets keep these clocks. Each share counts from the clock at the
registers on its own side of the crossing, and with every unit's tree built
to the same insertion delay that is the same edge on both sides. Against the
ideal edge the sender's share would have to hold its own clock tree as well.

Both clocks come from one reference, but every signal that crosses between
them goes through the asynchronous FIFO or a synchronizer wrapper, so the two
clock domains (each with its virtual clock) are declared asynchronous and no
path between them is timed.

Resets
~~~~~~

At ``bk_top`` the reset ports are false paths, because they reach only the
reset synchronizers, whose first stage is allowed to go metastable. A unit
laid out alone has the synchronized core reset at its ``rst_n`` port, which
feeds only the unit's registered reset stage (architecture, Clocks and the sample frame), so
there it is timed like any other core input. The stage means that the net
from the synchronizer drives one flop per unit. Before it, that net fanned
out to every register of every unit, and the estimate of the whole design
had it 23.0 ps behind its budget at ``u_integ/rst_n``.

In ``bk_fe`` laid out alone, ``fe_rst_n`` is the output of the sample-side
synchronizer of ``bk_top``, and it enters the core domain only at the first
stage of two reset synchronizers (the unit's own and the read side of the
FIFO). Synthesis timed that entry as data, 40 ps behind, across the clock
groups, and it does not take a false path that ends at a clock. The SDC
therefore cuts every path from the ``fe_rst_n`` port of ``bk_fe``. That
also leaves its release into the sample-side write registers (``bk_fe_write``) untimed
in the unit alone. ``bk_top`` times that release from the register of its
synchronizer, in the 48,876 ps of ``fe_clk``. No other reset port of a unit
feeds only a synchronizer. There are no multicycle paths.

Port audit
~~~~~~~~~~

Every unit output must come from a flop, or from a short cone on flops that
fits the sender's share, and every input must reach its registers within the
receiver's share. ``make port-audit`` checks this mechanically. It
synthesizes each unit alone at its layout size under the budgets and lists
the port paths that miss them, by the synthesis estimate of the layout and
by the path report before repair. An input that reaches an output through
logic alone can never meet the budgets of a unit laid out alone, because it
starts 500 ps after the edge and must leave 350 ps after it.

The table lists every port path that the audit found behind its share, at
the RTL of ``3ba6405`` (the reset stage and the budgets, before the fixes),
and what became of it. Figures are the estimate's slack in picoseconds where
the estimate showed the path, and otherwise the slack before repair (marked
"b.r."), which takes ideal clocks and unbuffered nets. ``bk_host_dma``,
``bk_host_regs`` and ``bk_acqq`` had no port path behind its share.

.. list-table:: Port paths behind their shares (``make port-audit``)
   :header-rows: 1
   :widths: 14 36 12 38

   * - Unit
     - Path
     - Slack (ps)
     - Outcome
   * - ``bk_fe``
     - ``hist_read_bin`` to ``hist_read_data``, through the bin select
     - -399.0
     - fixed: the count is registered in ``bk_fe`` and the register block
       takes it in its execute cycle, so a read takes as many cycles as
       before
   * - ``bk_fe``
     - ``u_events.event_valid`` to ``event_valid``, a flop with 28 loads
     - -78.7
     - no change: after the fixes above, the synthesis of the trial
       layout met the clock with 6 ps to spare without it among its latest
       paths, and its trial layout met setup
   * - ``bk_fe``
     - ``fe_rst_n`` into the read side's reset synchronizer
     - -40.1
     - constrained as asynchronous (Resets, above)
   * - ``bk_snap``
     - ``segment_valid`` to ``capture_req_ready``, through logic
     - -158.5 b.r.
     - fixed: the ready comes from a register that follows the idle state
       of the cycle before
   * - ``bk_snap``
     - ``took`` to ``segment_ready``, through the replay's hold
     - -17.6
     - exception: sender's share 370 ps
   * - ``bk_meas``
     - ``u_build.entry_read`` to ``record``, the output FIFO's read select
     - -17.5
     - fixed: the FIFO head is a register, with the same cycle behaviour
   * - ``bk_lock``
     - ``out_tag`` to ``result_valid`` and ``result``, the select of the
       two result entries
     - -111.9
     - fixed: a registered head takes the same writes as the entries
   * - ``bk_lock``
     - ``thresholds`` to lock stage 6
     - -48.5
     - fixed: the threshold words are registered at the port
   * - ``bk_lock``
     - ``u_nav.symbols`` to ``nav_packet``, the packet select of the
       symbol buffer (not in the audit's lists; a trial layout missed it by
       5.0 ps at WC)
     - -5.0
     - exception: sender's share 360 ps
   * - ``bk_integ``
     - ``host_slot`` to ``host_status_rsp``, the 112-way select of the
       late counts
     - -197.0
     - fixed: the count is registered before the response, which shows
       it as it stood one cycle earlier (integrity specification)
   * - ``bk_integ``
     - ``thresholds``, ``band_ratio`` and ``partner_pair`` into the tail,
       the band check and the status reads
     - -36.8, -483.0 b.r.
     - fixed: the words are registered at the port
   * - ``bk_integ``
     - event inputs of the five sources to their ``*_event_ready``, through
       the arbiter
     - -189.0
     - fixed: every ready is a register behind one skid entry per
       source, and an event that meets no other still enters the queue in
       the cycle it is offered (integrity specification, Events)
   * - ``bk_integ``
     - ``meas_status_req_valid`` to ``meas_status_req_ready``,
       ``reacq_ready`` to ``lock_ready``, ``loop_job_ready`` to
       ``ctx_valid``
     - -190.7, -181.3, -171.8 b.r.
     - exception: feedthroughs of 240 ps each. A skid entry on the status
       request would delay a contended read past the response two cycles
       after the request is taken, which the integrity bench checks, so the
       request path keeps its logic. The other two have not been tried.
       The register part of these readies keeps the sender's share, and
       ``make pnr PNR_UNITS=bk_integ`` at ``0512a81`` missed it by 96.4 ps
       at WC (``u_band.state`` to ``meas_status_req_ready``)
   * - ``bk_integ``
     - ``u_band.state`` to ``band_ready``, and the tail's state to
       ``corr_status_slot`` through the lookup select (found after the fixes
       above, at ``a2e53f9``)
     - -51.0, -44.2
     - exception: sender's share 405 ps
   * - ``bk_integ``
     - ``corr_event`` into the event queue's drop count
     - -12.3 b.r.
     - exception: receiver's share 1,260 ps
   * - ``bk_integ``
     - ``corr_status_generation`` into the update writer's discard count
     - -13.7 b.r.
     - case for the writer's owner
   * - ``bk_code``
     - ``lane_read`` to ``code_req_ready``, through the port arbitration
     - -81.7
     - exception: a feedthrough of 130 ps. A ready from registers alone
       took a waiting request one cycle after the held one finished, and
       the correlator bench checks that it is taken in that same cycle, so
       the change was taken out again
   * - ``bk_code``
     - code RAM read to ``lane_chips``, the row select behind the macros
     - -41.3
     - exception: sender's share 395 ps
   * - ``bk_code``
     - ``acq_code_restart`` into the acquisition code register
     - -24.4
     - exception: receiver's share 1,275 ps
   * - ``bk_acq``
     - ``u_head.job`` to ``bin_result``, the hypothesis adds of the closed
       bin
     - -66.7
     - exception: sender's share 420 ps
   * - ``bk_acq``
     - ``replay_valid`` to ``acq_code_restart``, through logic
     - -31.8
     - fixed: ``bk_snap`` registers the restart beside ``replay_first``
       (``replay_start``) and drives ``acq_code_restart`` itself, in the
       same cycle as before
   * - ``bk_corr_lane``
     - ``r7`` to ``flag_update``, ``r9`` to ``overrun_slot``, ``r6`` to
       ``commit_parity_slot``, the retire FIFO's read to ``fifo_data``
     - -100.5, -27.8
     - exception: these ports face the blocks that the lanes share inside
       ``bk_corr``, which the layout of the whole ``bk_corr`` times whole
   * - ``bk_corr_lane``
     - ``code_parity_error`` to ``code_error``, through logic
     - -42.5
     - exception, as the row above
   * - ``bk_corr``
     - lane ``r6`` to ``state_error_valid``, at the test size of 4 slots per
       lane
     - -102.8
     - exception: sender's share 455 ps
   * - ``bk_corr``
     - ``commit`` to ``commit_ready`` and ``restart`` to
       ``restart_ready``, feedthroughs in the configuration block, and
       ``u_config.visit_valid`` to ``state_error_slot``
     - -315.9, -331.3, -45.0
     - case for the configuration block's owner (the commit path of the
       design review)
   * - ``bk_loop``
     - ``ctx_head`` to ``out``, the select of the context entries
     - -92.9
     - case for the loop's owner

A feedthrough of F ps leaves the unit that its output feeds a receiver's
share of 1,095.6 - F ps, and an exception on a sender's share of S ps leaves
the receiver 1,595.6 - S ps. A receiver's share of R ps leaves the sender
1,595.6 - R ps. ``syn/constraints.sdc`` carries every exception of the table
in one list, ``port_exceptions``, keyed by unit and port, together with the
neighbour port that gives up the same time. For each unit laid out alone it
sets the figure as below, and ``bk_top`` uses none of them.

.. list-table:: Exceptions as the constraints carry them (ps)
   :header-rows: 1
   :widths: 14 30 22 34

   * - Unit
     - Port
     - Exception
     - Neighbour's budget
   * - ``bk_snap``
     - ``segment_ready``
     - output delay 1,375.6 (share 370)
     - ``bk_acq`` ``segment_ready`` input delay 520
   * - ``bk_lock``
     - ``nav_packet``
     - output delay 1,385.6 (share 360)
     - ``bk_host_dma`` ``record`` input delay 510, on the whole bus
   * - ``bk_code``
     - ``lane_read`` to ``code_req_ready``
     - max delay 2,025.6 (feedthrough 130)
     - ``bk_host_regs`` ``code_req_ready`` input delay 780
   * - ``bk_code``
     - ``lane_chips``
     - output delay 1,350.6 (share 395)
     - ``bk_corr_lane`` ``code_chips`` input delay 545
   * - ``bk_acq``
     - ``bin_result``
     - output delay 1,325.6 (share 420)
     - ``bk_acqq`` ``bin_result`` input delay 570
   * - ``bk_code`` and ``bk_corr``
     - ``acq_code_restart``
     - input delay 470.6 (share 1,275)
     - ``bk_snap`` ``replay_start`` output delay 1,425 (share 320.6)
   * - ``bk_integ``
     - ``band_ready``
     - output delay 1,340.6 (share 405)
     - ``bk_meas`` ``band_ready`` input delay 555
   * - ``bk_integ``
     - ``corr_status_slot``
     - output delay 1,340.6 (share 405)
     - ``bk_corr`` ``status_slot`` input delay 555
   * - ``bk_integ``
     - ``corr_event``
     - input delay 485.6 (share 1,260)
     - ``bk_corr`` ``event_out`` output delay 1,410 (share 335.6)
   * - ``bk_integ``
     - ``meas_status_req_valid`` to ``meas_status_req_ready``
     - max delay 2,135.6 (feedthrough 240)
     - ``bk_meas`` ``status_req_ready`` input delay 890
   * - ``bk_integ``
     - ``reacq_ready`` to ``lock_ready``
     - max delay 2,135.6 (feedthrough 240)
     - ``bk_lock`` ``result_ready`` input delay 890
   * - ``bk_integ``
     - ``loop_job_ready`` to ``ctx_valid``
     - max delay 2,135.6 (feedthrough 240)
     - ``bk_lock`` ``ctx_valid`` input delay 890
   * - ``bk_corr``
     - ``state_error_valid``
     - output delay 1,290.6 (share 455)
     - ``bk_integ`` ``state_error_valid`` input delay 605
   * - ``bk_corr_lane``
     - ``flag_update``, ``overrun_slot``, ``commit_parity_slot``,
       ``fifo_data``
     - output delay 1,290.6 (share 455)
     - none, the receivers sit inside ``bk_corr``

A path delay counts the input and output delays of its ports, so the max delay
of a feedthrough of F ps is 500 + F + 1,395.6. Note that the static timer adds the port
clock's source latency to the input's arrival but not to the path delay's
required time (OpenSTA shows this on a one-buffer netlist with a source
latency of 200 ps), so in a unit's own layout a feedthrough is held to F less
that latency. This errs on the tight side, and we keep it rather than
guess the latency in the constraints.

The feedthrough ``code_parity_error`` to
``code_error`` of ``bk_corr_lane`` has no figure from the audit and is not
carried, so the lane's own layout still shows it.

The glue of ``bk_top`` is wiring but for one register, which sums the parity
counts of ``bk_corr``, ``bk_lock`` and ``bk_integ`` for the counter registers.
The lane enable and its register moved into ``bk_fe``, and the AND of
``commit_valid`` and ``commit_ready`` that fed the cancel logic of
``bk_acqq`` is gone, because ``bk_acqq`` and ``bk_integ`` now take the
registered commit and restart notices of ``bk_corr``.

Full-size synthesis
-------------------

``make synth`` builds ``bk_top`` at the product size (28 slots per lane and
512 PEs, every unit) against the WC libraries. Each unit is kept as a module
with its own ports, so the run reports each one, and the netlist keeps the
unit boundaries that the top-level benches watch. Note that ``bk_code`` sits
inside ``bk_corr``, and its figures are not part of the ``bk_corr`` row.

.. list-table:: Full-size synthesis by unit (``make synth`` at ``f68cd97``; cells exclude macros)
   :header-rows: 1
   :widths: 22 14 14 14 36

   * - Unit
     - Cells
     - Registers
     - Area (µm²)
     - Macros
   * - ``bk_fe``
     - 32,864
     - 8,882
     - 5,530
     - none
   * - ``bk_snap``
     - 8,408
     - 2,006
     - 23,257
     - 8 fakeram7_256x256
   * - ``bk_acq`` (512 PEs)
     - 465,885
     - 106,842
     - 69,301
     - 2 fakeregfile_64x64
   * - ``bk_acqq``
     - 22,490
     - 5,256
     - 4,168
     - 4 fakeregfile_64x64
   * - ``bk_code``
     - 16,744
     - 4,295
     - 12,704
     - 28 fakeram7_256x34
   * - ``bk_corr`` (4 lanes of 28 slots)
     - 243,840
     - 75,703
     - 50,966
     - 124 fakeregfile_32x46
   * - ``bk_loop``
     - 34,837
     - 7,678
     - 8,619
     - 42 fakeregfile_32x46
   * - ``bk_lock``
     - 41,937
     - 13,291
     - 15,186
     - 37 fakeregfile_64x64
   * - ``bk_integ``
     - 42,634
     - 9,925
     - 11,514
     - 4 fakeregfile_32x46, 18 fakeregfile_64x64
   * - ``bk_meas``
     - 10,511
     - 3,142
     - 3,328
     - 20 fakeregfile_32x46
   * - ``bk_host_dma``
     - 4,751
     - 1,126
     - 756
     - none
   * - ``bk_host_regs``
     - 35,436
     - 9,441
     - 5,986
     - none
   * - ``bk_top`` glue
     - 245
     - 37
     - 37
     - none
   * - Total
     - 960,582
     - 247,624
     - 211,351
     - 287

Synthesis reports two kinds of slack, and on this design they differ by a
lot. The estimate of the layout counts wire load from the placed area, a
clock tree and the buffers that layout will put on wide nets and ports. It
gives the clock verdict of ``make synth``, and for each unit it lists the
four latest paths of each kind (from a port or a register, to a port or a
register). The path report before repair takes ideal clocks and leaves every
net as synthesis built it, so an inverter that drives fifty loads shows a
slew of several nanoseconds. It lists every endpoint below 100 ps. Neither is
the sign-off figure; that is the routed timing of each unit below.
``build/synth/slack.rpt`` holds both lists, grouped by unit and by start and
end register, and ``tools/README.rst`` says how it is made.

The estimate moves by tens of picoseconds between runs of nearly the same
design, and the whole design reads worse than the figures that the same run
gives each unit. The latest path of the whole, which decides the verdict, is
often one that the units' figures do not list at all. We therefore fix paths
from the list of every endpoint near the clock rather than from the latest
path of one run, and a path needs some margin in its unit's figures before
the whole can pass.

.. list-table:: Full-size slack at WC (``make synth``)
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before the fixes below (RTL of ``b3f306e``)
     - Now (``f68cd97``)
   * - Slack by the estimate of the layout, ``clk`` (the clock verdict)
     - -85.0 ps (missed)
     - -48.0 ps (missed)
   * - Latest path of the whole
     - ``u_acq/u_head.plan_left`` to ``u_acq/u_head.segment_length``
     - ``u_acqq/u_build.divisor`` to ``u_acqq/u_build.difference``
   * - Estimate paths listed, below 100 ps, below 50 ps
     - 168, 133, 114
     - 167, 133, 111
   * - Worst estimate path of the units' figures
     - -37.4 ps (``bk_corr`` event output)
     - -38.7 ps (``bk_corr`` event output)
   * - Worst slack before repair
     - -1,824.9 ps
     - -1,604.7 ps
   * - Total negative slack before repair
     - -708,151 ps
     - -670,596 ps
   * - Endpoints before repair below 100 ps, below 50 ps, below 0 ps
     - 9,695, 7,371, 4,597
     - 11,155, 7,071, 4,431

The RTL of the first column is that of ``b3f306e``, run with the endpoint
report of ``d12264c``, which changes no RTL. ``make synth`` fails on its
clock check in both runs. The fixes below took the latest path out of
``bk_acq``, and the latest path of the whole is now the period division of
a reacquisition job in ``bk_acqq``, where the unit's own figures put the
path from the remainder into the same register at 14.1 ps. The fixes
add 13,815 cells, nearly all of them in ``bk_acq``, where each PE now holds
its 10 term bits in registers.

The histograms count the estimate paths below 100 ps (at most sixteen per
unit) and the endpoints below 100 ps before repair, and each bin holds its
lower bound. Paths from a register
straight to an output port are in the first one, and most of the negative
ones are of that kind (see below).

.. list-table:: Estimate paths below 100 ps, bins of 25 ps (``make synth``)
   :header-rows: 1
   :widths: 40 30 30

   * - Slack (ps)
     - Before (``b3f306e``)
     - Now (``f68cd97``)
   * - -50 to -25
     - 8
     - 4
   * - -25 to 0
     - 43
     - 43
   * - 0 to 25
     - 45
     - 41
   * - 25 to 50
     - 18
     - 23
   * - 50 to 75
     - 11
     - 13
   * - 75 to 100
     - 8
     - 9

.. list-table:: Endpoints below 100 ps before repair, bins of 50 ps (``make synth``)
   :header-rows: 1
   :widths: 40 30 30

   * - Slack (ps)
     - Before (``b3f306e``)
     - Now (``f68cd97``)
   * - below -250
     - 559
     - 545
   * - -250 to -200
     - 38
     - 35
   * - -200 to -150
     - 290
     - 294
   * - -150 to -100
     - 699
     - 660
   * - -100 to -50
     - 1,194
     - 1,355
   * - -50 to 0
     - 1,817
     - 1,542
   * - 0 to 50
     - 2,774
     - 2,640
   * - 50 to 100
     - 2,324
     - 4,082

Below about -250 ps the report before repair is made of a few nets with
large fan-out. One bit of the job register of the integrity head
(``u_head.loop_job_dump``) drives the 42 address pins of the loop's state
macros and more, and one bit of lane 0's stage 9 register (``r9``) reaches
the event merge and the retire FIFOs of other lanes, because synthesis has
merged equal registers of the lanes. Layout buffers such nets, and the
estimate does not list them.

Most estimate paths with negative slack are a flop and the buffer that
drives an output port: the event outputs of ``bk_corr``, ``bk_fe``,
``bk_meas`` and ``bk_acqq``, the result port of ``bk_acq``, the packets of
``bk_lock``, the threshold and ring words of ``bk_host_regs`` and the code
port of ``bk_code``. No logic in front of the flop can shorten such a path,
so they are a matter of the port budgets (see Constraints), and each is the
first half of a crossing path that the whole design times in one piece.


Paths fixed in the RTL
----------------------

The endpoint list of the run at ``b3f306e`` was grouped by unit and by start
and end register, and every group in the units below that was under 100 ps
in the units' estimate, or far behind before repair through logic rather
than fan-out, was fixed in one pass. The table gives the group with its
figure in that run and in the run at ``f68cd97`` (``make synth`` both).
"Estimate" is the units' figure and "before repair" the path report, and a
group that a run no longer lists below 100 ps by the estimate is marked as
not listed. Unless the last column says otherwise, no cycle changes.

.. list-table:: Fixes from the endpoint list (``make synth`` at ``b3f306e`` and ``f68cd97``)
   :header-rows: 1
   :widths: 16 34 34 16

   * - Unit
     - Group
     - Fix
     - Now
   * - ``bk_acq``
     - Pass plan of the head (``u_head.plan_left`` to
       ``u_head.segment_length``), the latest path of the whole (-85.0 ps),
       -244.1 ps before repair. A compare, a select and an add in the one
       planning cycle.
     - The pass extension is formed every cycle from the plan, and a new
       state after the planning state adds the code length. The first
       segment of a job is offered one cycle later (see the acquisition
       specification). Later segments wait in the replay's two-entry
       buffer, so no pass moves.
     - not listed, -120.6 ps before repair (``u_head.total_length``)
   * - ``bk_acq``
     - Plan step on the replay's ready (``u_head.state`` to
       ``u_head.plan_freq``), -157.9 ps before repair.
     - The next bin frequency, hypothesis count and address are summed every
       cycle, so the push only loads registers.
     - not listed before repair
   * - ``bk_acq``
     - PE coherent sums (``code_q`` and ``fresh`` to ``sum_i`` and
       ``sum_q``), -7.8 ps by the estimate, 3,348 endpoints down to
       -167.1 ps before repair. The code chip's fan-out and the negation, or
       the clear of a fresh interval, sat in front of a 20-bit add.
     - The sample times the code is registered beside the stream registers
       from the upstream PE's registers, and a fresh interval picks the term
       after the add.
     - -1.4 ps by the estimate. Before repair, ``fresh`` now drives the
       select of 40 bits and reads -186.8 ps.
   * - ``bk_meas``
     - Epoch step (``u_epoch.state`` to ``u_epoch.epoch_index``), 12.3 ps by
       the estimate, -101.5 ps before repair. The 48-bit step was summed in
       the cycle that loaded it.
     - The step is summed in the test cycle into ``next_stepped``, and the
       step cycle only loads it.
     - not listed
   * - ``bk_integ``
     - Between-band product (``u_band.product_index`` to ``u_band.partial``),
       10.7 ps by the estimate, -228.7 ps before repair. The chunk and ratio
       byte were picked in front of the 16 x 8 multiply.
     - The operands are picked a cycle ahead, when the check starts and when
       the previous product is added.
     - not listed, -117.8 ps before repair (the multiply)
   * - ``bk_integ``
     - Status as of the epoch into ``meas_status_rsp``, 9.0 ps by the
       estimate. The stamp test behind the RAM read was a 48-bit
       subtraction.
     - The sign of the difference is taken as a compare of the low 47 bits
       and the top bits, which the integrity tail's stamp tests share.
     - not listed, 37.1 ps before repair
   * - ``bk_host_regs``
     - Register read mux (``u_bus.word_addr`` to ``u_bus.local_read_q``),
       9.5 ps by the estimate, -98.3 ps before repair.
     - Each group's read word is registered in the decode cycle, and the
       group is picked in the execute cycle.
     - 46.9 ps by the estimate (``tables_read_q``)
   * - ``bk_host_dma``
     - Drop count of a ring from the enable, the arbiter and the response
       (76.2 ps by the estimate, -202.9 ps before repair).
     - The count plus one and plus two are formed from the count alone, and
       the drop flags only select.
     - not listed, 61.0 ps before repair
   * - ``bk_lock``
     - Threshold words into lock stage 6, -0.2 ps by the estimate (a port
       path from the threshold registers of ``bk_host_regs``).
     - The words are registered on entry. bk_lock sees a threshold write one
       cycle later than the other units (integrity specification).
     - 16.0 ps by the estimate
   * - ``bk_lock``
     - Row RAM read into stage 2, 0.6 ps by the estimate. The old
       deviation's leading one waited for the row parity and the reset
       select.
     - The leading one is found on the row as read, and the reset picks it.
     - not listed, 74.2 ps before repair
   * - ``bk_lock``
     - Stage 2 into stage 3, 22.4 ps by the estimate, -229.4 ps before
       repair. The power levels added a threshold to the log of the
       deviation behind its shift and table.
     - The upper half of each level is formed for both carries and picked by
       the carry of the table part.
     - 21.4 ps by the estimate, -221.2 ps before repair

Groups left
~~~~~~~~~~~

The latest path of the whole is now the period division of ``bk_acqq``
(``u_build.divisor`` to ``u_build.difference``). Of the other groups below
100 ps, these are open, by where they sit:

* Register-to-port paths of one flop and a port buffer (see Full-size
  synthesis above), and the feed-through ports of ``bk_corr`` into
  ``bk_code``. These rest on the port budgets.
* The commit path: ``commit_ready`` of ``bk_corr`` into ``commit_taken``
  of ``bk_acqq`` through the glue (-32.5 ps by the estimate of the whole),
  and ``commit_taken`` into the chain configuration of ``bk_integ``
  (28.2 ps). ``commit_ready`` is formed in ``bk_corr_config`` from the
  offered restart and the commit's slot, and registering ``commit_taken``
  in the glue would let a commit that is taken in the cycle before the
  queue decides on its handoff miss the cancel.
* The fan-out of the synchronized core reset into the units (-23.0 ps into
  ``bk_integ``), which a registered reset stage in each unit removes.
* ``bk_acqq`` (the job build, the handoff state and the request search),
  ``bk_loop`` and its CORDIC, the configuration block of ``bk_corr``, the
  shadow check of a lane (``r1_offset`` to ``u_check.r2``, -4.4 ps, a
  select of 162 loads in front of the parity tree) and the integrity tail
  and update writer. These units were not changed here.
* The DC removal accumulator of ``bk_fe`` (65.9 ps by the estimate) and
  its underflow count (89.1 ps at ``b3f306e``), two wide adds that
  synthesis builds as ripple chains while the estimate leaves them room,
  and the stage 2 to 3 path of ``bk_lock`` above, which the carry select
  of the power levels did not move.

Earlier fixes
~~~~~~~~~~~~~

The fixes below came from earlier full-size runs, each before its fix,
either by the estimate of the whole design or in the units' figures, and
they stay in the design. The figures of the first two rows are from a
report before repair that did not yet contain ``bk_snap`` and ``bk_acq``.
Two of them add cycles to a multi-cycle step whose length the
specification does not give, and those that move a visible signal by a
cycle (an interrupt bit, a counter) come with the new timing in the
interface and integrity specifications.

.. list-table:: Earlier fixes (``make synth`` before each)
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

Banksia-GNSS interface specification
====================================

Banksia-GNSS takes four 4-bit complex sample streams at the front-end port and
is run by software through a 32-bit AXI4-Lite slave. It writes measurement
records, navigation symbol packets and acquisition results into three rings in
memory through a 64-bit AXI4 master, and raises one level interrupt. This
document fixes everything that can be seen at those ports, so the reference
model and the tests can be written from it alone.

Two builds exist. The product has 28 slots per lane (112 slots, 56 pairs) and
a frame of 28 core cycles. The test build, picked by ``SLOTS_PER_LANE = 4`` at
the top, has 4 slots per lane (16 slots, 8 pairs), a frame of 16 core cycles
and 16 acquisition PEs. Where a number below depends on the build it is
written as ``SLOTS`` (total slots), ``PAIRS`` (``SLOTS / 2``) or
``FRAME_CYCLES``.

Ports
-----

All core-side ports are sampled on the rising edge of ``clk``. The front-end
port is sampled on the rising edge of ``fe_clk``.

==================  =====  =====  =======  ==================================================
Port                Dir    Width  Clock    Description
==================  =====  =====  =======  ==================================================
``clk``             in     1               Core clock, 572.88 MHz in the product
``rst_n``           in     1      async    Core reset, active low
``fe_clk``          in     1               Sample clock, 20.46 MHz in the product
``fe_rst_n``        in     1      async    Sample-side reset, active low
``fe_valid``        in     1      fe_clk   A sample is present; low marks a gap
``fe_data``         in     32     fe_clk   Four streams, see below
``s_axil_awaddr``   in     20     clk      Write address (byte address)
``s_axil_awprot``   in     3      clk      Ignored
``s_axil_awvalid``  in     1      clk
``s_axil_awready``  out    1      clk
``s_axil_wdata``    in     32     clk
``s_axil_wstrb``    in     4      clk      Must be ``4'b1111``
``s_axil_wvalid``   in     1      clk
``s_axil_wready``   out    1      clk
``s_axil_bresp``    out    2      clk      ``OKAY`` (0) or ``SLVERR`` (2)
``s_axil_bvalid``   out    1      clk
``s_axil_bready``   in     1      clk
``s_axil_araddr``   in     20     clk      Read address (byte address)
``s_axil_arprot``   in     3      clk      Ignored
``s_axil_arvalid``  in     1      clk
``s_axil_arready``  out    1      clk
``s_axil_rdata``    out    32     clk
``s_axil_rresp``    out    2      clk      ``OKAY`` (0) or ``SLVERR`` (2)
``s_axil_rvalid``   out    1      clk
``s_axil_rready``   in     1      clk
``m_axi_awid``      out    4      clk      Ring number (0 to 2)
``m_axi_awaddr``    out    40     clk      Ring base + 64 x record index
``m_axi_awlen``     out    8      clk      Always 7 (8 beats)
``m_axi_awsize``    out    3      clk      Always 3 (8 bytes)
``m_axi_awburst``   out    2      clk      Always 1 (INCR)
``m_axi_awlock``    out    1      clk      Always 0
``m_axi_awcache``   out    4      clk      From ``DMA_CTRL``
``m_axi_awprot``    out    3      clk      From ``DMA_CTRL``
``m_axi_awvalid``   out    1      clk
``m_axi_awready``   in     1      clk
``m_axi_wdata``     out    64     clk      Record word, beat b carries word b
``m_axi_wstrb``     out    8      clk      Always ``8'hFF``
``m_axi_wlast``     out    1      clk      High on the eighth beat
``m_axi_wvalid``    out    1      clk
``m_axi_wready``    in     1      clk
``m_axi_bid``       in     4      clk
``m_axi_bresp``     in     2      clk      ``SLVERR`` or ``DECERR`` is an error
``m_axi_bvalid``    in     1      clk
``m_axi_bready``    out    1      clk
``irq``             out    1      clk      Level interrupt
==================  =====  =====  =======  ==================================================

``fe_data`` holds stream s in bits ``[8s+7:8s]``, with I in the upper nibble
``[8s+7:8s+4]`` and Q in ``[8s+3:8s]``, both two's complement. The streams
are, in order of s: antenna 0 band 0, antenna 0 band 1, antenna 1 band 0,
antenna 1 band 1. For example ``fe_data = 32'h0000_00F1`` puts I = -1 and
Q = 1 on antenna 0 band 0 and zero on the other three.

The AXI4 master has only write channels. It never reads.

Clocks and resets
-----------------

``clk`` is exactly ``FRAME_CYCLES`` times ``fe_clk`` and both come from one
reference (28 in the product, 16 in the test build). Each domain has its own
active-low asynchronous reset, which is asserted at once and released inside
the design through a two-stage reset synchronizer.

Inside the core domain the synchronized reset passes through one more
register in each unit before it reaches the unit's logic, so all units leave
reset on the same edge. Counting the rising edges of ``clk`` after ``rst_n``
rises:

.. list-table:: Core reset release
   :header-rows: 1
   :widths: 60 40

   * - Event
     - ``clk`` edge after ``rst_n`` rises
   * - Reset synchronizer releases
     - 2
   * - Every unit leaves reset (its reset stage releases)
     - 3
   * - First frame: sample index 0, ``frame_cycle`` 0, ``frame_start`` high
     - the cycle between edges 3 and 4
   * - Frame timer first advances
     - 4
   * - ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` first high
     - 4
   * - A request presented in the first cycle after the release is accepted
     - 5

Counting the rising edges of ``fe_clk`` after ``fe_rst_n`` rises, the fe side
leaves reset at edge 2. The FIFO's write side has a two-stage synchronizer of
its own, so the first FIFO entry is written at edge 5, from ``fe_valid`` and
``fe_data`` as sampled at that edge, and the samples at edges 1 to 4 are
ignored.

While ``rst_n`` is low every core register returns to its reset value,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low,
``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid`` and ``m_axi_wvalid``
are low, and ``irq`` is low. The slave ready signals stay low for four
``clk`` cycles after ``rst_n`` rises, so a request presented in the first
cycle after reset is held by the master until edge 5. A transfer that is
in progress when ``rst_n`` falls is lost and gets no response. A burst of the
AXI4 master that is in progress when ``rst_n`` falls is cut short, so the
interconnect and memory behind it must be reset with the core. A write
response that arrives after the reset is ignored.

Samples at the front-end port are ignored while either reset is asserted.

A reset of the fe domain alone empties the sample FIFO. The core keeps
running, frames find the FIFO empty and become blank, and slots keep their
NCOs moving on blank samples. A short fe reset therefore need not cost lock.
When ``fe_rst_n`` rises, writes resume and the core side primes again at 8
entries.

The core side takes the fall of ``fe_rst_n`` through a two-stage synchronizer
on ``clk``. Counting the rising edges of ``clk`` from the first one that
samples ``fe_rst_n`` low (edge 1, which ends the cycle in which it falls), the
FIFO reads as empty from edge 2 on, until entries written after the release
reach the core side. The entry of frame n is popped in ``frame_cycle``
``FRAME_CYCLES - 2`` of frame n - 1, so the first blank frame is the first one
whose pop cycle starts at edge 2 or later:

* ``fe_rst_n`` falls in the pop cycle or in the cycle before it: the pop still
  takes its entry, frame n uses it and frame n + 1 is the first blank frame;
* ``fe_rst_n`` falls two or more cycles before the pop cycle: frame n is the
  first blank frame.

With ``FRAME_CYCLES`` = 28, a fall in ``frame_cycle`` 0 to 24 of frame m makes
frame m + 1 the first blank frame, and a fall in cycle 25, 26 or 27 makes it
frame m + 2. If the core side was primed, exactly one underflow is counted, in
the first blank frame, and the frames after it are blank and count nothing
until the core side has primed again. Entries still in the FIFO at edge 2 are
dropped without being counted.

A reset of the core domain alone clears all core state (slots, queues,
registers, counters and the sample index). The code RAMs keep their contents.
The fe side writes nothing into the FIFO while the core side is in reset and
until the core reset has passed through its synchronizer, so the first frame
after core reset starts from an empty FIFO.

Sample ingress
--------------

The core works in frames. ``frame_cycle`` counts 0 to ``FRAME_CYCLES - 1``
and free-runs from the end of core reset, and a frame starts at
``frame_cycle`` 0. It never waits for data. The 48-bit sample index is 0 in
the first frame after core reset and increments by one at every frame start,
so it counts real time in sample periods. Lane slot offset c is visited at
``frame_cycle`` c, and the cycles from ``SLOTS_PER_LANE`` to
``FRAME_CYCLES - 1`` are idle.

The fe side writes one FIFO entry on every ``fe_clk`` edge out of fe reset:
blank = ``!fe_valid``, samples = ``fe_data`` when ``fe_valid`` is high and
zero otherwise. The FIFO holds 16 entries. A write into a full FIFO is dropped
and counted as an overflow.

The core side keeps a flag called primed, which is cleared by core reset and
by an underflow. While it is clear, the core side waits until the FIFO holds 8
or more entries and then sets it. At each frame start:

* primed and the FIFO not empty: one entry is popped and this frame uses it;
* primed and the FIFO empty: the frame is blank, the underflow count
  increments and primed clears;
* not primed: the frame is blank and nothing is counted.

A blank frame has all samples zero and its blank flag set. NCOs advance on
blank samples exactly as on real ones and nothing is accumulated, so every
slot skips a gap identically. A popped entry whose blank flag is set (written
while ``fe_valid`` was low) increments the gap count.

While ``CONTROL.ENABLE`` is 0 every unit after ingress sees each frame as
blank. The FIFO, priming and the three counters behave as above whatever the
enable.

DC removal
~~~~~~~~~~

DC is removed per stream and separately for I and Q, with the shift k from
``INGRESS_CTRL.DC_SHIFT``. k = 0 bypasses it (output equals input). Each
component keeps a signed 24-bit state ``acc``, reset to 0, which holds
the running mean times 2^16. For every non-blank sample x (signed 4 bits)::

    y   = sat4(x - ((acc + 2**15) >>> 16))          # acc before this update
    acc = acc + (((x <<< 16) - acc) >>> k)           # at least 26 bits, kept in 24

Shifts are arithmetic and ``sat4`` saturates to -8..7. The update cannot
overflow 24 bits because the mean stays within plus or minus 8. Blank samples
leave ``acc`` unchanged and give y = 0. The update runs for every non-blank
sample whatever k is, so with k = 0 ``acc`` simply follows x x 2^16 while the
output bypasses it. Writing k clears nothing, and a new k takes effect at a
frame boundary within one frame of the write.

Ingress counters
~~~~~~~~~~~~~~~~

``UNDERFLOW_COUNT``, ``OVERFLOW_COUNT`` and ``GAP_COUNT`` are 32-bit, wrap,
and are cleared only by core reset. Overflows happen in the fe domain and are
carried into the core domain, where they become visible a few ``clk`` cycles
later.

Register access
---------------

Registers are 32 bits wide at word-aligned byte addresses. Address bits
``[1:0]`` are ignored. The slave handles one read and one write at a time.
When a write (address and data both present) and a read are waiting in the
same cycle, the write is performed first and the read returns the value after
the write. Responses are held until ``s_axil_bready`` or ``s_axil_rready`` is
high.

An access gets ``SLVERR`` in these cases, and nothing is written:

* the address is not in the map below (reads return 0);
* a write with ``s_axil_wstrb`` other than ``4'b1111``;
* the register names its own refusal rule (commit, job push, ring and epoch
  registers, slot status index);
* a code RAM read with a parity error (the data is still returned).

Writes to read-only registers and to reserved registers are ignored with
``OKAY``. Read-only and reserved fields of a writable register ignore the
written value, and reserved fields read 0. Write-only registers read 0.

Access types used below:

=====  ====================================================================
Type   Meaning
=====  ====================================================================
RW     Read and write
RO     Read only, set by hardware
W1C    Read; writing 1 to a bit clears it, writing 0 has no effect
WO     Write only; the write itself is the action, reads return 0
RL     Read only; reading it latches the companion high word
mix    Fields of different types, each given in the register's row
=====  ====================================================================

Accesses complete in a few cycles, except those that wait for another unit:
a code RAM access (up to 4 frames), a commit (until the correlator takes it), a
job push, a slot status read and an acquisition result read. The response is
returned only when the access is complete.

Address map
-----------

===================  =============================================================
Range                Contents
===================  =============================================================
0x00000 to 0x003FF   Global control and status, sample index, ingress, interrupts,
                     events, counters, epochs, histograms
0x00400 to 0x004FF   DMA rings and DMA control
0x00500 to 0x005FF   Acquisition job staging, push and status
0x00800 to 0x00FFF   Slot config staging, commit, slot status
0x01000 to 0x01FFF   Gold taps, secondary codes, loop coefficients, thresholds,
                     band ratio, band partners
0x02000 to 0x023FF   Acquisition result register file
0x10000 to 0x17FFF   Code RAMs of lanes 0 to 3
===================  =============================================================

Global registers
~~~~~~~~~~~~~~~~

=======  =================  ====  ===========  =========================================================
Offset   Name               Type  Reset        Fields
=======  =================  ====  ===========  =========================================================
0x000    ``ID``             RO    0x424B4753   Fixed identifier (ASCII "BKGS")
0x004    ``VERSION``        RO    0x00010000   [31:16] major 1, [15:0] minor 0
0x008    ``BUILD_CONFIG``   RO    see below    [7:0] slots per lane, [15:8] frame cycles, [27:16] PEs,
                                               [31:28] lanes
0x00C    ``CONTROL``        RW    0            [0] ENABLE
0x010    ``STATUS``         RO    0            [0] PRIMED, [1] EVENT_PENDING, [2] ACQ_BUSY,
                                               [3] JOB_QUEUE_FULL
0x014    ``SCRATCH``        RW    0            [31:0] free for software
0x020    ``SAMPLE_LO``      RL    0            [31:0] sample index bits 31:0
0x024    ``SAMPLE_HI``      RO    0            [15:0] sample index bits 47:32, as latched
=======  =================  ====  ===========  =========================================================

``BUILD_CONFIG`` reads 0x42001C1C in the product (4 lanes, 512 PEs, frame 28,
28 slots per lane) and 0x40101004 in the test build (4 lanes, 16 PEs, frame
16, 4 slots per lane).

``CONTROL.ENABLE`` gates the use of samples as described under Sample
ingress, and a change takes effect at the next frame boundary. It resets to 0,
so software sets it once slots are configured.

``SAMPLE_LO`` returns the current sample index bits 31:0 and, in the same
cycle, copies bits 47:32 into ``SAMPLE_HI``. Reading ``SAMPLE_LO`` then
``SAMPLE_HI`` therefore gives one consistent 48-bit value. ``SAMPLE_HI`` read
on its own returns whatever was latched last (0 after reset).

``STATUS.PRIMED`` is the ingress primed flag. ``EVENT_PENDING`` is 1 while the
event queue holds an entry. ``ACQ_BUSY`` and ``JOB_QUEUE_FULL`` mirror
``ACQ_STATUS``.

Ingress registers
~~~~~~~~~~~~~~~~~

=======  ====================  ====  =====  ==================================================
Offset   Name                  Type  Reset  Fields
=======  ====================  ====  =====  ==================================================
0x040    ``INGRESS_CTRL``      RW    0      [3:0] DC_SHIFT (k; 0 bypasses DC removal),
                                            [8] GAP_EVENT_OFF, [9] BLANK_EVENT_OFF
0x044    ``BLANK_CTRL``        RW    0      [7:0] threshold of stream 0, [15:8] stream 1,
                                            [23:16] stream 2, [31:24] stream 3
0x048    ``INGRESS_WINDOW``    RW    0      [23:0] window length in samples (0 stops windows)
0x04C    ``STUCK_STATUS``      RO    0      [31:0] fe_data bits stuck in the last window
0x050    ``UNDERFLOW_COUNT``   RO    0      [31:0] frames that found the FIFO empty while primed
0x054    ``OVERFLOW_COUNT``    RO    0      [31:0] fe writes dropped by a full FIFO
0x058    ``GAP_COUNT``         RO    0      [31:0] popped entries written while fe_valid was low
0x05C    ``BLANK_HOLD``        RW    0      [7:0] hold of stream 0 in samples, [15:8] stream 1,
                                            [23:16] stream 2, [31:24] stream 3
0x060    ``WINDOW_STATUS``     RO    0      [15:0] SEQUENCE, windows finished (wrapping),
                                            [16] VALID
0x064    ``WINDOW_END_LO``     RL    0      [31:0] sample index of the last frame of the last
                                            finished window, bits 31:0
0x068    ``WINDOW_END_HI``     RO    0      [15:0] bits 47:32, as latched
0x06C    ``STUCK_LEVEL``       RO    0      [31:0] value of each fe_data bit over the last window
0x070    ``BLANK_COUNT0``      RO    0      [31:0] blanked samples of stream 0
0x074    ``BLANK_COUNT1``      RO    0      [31:0] blanked samples of stream 1
0x078    ``BLANK_COUNT2``      RO    0      [31:0] blanked samples of stream 2
0x07C    ``BLANK_COUNT3``      RO    0      [31:0] blanked samples of stream 3
0x090    ``GAP_RUN_COUNT``     RO    0      [31:0] gap runs, each popped gap entry that starts one
0x094    ``BLANK_RUN_COUNT``   RO    0      [31:0] pulse runs, each stream's blanked sample that
                                            starts one, summed over the four streams
0x200    ``HISTOGRAM``         RO    0      128 words to 0x3FF, [23:0] count of one bin
=======  ====================  ====  =====  ==================================================

Pulse blanking
~~~~~~~~~~~~~~

Each stream has a threshold T and a hold H, one byte each in ``BLANK_CTRL``
and ``BLANK_HOLD``. The power of a sample is I^2 + Q^2 of the 4-bit values as
they came from the port, before DC removal, so it runs from 0 to 128. A
sample is hit when T is not 0 and its power is T or more. A pulse from the
signal generator saturates both components and gives a power of 98 to 128,
while noise at the usual levels stays far below 64, so a threshold near 80
is a reasonable start. T = 0 turns the detection of that stream off.

Each stream keeps a hold counter, cleared by core reset. Frames are taken in
order and for each stream:

* a non-blank frame whose sample is hit is blanked, and the counter is loaded
  with H;
* otherwise, if the counter is not 0, the sample is blanked if the frame is
  not blank, and the counter decrements;
* otherwise the sample passes.

The counter runs in sample periods, so blank frames (gaps, underflows) count
down the hold as well without being blanked themselves. For example, with
H = 3 a single hit at sample 100 blanks samples 100 to 103, and a gap at
samples 101 and 102 leaves only 100 and 103 blanked. T and H are read at each
frame, and a change takes effect within one frame of the write. Setting T to
0 stops new hits but lets a running hold finish.

A blanked sample has I = 0 and Q = 0 in the frame. It does not update the DC
accumulators of its stream, as if it were blank. The frame's blanked flag is
set only when all four streams are blanked, and the lanes and the capture
then skip that frame as they skip a blank one. Otherwise they take the zeros
of the blanked streams, which add nothing to any accumulator, so every slot
and the capture see the same samples. Each blanked sample increments the
``BLANK_COUNT`` of its stream (32 bits, wrapping, cleared by core reset
only), and the count is visible from the cycle after the ``frame_start`` of
its frame.

Ingress window, histograms and stuck bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One window serves the amplitude histograms and the stuck-bit check. It is
``INGRESS_WINDOW`` frames long, counted in sample periods, so blank frames
take their place in a window like any other. Windows follow back to back.
Writing ``INGRESS_WINDOW`` (with any value) abandons the window in progress
and its counts, and the next window starts with the next frame boundary
after the write (within one frame of it).
The write acts in the cycle its response is offered (``s_axil_bvalid``
rises). A window whose last frame has reached its cycle 2 by then (counting
that frame's ``frame_start`` cycle as 0) is no longer abandoned and is
published as usual. For example, a write answered in cycle 1 of a window's
last frame abandons that window, and one answered in cycle 2 is followed by
its publication in cycle 3.
A length of 0 stops windows. Nothing already published is cleared by the
write.

Over a window the ingress counts, for every non-blank frame and every stream
not blanked in that frame, the I value and the Q value of the sample as it
came from the port (before DC removal) into 16 bins per component. At the
end of the window the counts are published in ``HISTOGRAM`` in one cycle,
replacing the previous window's, and counting starts again from zero for the
next window. Bin b of component c of stream s is at::

    0x200 + 0x80 x s + 0x40 x c + 4 x b      (c = 0 for I, 1 for Q; b = value + 8)

so the count of I = -8 on stream 0 is at 0x200, and that of Q = 7 on stream 3
at 0x3FC. Each count has 24 bits and cannot wrap, because a window is at most
2^24 - 1 frames. The sum of the 16 bins of a component is the number of
samples that the window counted for that stream.

Over the same window every bit of ``fe_data`` is followed across the
non-blank entries of the window (as written at the port, blanked or not). A
bit is stuck in a window when the window holds at least 64 such entries and
the bit had one value in all of them. A bit that changes once in the window is
therefore not stuck. At the window end ``STUCK_STATUS`` is replaced by the
window's stuck bits and ``STUCK_LEVEL`` by the value that each bit held last
(meaningful where the bit is stuck). A window with fewer than 64 non-blank
entries leaves both registers as they are. A stuck bit is reported and
nothing else. Its samples pass on unchanged, because a stuck low bit costs
little and software is better placed to decide whether to stop using the
stream.

Also at each window end ``WINDOW_STATUS.SEQUENCE`` increments,
``WINDOW_STATUS.VALID`` is set, ``WINDOW_END`` is set to the sample index of
the window's last frame, an ``FE_WINDOW`` event is queued and
``IRQ_STATUS.FE_WINDOW`` is set. The window registers all change at one
clock edge and read their new values from cycle 3 of the window's last frame
(counting the ``frame_start`` cycle as 0), and the interrupt bit is set one
cycle later. The bit number of
``fe_data`` is 8s + 4 + b for bit b of I and 8s + b for bit b of Q on stream
s, as in the port layout.

Software reads a histogram by reading ``WINDOW_STATUS``, the bins it needs
and ``WINDOW_STATUS`` again. If ``SEQUENCE`` did not change, all the bins
come from the window that ``WINDOW_END`` names. Otherwise a window ended in
between and the read is repeated. A window of 1,024 samples leaves about
14,000 core cycles in the product for the reads, which is ample. Reading
``WINDOW_END_LO`` latches ``WINDOW_END_HI`` in the way ``SAMPLE_LO`` does.

Ingress events and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the five ingress conditions sets an interrupt bit every time it
occurs and queues an event as below. The event index is the sample index of
the frame in which the condition occurred (for an overflow, the index when
the core side saw it, as before).

=============  ====================  ======================================================
Condition      Interrupt bit         Event
=============  ====================  ======================================================
Underflow      ``FE_UNDERFLOW``      ``FE_UNDERFLOW`` at every underflow
Overflow       ``FE_OVERFLOW``       ``FE_OVERFLOW`` at every dropped write
Gap            ``FE_GAP``            ``FE_GAP`` at a popped gap entry whose previous popped
                                     entry was not a gap entry, or which is the first
                                     popped since core reset
Stuck bit      ``FE_STUCK``          ``FE_WINDOW`` with NEW_STUCK set, at a window end where
                                     a bit is stuck that was not set in ``STUCK_STATUS``
Pulse          ``FE_BLANK``          ``FE_BLANK`` per stream, at a blanked sample whose
                                     previous frame did not blank that stream
=============  ====================  ======================================================

``FE_GAP``, ``FE_BLANK`` and ``FE_STUCK`` in ``IRQ_STATUS`` are set by every
popped gap entry, every blanked sample and every window end with a newly
stuck bit. Because a gap or a pulse train can make many events, the gap and
blank events can be turned off with ``INGRESS_CTRL.GAP_EVENT_OFF`` and
``BLANK_EVENT_OFF``, while the counters and interrupt bits still work. Each
ingress event source holds one event until the queue takes it. A gap or
blank event that arises while the previous one of the same source still
waits is merged into it, which can only happen while many sources compete for
the queue in the same few cycles. The merged event keeps the index and detail
of the one that waited. Merging never loses a count: ``GAP_RUN_COUNT`` and
``BLANK_RUN_COUNT`` count every run start, exactly the conditions of the
``FE_GAP`` and ``FE_BLANK`` events above, whether the event was queued,
merged, dropped by a full queue or turned off. They are 32-bit, wrap, are
cleared by core reset only, and are visible from the cycle after the
``frame_start`` of the frame that starts the run. Four streams that start a
pulse in one frame add 4 to ``BLANK_RUN_COUNT``.

An ingress event waits from the cycle its condition occurs until the
integrity manager accepts it into its skid entry, whether it sits in its
source's holding register or in the port's output register, and a gap or
blank run that starts in that time merges into it. An event in the skid entry
no longer merges, so under contention the next run makes an event of its own. An ``FE_WINDOW`` event whose window ends while the previous ``FE_WINDOW``
event still waits merges in the same way, so the waiting event keeps its
``SEQUENCE``, index and detail. ``WINDOW_STATUS``, ``STUCK_STATUS`` and
``IRQ_STATUS.FE_STUCK`` still see every window, and software finds the merged
windows from the step between the ``SEQUENCE`` of two events. The histograms
it reads are those of the last finished window in any case.

Resets and the ingress state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Core reset clears every ingress register and all ingress state: the
counters, both histograms, the window position and ``SEQUENCE``,
``WINDOW_END``, ``STUCK_STATUS``, ``STUCK_LEVEL``, the hold counters and the
held events. As ``INGRESS_WINDOW`` and ``BLANK_CTRL`` reset to 0, no window
runs and nothing is blanked until software sets them. A reset of the fe
domain alone clears none of them. The core keeps making frames, which are
blank until the FIFO has primed again, so the window in progress goes on,
counts nothing for those frames and ends on time, and hold counters keep
counting down. If that leaves the window with fewer than 64 non-blank
entries, the stuck registers keep their values.

Interrupts
~~~~~~~~~~

=======  ==================  ====  =====  =======================================
Offset   Name                Type  Reset  Fields
=======  ==================  ====  =====  =======================================
0x080    ``IRQ_STATUS``      W1C   0      Bits below
0x084    ``IRQ_ENABLE``      RW    0      Same bit positions as ``IRQ_STATUS``
0x088    ``IRQ_PENDING``     RO    0      ``IRQ_STATUS & IRQ_ENABLE``
=======  ==================  ====  =====  =======================================

===  ==================  =================================================================
Bit  Name                Set when
===  ==================  =================================================================
0    ``EVENT``           an entry enters the event queue
1    ``EVENT_DROP``      an event is dropped because the queue is full
2    ``MEAS_RECORD``     the measurement ring's write index advances
3    ``NAV_RECORD``      the navigation ring's write index advances
4    ``ACQ_RECORD``      the acquisition ring's write index advances
5    ``ACQ_DONE``        an acquisition job finishes
6    ``EPOCH``           a measurement epoch is taken
7    ``EPOCH_SKIP``      an epoch is skipped
8    ``RING_DROP``       any ring drops a record
9    ``COMMIT_ERROR``    a commit is refused
10   ``PUSH_ERROR``      a job push is refused
11   ``FE_UNDERFLOW``    the underflow count increments
12   ``FE_OVERFLOW``     the overflow count increments
13   ``FE_GAP``          the gap count increments
14   ``FE_STUCK``        an ingress window ends with a newly stuck bit
15   ``FE_BLANK``        a sample is blanked on any stream
16   ``MEAS_RING_ERR``   level copy of ``MEAS_RING_STATUS.ERROR`` (not W1C)
17   ``NAV_RING_ERR``    level copy of ``NAV_RING_STATUS.ERROR`` (not W1C)
18   ``ACQ_RING_ERR``    level copy of ``ACQ_RING_STATUS.ERROR`` (not W1C)
19   ``FE_WINDOW``       an ingress window ends
===  ==================  =================================================================

A source's bit is set in the cycle after the source signals it. The event
queue signals one cycle after it takes or drops an event, so ``EVENT`` and
``EVENT_DROP`` are set two cycles after that. Bits 0 to 15 and 19 are sticky
and cleared by writing 1. Bits 16 to 18 follow the
ring error bits and are cleared through the ring status registers. Other bits
read 0, in ``IRQ_ENABLE`` as well. ``irq`` is a register that is updated every cycle to the OR of
``IRQ_STATUS & IRQ_ENABLE``, so it follows a change of either one ``clk``
cycle later. If hardware sets a bit in the cycle that software clears it, the
bit stays set.

Events
~~~~~~

The event queue belongs to the integrity manager and holds 64 entries. Each
entry has a type, a slot, a 24-bit detail and the sample index at which it was
made. Software reads the head entry through four read-only words and removes
it by writing ``EVENT_POP``. Reading does not pop, so the words can be read in
any order and as often as needed.

=======  ================  ====  =====  =====================================================
Offset   Name              Type  Reset  Fields
=======  ================  ====  =====  =====================================================
0x0A0    ``EVENT_WORD0``   RO    0      [31] VALID, [14:8] SLOT, [3:0] TYPE
0x0A4    ``EVENT_WORD1``   RO    0      [23:0] DETAIL
0x0A8    ``EVENT_WORD2``   RO    0      [31:0] sample index bits 31:0
0x0AC    ``EVENT_WORD3``   RO    0      [15:0] sample index bits 47:32
0x0B0    ``EVENT_POP``     WO    0      Any value removes the head entry
=======  ================  ====  =====  =====================================================

When the queue is empty the four words read 0 (``VALID`` is 0), and a write of
``EVENT_POP`` does nothing and gets ``OKAY``. An event source holds its event
until the queue accepts it into the source's skid entry, which is empty
whenever the source's ready is high. Two events in one cycle are queued in a
fixed order (lower type number first) and the other waits in its skid entry.
An event that meets no other enters the queue in the cycle it is offered. A source whose event
finds the queue full drops it, counts it in ``EVENT_DROP_COUNT`` and sets
``IRQ_STATUS.EVENT_DROP``. The events of one source enter the queue in the
order in which they occurred. Between sources the order is free beyond the
same-cycle rule: each source offers its event when its own pipeline reaches
it, so an event of the chain tail can follow an ingress event whose sample
index is up to 256 samples later, and software orders events across sources
by their sample index.

==  ======================  ============================================================
#   Type                    Slot and detail
==  ======================  ============================================================
0   ``FE_UNDERFLOW``        slot 0, detail 0
1   ``FE_OVERFLOW``         slot 0, detail 0
2   ``FE_WINDOW``           slot 0, [15:0] SEQUENCE of the window, [16] NEW_STUCK,
                            [21:17] lowest newly stuck fe_data bit (0 unless NEW_STUCK);
                            the index is the window's last frame
3   ``DUMP_OVERRUN``        the slot whose dump was dropped, [1:0] lane
4   ``LATE_UPDATE``         the slot, [15:0] samples late (saturates at 65,535)
5   ``SLIP``                the slave, [1:0] cause (0 innovation, 1 lock drop,
                            2 between-band, 3 re-seed)
6   ``STATE``               the slot, [2:0] new state, [6:4] old state, [11:8] reason
7   ``STATE_PARITY``        the slot, [0] shadow config also bad (slot turned OFF)
8   ``CODE_PARITY``         the slot that read the word, [10:0] word, [12:11] lane
9   ``HANDOFF``             the target slot, [15:0] job number
10  ``HANDOFF_CANCEL``      the target slot, [15:0] job number
11  ``ACQ_DONE``            the target slot or 0, [15:0] job number, [16] passed
12  ``EPOCH_SKIP``          slot 0, detail 0
13  ``RING_DROP``           slot 0, [1:0] ring
14  ``FE_GAP``              slot 0, detail 0
15  ``FE_BLANK``            slot 0, [1:0] stream
==  ======================  ============================================================

The state reason codes of ``STATE`` events are 0 none, 1 software commit, 2
restart, 3 loss of lock, 4 innovation, 5 power drop, 6 master lost, 7 parity,
8 handoff, 9 lock test passed.

Counters
~~~~~~~~

Sixteen read-only 32-bit counters sit at 0x0C0 + 4 x i. They wrap and are
cleared only by core reset. Counters of units that are not built yet read 0.

==  =======  ========================  ==================================================
i   Offset   Name                      Counts
==  =======  ========================  ==================================================
0   0x0C0    ``DUMP_OVERRUN_COUNT``    dumps dropped by a full lane dump FIFO
1   0x0C4    ``LATE_UPDATE_COUNT``     loop updates applied after their apply sample
2   0x0C8    ``EPOCH_SKIP_COUNT``      epochs skipped because records were pending
3   0x0CC    ``EVENT_DROP_COUNT``      events dropped by a full event queue
4   0x0D0    ``SLIP_COUNT``            slips flagged, all slots
5   0x0D4    ``STATE_PARITY_COUNT``    channel-state parity errors
6   0x0D8    ``CODE_PARITY_COUNT``     code RAM parity errors seen by lanes
7   0x0DC    ``HANDOFF_COUNT``         acquisition handoffs written
8   0x0E0    ``HANDOFF_CANCEL_COUNT``  handoffs cancelled
9   0x0E4    ``ACQ_JOB_COUNT``         acquisition jobs finished
10  0x0E8    ``EPOCH_COUNT``           epochs taken
11  0x0EC    ``RECORD_COUNT``          measurement records built
12  0x0F0    ``COMMIT_COUNT``          commits accepted
13  0x0F4    ``COMMIT_REJECT_COUNT``   commits refused
14  0x0F8    ``PUSH_COUNT``            job pushes accepted
15  0x0FC    ``PUSH_REJECT_COUNT``     job pushes refused
==  =======  ========================  ==================================================

The four host counters (``COMMIT_COUNT`` to ``PUSH_REJECT_COUNT``) change two
cycles after their event. ``STATE_PARITY_COUNT`` is the sum of the counts of
three units and shows a failed check up to five cycles after it.

Measurement epochs
~~~~~~~~~~~~~~~~~~

=======  ===================  ====  ======  =============================================
Offset   Name                 Type  Reset   Fields
=======  ===================  ====  ======  =============================================
0x100    ``EPOCH_NEXT_LO``    RW    0       [31:0] first epoch sample, bits 31:0
0x104    ``EPOCH_NEXT_HI``    RW    0       [15:0] first epoch sample, bits 47:32
0x108    ``EPOCH_PERIOD``     RW    20460   [31:0] samples between epochs, at least 1,024
0x10C    ``EPOCH_CTRL``       RW    0       [0] ENABLE
0x110    ``EPOCH_LAST_LO``    RL    0       [31:0] sample of the last epoch taken, bits 31:0
0x114    ``EPOCH_LAST_HI``    RO    0       [15:0] bits 47:32, as latched
=======  ===================  ====  ======  =============================================

Epochs fall at samples ``NEXT + k x PERIOD`` for k = 0, 1, 2 and so on. The
measurement unit loads ``NEXT`` when ``ENABLE`` is written from 0 to 1, and
reads ``PERIOD`` afresh at every epoch, so a new period takes effect after the
next epoch. Software should write ``NEXT`` at least 1,024 samples ahead of the
current sample index. If ``NEXT`` has already passed when ``ENABLE`` is set,
the first epoch is the first ``NEXT + k x PERIOD`` still ahead, and the passed
ones are neither taken nor counted. Writes of ``NEXT`` while ``ENABLE`` is 1
are stored and used at the next enable.

A write of ``EPOCH_PERIOD`` below 1,024 is refused with ``SLVERR`` and the
register keeps its value. ``EPOCH_LAST`` reads 0 until the first epoch.

Slot configuration
------------------

Software never writes a slot directly. It fills a staging area with one or two
configs, optionally sets an apply index, and then writes ``COMMIT``. That one
write is the commit: the staging contents are sent to the correlator, which
writes the slot's shadow config and then sets its pending flag. The slot
copies the shadow into its active config at its next dump, or at once if it is
OFF. Staging registers keep their values after a commit, so a later commit can
change only what differs.

For example, to run slot 10 as a master on antenna 0, band 1, memory code 3,
1 ms integration, with slot 11 as its slave on antenna 1, software writes the
first config (role MASTER, antenna 0, band 1, memory source, code index 3,
code length 1,023, 1 period and so on), the second config (role SLAVE,
antenna 1, band 1), the apply index, and then ``COMMIT`` with slot 10, pair 1
and start 1.

Staging registers
~~~~~~~~~~~~~~~~~

The first config (single or master) sits at 0x800 and the second config (the
slave of a pair) at 0x820. Both have the same eight words, taken from the
slot config fields. All are RW and reset to 0.

=====  ==================  =======  =============  ==========================================================
Word   Name                Bits     Field          Meaning
=====  ==================  =======  =============  ==========================================================
0      ``CFG_MODE``        [1:0]    role           0 OFF, 1 SINGLE, 2 MASTER, 3 SLAVE
\                          [4]      antenna        0 or 1
\                          [5]      band           0 or 1
\                          [8]      code_src       0 code memory, 1 Gold generator
\                          [15:12]  code_index     memory code (0 to 13) or tap table entry (0 to 15)
\                          [29:16]  code_length    primary code length in chips
1      ``CFG_LFSR``        [13:0]   lfsr1_init     initial state of the first register
\                          [29:16]  lfsr2_init     initial state of the second register
2      ``CFG_TRACK``       [0]      boc            1 applies the BOC(1,1) subcarrier
\                          [4]      sec_enable     1 uses the secondary code
\                          [10:8]   sec_index      secondary-code table entry
\                          [20:16]  periods        configured integration, 1 to 20 code periods
\                          [28:24]  spacing        early-late spacing d in 1/16 chip, 1 to 16
3      ``CFG_LOOP``        [2:0]    pull_in_set    coefficient set during pull-in
\                          [6:4]    track_set      coefficient set while tracking
4      ``CFG_CARR_FREQ``   [31:0]   carr_freq      signed, cycles per sample x 2^32
5      ``CFG_CODE_RATE``   [31:0]   code_rate      unsigned, chips per sample x 2^32
6      ``CFG_REL_FREQ``    [31:0]   rel_freq       signed, slave relative frequency, cycles per sample x 2^32
7      (reserved)                                  reads 0
=====  ==================  =======  =============  ==========================================================

Word n of the first config is at 0x800 + 4n and of the second at 0x820 + 4n.
The apply index is at 0x840 (bits 31:0) and 0x844 (bits 47:32 in [15:0]).

For a slave only role, antenna, band and rel_freq are used. The slave takes
its code, carrier frequency, code rate and integration from its master.

Commit
~~~~~~

=======  ======================  ====  =====  ==========================================================
Offset   Name                    Type  Reset  Fields
=======  ======================  ====  =====  ==========================================================
0x840    ``APPLY_INDEX_LO``      RW    0      [31:0] restart apply sample, bits 31:0
0x844    ``APPLY_INDEX_HI``      RW    0      [15:0] bits 47:32
0x848    ``COMMIT``              WO    0      [6:0] SLOT, [8] PAIR, [9] START
0x84C    ``COMMIT_STATUS``       mix   0      [0] ERROR (W1C), [10:8] REASON (RO)
=======  ======================  ====  =====  ==========================================================

With ``PAIR`` = 0 the first config goes to ``SLOT``. With ``PAIR`` = 1 the
first config goes to ``SLOT`` (the master) and the second to ``SLOT + 1`` (the
slave), and both are applied in the same frame at the master's dump, so a
master never sits beside a slave of an older config. The slave's config is
held apart from any commit with ``PAIR`` = 0 to ``SLOT + 1``, so when both are
pending each applies with its own config and under its own conditions (see
the tracking specification, Commits). With ``START`` = 1 the
commit also writes a restart at the apply index, with the carrier frequency
and code rate of the first config, which can step the slot's generation (see
Loop updates and channel states). For a
pair the restart is kept with the master and covers both slots. An apply index
that has already passed applies at the slot's next visit.

A restart applies any pending config, puts the code phase at chip 0 with zero
fraction, loads the LFSR initial states, clears the period counter and the
accumulators and loads the carrier and code rates. A slave's relative phase is
set to 0 at its master's restart. A slot that leaves OFF starts with a carrier
phase of zero.

A slot taken out of OFF by a commit without ``START`` takes its config but
stays idle (it accumulates nothing and does not dump) until a restart arrives,
either from a commit with ``START`` or from an acquisition handoff. Software
can therefore configure a slot and let a job that targets it start it.

A commit is refused, with ``SLVERR``, ``COMMIT_STATUS.ERROR`` set,
``REASON`` written, ``IRQ_STATUS.COMMIT_ERROR`` set and
``COMMIT_REJECT_COUNT`` incremented, in the cases below. A refused commit
writes nothing to any slot. When several apply, the lowest reason is
reported.

======  ==============================================================================
REASON  Refused commit
======  ==============================================================================
1       ``SLOT`` is ``SLOTS`` or more, or ``PAIR`` = 1 and ``SLOT + 1`` is ``SLOTS``
        or more
2       ``PAIR`` = 1 and ``SLOT`` is odd
3       ``PAIR`` = 1 and the first role is not MASTER or the second is not SLAVE
4       ``PAIR`` = 0 and the role is MASTER or SLAVE
5       a config field is out of range (below)
======  ==============================================================================

The range checks apply to the first config when its role is SINGLE or MASTER:
periods 1 to 20, spacing 1 to 16, code_rate at most 0xC0000000 (0.75 chip per
sample), code_length not 0, and for the memory source code_index at most 13
and code_length at most 4,096. The second config of a pair is checked only
for its role.

To stop a pair, commit OFF as a single to the slave slot and then to the
master slot. A master whose slave slot is not a SLAVE runs and dumps alone. A
slave whose master slot is not a MASTER accumulates nothing and does not dump.

A later commit to a slot that arrives before an earlier one has applied
replaces it. A later restart replaces an earlier restart that has not yet
applied.

The write response of ``COMMIT`` is returned once the correlator has written
the commit. That is normally within a few cycles, but a commit waits while the
job queue decides on or offers a handoff restart, and a commit with ``START``
waits while its slot's generation has already stepped in the current block of
32 samples (see Loop updates and channel states), which can take up to 32
samples.

Slot status
~~~~~~~~~~~

Software picks a slot with ``SLOT_STATUS_INDEX`` and then reads the status
words of that slot. Each read fetches the current value from the slot's
tables. Fields of units that are not built yet are defined here and read 0
until their unit lands (state, lock and sync bits, C/N0, slip and late
counts come from the loop, lock and integrity units).

=======  ==========================  ====  =====  =======================================================
Offset   Name                        Type  Reset  Fields
=======  ==========================  ====  =====  =======================================================
0x880    ``SLOT_STATUS_INDEX``       RW    0      [6:0] slot; a slot of ``SLOTS`` or more gets ``SLVERR``
0x884    ``SLOT_STATUS_STATE``       RO    0      [1:0] ROLE, [6:4] STATE, [11:8] GENERATION,
                                                  [16] PHASE_LOCK, [17] VALID, [18] BIT_SYNC,
                                                  [19] SEC_SYNC, [20] FREQ_LOCK, [24] CONFIG_PENDING,
                                                  [25] RESTART_PENDING
0x888    ``SLOT_STATUS_CN0``         RO    0      [15:0] C/N0 in dB-Hz, unsigned 8.8
0x88C    ``SLOT_STATUS_SLIPS``       RO    0      [31:0] slips flagged on this slot
0x890    ``SLOT_STATUS_LATE``        RO    0      [31:0] late loop updates of this slot
=======  ==========================  ====  =====  =======================================================

``ROLE`` is the active config's role. ``STATE`` uses the master and single
encoding (0 OFF, 1 PULL_IN, 2 TRACK, 3 DEGRADED, 4 LOST) or, for a slave,
the slave encoding (0 WAIT_MASTER, 1 SEED, 2 TRACK, 3 DEGRADED, 4 LOST).
``VALID`` is 1 for a master or single in TRACK and for a slave in TRACK whose
master is in TRACK.

Channel tables
--------------

All tables in the window 0x01000 to 0x01FFF are RW flops, reset to 0, and are
read by the hardware as they stand. Software should not change an entry that
a running slot uses.

=======================  ==========================  ===============================================
Address                  Name                        Fields
=======================  ==========================  ===============================================
0x1000 + 0x10e + 0x0     ``TAP_TAPS1`` (e = 0..15)   [13:0] feedback taps of the first register
0x1000 + 0x10e + 0x4     ``TAP_TAPS2``               [13:0] feedback taps of the second register
0x1000 + 0x10e + 0x8     ``TAP_LENGTH``              [3:0] register length n, 2 to 14
0x1000 + 0x10e + 0xC     ``TAP_RESET_COUNT``         [13:0] short-cycle count of the first register
0x1100 + 0x20e + 4w      ``SEC_CHIPS`` (e = 0..7)    w = 0..3, chips 32w to 32w + 31, chip k in bit
                                                     k - 32w
0x1100 + 0x20e + 0x10    ``SEC_LENGTH``              [7:0] secondary code length, 1 to 128
0x1200 + 0x40s + 4w      ``COEF`` (s = 0..7)         w = 0..15, raw loop coefficient words
0x1400 + 4i              ``THRESHOLD`` (i = 0..15)   raw lock and integrity threshold words
0x1440                   ``BAND_RATIO``              [31:0] unsigned 2.30 wavelength ratio
0x1500 + 4p              ``PARTNER`` (p = 0..55)     [5:0] partner pair, [31] ENABLE
=======================  ==========================  ===============================================

Words 5 to 7 of each secondary-code entry and partner entries 56 to 63
(0x15E0 to 0x15FF) are reserved, read 0 and ignore writes. The rest of the
window (0x1444 to 0x14FF and 0x1600 to 0x1FFF) is not mapped. The meaning of
the coefficient words is given in Loop processor (bk_loop), and that of the
threshold words in the lock and integrity documents.

Codes
~~~~~

A chip value of 0 is +1 and a chip value of 1 is -1, for memory, Gold and
secondary codes alike. A slot's primary code repeats every ``code_length``
chips.

A Gold code comes from two registers of n stages (``TAP_LENGTH``). Each
register holds state x[n-1:0] and outputs x[0]. At every chip it shifts to
x = (x >> 1) with the parity of ``x & taps`` entering x[n-1]. The chip is the
XOR of the two outputs. Both registers load their initial states from the
slot config at every restart and at every primary code epoch. If
``TAP_RESET_COUNT`` is not 0, the first register also reloads its initial
state every ``TAP_RESET_COUNT`` chips counted from the code epoch.

A secondary code of ``SEC_LENGTH`` chips multiplies one primary period per
chip, once the slot is secondary-synchronized.

Band partners
~~~~~~~~~~~~~

The between-band check compares the slaves of two pairs that track one
satellite on the two bands. ``PARTNER`` entry p, with ENABLE set, names pair q
as the partner of pair p (the slaves are slots 2p + 1 and 2q + 1). The check
runs once per epoch for every enabled entry with p < q, and entry q need not
be set. Entries at or above ``PAIRS`` are stored but unused.

``BAND_RATIO`` is the band 0 wavelength over the band 1 wavelength, unsigned
with 30 fraction bits. With d0 and d1 the epoch-to-epoch changes of the band 0
and band 1 slave relative phases, a consistent pair has d1 close to
``BAND_RATIO`` x d0. A ratio of 0 turns the check off.

The check compares two slaves only when both have been valid, with no slip
and no re-seed, since the previous epoch. Otherwise it takes their current
relative phases as the new reference and flags nothing.

Code RAMs
---------

Each lane has a code RAM of 1,792 words of 32 chips, holding 14 codes of 4,096
chips. Word W of lane L is at 0x10000 + 0x2000 x L + 4 x W, for W from 0 to
1,791. Word W of code C holds chips ``32 x (W - 128 x C)`` to that plus 31,
with chip k of the word in bit k. For example chip 100 of code 3 on lane 2 is
bit 4 of word 387, at 0x14000 + 0x60C = 0x1460C. Addresses from word 1,792 to
the end of each lane's 8 KB are not mapped.

Hardware keeps two parity bits with every word, one for chips 0 to 15 and one
for chips 16 to 31, and computes them on every write. The RAM stores chips in
bits 31:0, the parity of bits 15:0 in bit 32 and the parity of bits 31:16 in
bit 33 (even parity, so the XOR of the 17 bits is 0). A host read that finds a
parity error returns the data with ``SLVERR``. A lane read that finds one
queues a ``CODE_PARITY`` event and marks that dump degraded.

The lanes have priority on their code RAMs. A host access waits for a free
cycle and completes within 4 frames.

Loop updates and channel states
-------------------------------

These rules are seen by software only through records, status and events, but
the model must follow them exactly.

A restart steps the slot's generation by one when it is written, unless a
restart written earlier is still pending for the slot. In that case the new
restart replaces the pending one and takes its generation, so any number of
restarts written before one applies move the generation by one. A slot's
generation steps at most once per block of 32 samples (block ``floor(k / 32)``
of sample index k). A commit with ``START`` or a handoff to a slot whose
generation has already stepped in the current block waits until the block
ends, so the 4-bit generation cannot come round while a loop update from
before the steps is still on its way. The exact rule and its margin are in
the tracking specification, Restarts. A loop update carries the generation of
the dump it came from. An update whose generation
differs from the slot's current generation is discarded by the update writer,
and a stored update whose generation differs from the slot's current
generation when it falls due is discarded by the lane. Its sequence bit is
recorded and nothing is applied. Loop updates fall due exactly 256 samples
after their dump. An update that reaches the lane after its apply sample is
applied at once and counted in ``LATE_UPDATE_COUNT`` and the slot's late
count.

Masters and singles move through OFF, PULL_IN, TRACK, DEGRADED and LOST.
Slaves move through WAIT_MASTER, SEED, TRACK, DEGRADED and LOST. From every
restart until the slot has frequency lock and bit or secondary-code sync, it
dumps every code period with its pull-in coefficient set. Only then does it
switch to its configured integration and to its tracking set. The first long
integration is cut short where needed, so that from its dump on every symbol
edge (a data-bit edge, or the end of the secondary code) falls on a dump and
every later dump holds the configured periods. This needs the configured
periods to divide the symbol length. A slot configured for one period
switches gains only.

The first job of a slot after a restart is a restart job whatever generation
it carries, so any number of restarts between two dumps still takes a master
or single to PULL_IN and its slave to WAIT_MASTER with a ``STATE`` event of
reason 2. The same holds for a slave alone when it becomes SLAVE from another
role, or runs again after its master was SINGLE, OFF or not yet started. Such
a slave re-seeds, which flags a slip with cause 3, and its records until that
first job carry ``VALID`` 0 and ``SLIP`` 1.

A LOST master or single asks for reacquisition, which covers slot code rates
up to 0x33333333 (0.2 chip per sample). A LOST master or single with a faster
code is not recovered by hardware, because its reacquisition jobs cannot find
the signal (acquisition specification, Reacquisition jobs), and software must
restart it. If the reacquisition job
fails, or its handoff is cancelled, and the slot is still LOST, the request is
set again after ``REACQ_DELAY`` samples, counted from the last request at the
slot's dumps. Once a restart has been written to the slot (a passing handoff
or a start), the slot asks for nothing more until that restart applies, so a
passing job is not followed by a second one. A request carries the slot's
generation as the integrity manager read it, and the job queue drops a request
whose slot's generation has moved since, or clears it when a restart is
written after it. ``REACQ_DELAY`` should be longer
than a reacquisition job, so that the request is not set again while its job
still runs. When reacquisition jobs and software
jobs both wait, they are started alternately, beginning with whichever kind
did not run last. A running job is never aborted.

On a channel-state parity error the slot's active config is first reloaded
from the parity-checked shadow (a slave's from the second config of its last
pair commit), and then the slot takes its recovery path
(reacquisition for a master or single, re-seed for a slave). If the shadow
also fails its parity check, the slot is turned OFF and a ``STATE_PARITY``
event with detail bit 0 set is queued. When the bad word is the channel state
of a running master or single, ``GENERATION`` does not change and the slot's
dumps carry it again from the first dump after the error (one less while a
restart is pending), so the master or single goes LOST with reason 7 at that
dump's job and its reacquisition request is taken. If a restart is pending,
the slot goes LOST without a request and the restart brings it to PULL_IN.
If one applied since the slot's last dump, that job goes to PULL_IN with
reason 2.

A parity error on a slot's pending restart entry drops the restart, which
then never applies. If the slot is running as a single or master, its
generation is set back to the one its dumps carry, so the slot recovers
without software. The outcome, seen from software, is:

=========================  ===============================================================
Item                       Outcome
=========================  ===============================================================
events                     ``STATE_PARITY`` (detail 0) with the sample of the visit that
                           found the error. At the slot's next job a ``STATE`` event to
                           LOST with reason 7, or to PULL_IN with reason 2 if that job is
                           a restart job, and none if the slot was already LOST. Then the
                           reacquisition job's ``HANDOFF``.
``GENERATION``             back to the generation before the dropped restart, which the
                           dumps never left, from the cycle after the visit's flag update
``RESTART_PENDING``        0 from the same cycle
``STATE``                  LOST from the next job until the first job of the handoff's
                           generation, then PULL_IN. A restart job goes to PULL_IN at once.
records                    ``VALID`` 0 while LOST, with the state and generation above
loop updates               those of the unchanged generation are applied again
``STATE_PARITY_COUNT``     one more
=========================  ===============================================================

The first dump after the error also carries the degraded mark to the
integrity manager, which freezes the loop for that dump. A slot that is not
running (an idle slot whose start was dropped, or a slave) keeps the
stepped generation and stays idle until software starts it again. The exact
cycles are in the tracking specification, Parity.

DMA rings
---------

Three rings receive 64-byte records: ring 0 measurement records, ring 1
navigation symbol packets and ring 2 acquisition results. Ring r has its
registers at 0x400 + 0x20 x r.

=======  ======================  ====  =====  ===========================================================
Offset   Name                    Type  Reset  Fields
=======  ======================  ====  =====  ===========================================================
+0x00    ``RING_BASE_LO``        RW    0      [31:6] base address bits 31:6; [5:0] read 0
+0x04    ``RING_BASE_HI``        RW    0      [7:0] base address bits 39:32
+0x08    ``RING_SIZE``           RW    0      [15:0] ring size in records
+0x0C    ``RING_WRITE_INDEX``    RO    0      [15:0] next record to be written, owned by hardware
+0x10    ``RING_READ_INDEX``     RW    0      [15:0] next record software will read
+0x14    ``RING_CTRL``           RW    0      [0] ENABLE
+0x18    ``RING_STATUS``         mix   0x2    [0] ERROR (W1C), [1] FULL (RO)
+0x1C    ``RING_DROP_COUNT``     RO    0      [31:0] records dropped
=======  ======================  ====  =====  ===========================================================

=======  =================  ====  ======  =====================================================
Offset   Name               Type  Reset   Fields
=======  =================  ====  ======  =====================================================
0x460    ``DMA_CTRL``       RW    0x3     [3:0] AWCACHE, [6:4] AWPROT
0x464    ``DMA_STATUS``     RO    0       [2:0] bursts outstanding (0 to 4)
=======  =================  ====  ======  =====================================================

Record i of ring r is written at base + 64 x i as one INCR burst of eight
64-bit beats (``AWLEN`` 7, ``AWSIZE`` 3, ``AWID`` r, all strobes set). Beat b
carries record word b, little-endian, so byte 8b + j of the record is bits
8j + 7 to 8j of word b. Up to 4 bursts are outstanding over all rings, and the
rings are served round robin.

The ring is full when (write index + bursts in flight on the ring + 1) mod
size equals the read index. With nothing in flight this is the test on the
write index alone, and with bursts in flight it keeps the engine from
writing over records that software has not read. A record for a full ring,
a disabled ring or a ring whose ERROR bit is set is dropped, counted in
``RING_DROP_COUNT`` and sets ``IRQ_STATUS.RING_DROP``.
The write index advances by one, wrapping at the size, only when the record's
write response has arrived, and in order. ``FULL`` is computed from the
registers as they stand (write index, read index and size, without the bursts
in flight). The W beats of a burst are offered from the cycle its address is
offered, never before, and never wait for ``AWREADY``.

A write response of ``SLVERR`` or ``DECERR`` stops the ring. It sets
``ERROR``, the record is dropped and counted, and the write index stays on
it. Bursts of the same ring that are already outstanding complete, but their
records are dropped and counted too and the write index does not move. The
ring issues nothing while ``ERROR`` is set. Writing 1 to ``ERROR`` restarts
it at the same write index.

Writing ``ENABLE`` from 0 to 1 clears the write index and the read index to
0. Bursts of an earlier enable that are still in flight then complete as
drops, so every record the engine takes is counted exactly once, as a write
index step or as a drop. A write response acts on its ring in the cycle after
its handshake. One that acts in the cycle the ring sees ``ENABLE`` rise also
belongs to the earlier enable: its record is dropped and counted, the write
index goes to 0 without a step, and ``MEAS_RECORD``, ``NAV_RECORD`` or
``ACQ_RECORD`` is not set for it. Clearing ``ENABLE`` stops new bursts, and bursts already issued complete
and advance the write index. While a ring is enabled, writes of
``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` are refused with
``SLVERR``. A write of ``RING_READ_INDEX`` whose [15:0] field is at or above
``RING_SIZE`` is refused with ``SLVERR``, whatever its reserved bits hold. A ring whose size is below 2 drops every record and
reads ``FULL`` as 1.

Measurement record
~~~~~~~~~~~~~~~~~~

At every epoch one record is built per slot whose active role is not OFF, in
slot order, and every record of the epoch carries the epoch's sample index.
Carrier and code values are the slot's state right after the epoch sample.
Status values are those of the slot's last dump at or before the epoch.

=====  ========  =================================================================================
Word   Bits      Field
=====  ========  =================================================================================
0      [47:0]    epoch sample index
\      [54:48]   slot
\      [57:56]   role
1      [31:0]    code phase fraction, chips x 2^32
\      [45:32]   code phase integer chip (0 to code_length - 1)
2      [63:0]    carrier phase, 32 integer and 32 fraction bits, in cycles
3      [31:0]    carrier frequency word (signed)
\      [63:32]   code rate word
4      [63:0]    relative phase, signed, 16 integer and 32 fraction bits, sign-extended (0 unless
                 a slave)
5      [15:0]    C/N0 in dB-Hz, unsigned 8.8
\      [63:32]   slip count of the slot
6      [47:0]    lock time in samples (epoch sample minus lock start sample, 0 when not locked)
7      [0]       VALID, 0 when the slot is restarted and not yet dumped (below)
\      [1]       SLIP, a slip was flagged on this slot at a dump after the previous epoch and at
                 or before this one, or by this epoch's between-band check, or the slot is a
                 slave restarted and not yet dumped
\      [2]       PHASE_LOCK
\      [3]       BIT_SYNC
\      [4]       SEC_SYNC
\      [10:8]    channel state (encoding as in ``SLOT_STATUS_STATE``)
\      [15:12]   generation
=====  ========  =================================================================================

Bits not listed are 0. A slave's code phase equals its master's, and a
slave's carrier phase is its master's plus its own relative phase.

A slot is *restarted and not yet dumped* at the epoch when a restart has
applied to it, or it was initialized or idle as a slave, after its last dump at
or before the epoch sample (tracking, Restart mark). A slave initialized at the
end of a dump visit at the epoch sample counts from the next epoch. The status
values of such a slot describe it before the restart, and only ``VALID`` and
``SLIP`` are corrected for it.

Navigation symbol packet
~~~~~~~~~~~~~~~~~~~~~~~~

The lock unit sends a packet when a slot has collected 48 symbols, and a
shorter one when the slot loses bit sync or leaves TRACK.

=====  ========  ===========================================================================
Word   Bits      Field
=====  ========  ===========================================================================
0      [47:0]    sample index of the dump that ended symbol 0
\      [54:48]   slot
\      [63:56]   symbol count, 1 to 48
1      [15:0]    packet number of this slot, wrapping
\      [23:16]   dumps per symbol
\      [24]      BIT_SYNC
\      [25]      SEC_SYNC
2..7   [63:0]    soft symbols, symbol j in byte j of words 2 to 7 (byte 0 of word 2 first),
                 signed 8 bits, positive for chip value 0; unused bytes are 0
=====  ========  ===========================================================================

The scaling of the soft symbols is given in the lock unit's section.

Acquisition result record
~~~~~~~~~~~~~~~~~~~~~~~~~

Every job, software or reacquisition, writes one record when it finishes.

=====  ========  ===========================================================================
Word   Bits      Field
=====  ========  ===========================================================================
0      [47:0]    capture start sample S0
\      [49:48]   stream
\      [50]      REUSED, the job ran on an earlier capture
\      [51]      RECAPTURED, reuse was asked but the job captured again
\      [52]      REACQ, made by reacquisition
\      [53]      PASSED
\      [54]      HANDOFF, a restart was written
\      [55]      CANCELLED, the handoff was cancelled
\      [62:56]   target slot
\      [63]      target valid
1      [47:0]    sample index when the job finished
\      [54:48]   bin count
2      [15:0]    winner hypothesis
\      [22:16]   winner bin
\      [63:32]   winner power
3      [15:0]    runner-up hypothesis
\      [63:32]   runner-up power
4      [31:0]    winner carrier frequency word (center + bin x step)
\      [63:32]   code rate word
5      [47:0]    handoff start sample (0 when there is no handoff)
6      [15:0]    job number
7                reserved, 0
=====  ========  ===========================================================================

Acquisition
-----------

Software fills the job staging words and writes ``JOB_PUSH``. The job queue
holds 8 software jobs. Jobs are numbered from 0 after reset in the order they
start, software and reacquisition jobs alike.

=======  ======================  ====  ========  ========================================================
Offset   Name                    Type  Reset     Fields
=======  ======================  ====  ========  ========================================================
0x500    ``JOB_SOURCE``          RW    0         [1:0] stream, [4] reuse, [8] code_src, [13:12] code_lane,
                                                 [19:16] code_index
0x504    ``JOB_CODE_LENGTH``     RW    0         [13:0] code length in chips
0x508    ``JOB_LFSR``            RW    0         [13:0] lfsr1_init, [29:16] lfsr2_init
0x50C    ``JOB_PERIOD``          RW    0         [15:0] code period in decimated samples
0x510    ``JOB_CODE_RATE``       RW    0         [31:0] code rate, chips per decimated sample x 2^32
0x514    ``JOB_CENTER_FREQ``     RW    0         [31:0] signed center frequency word
0x518    ``JOB_BIN_STEP``        RW    0         [31:0] signed bin step
0x51C    ``JOB_BINS``            RW    0         [6:0] bin count, 1 to 64
0x520    ``JOB_HYP``             RW    0         [15:0] first hypothesis, [31:16] hypothesis count
0x524    ``JOB_INTEGRATION``     RW    0         [7:0] coherent, [15:8] noncoherent, [18:16] decim_shift
0x528    ``JOB_THRESHOLD``       RW    0         [31:0] minimum winner power
0x52C    ``JOB_RATIO``           RW    0         [15:0] minimum winner to runner-up ratio, unsigned 8.8
0x530    ``JOB_TARGET``          RW    0         [6:0] target slot, [31] target valid
0x534    ``JOB_CAPTURE_FREQ``    RW    0         [31:0] signed carrier word of the capture wipe, as ``JOB_CENTER_FREQ``
0x540    ``JOB_PUSH``            WO    0         Any value pushes the staged job
0x544    ``ACQ_STATUS``          mix   0         [3:0] queue level (RO), [8] BUSY (RO), [9] FULL (RO),
                                                 [16] PUSH_ERROR (W1C), [24] CAPTURE_VALID (RO),
                                                 [25] CAPTURE_REACQ (RO), [27:26] CAPTURE_STREAM (RO)
0x548    ``REACQ_DELAY``         RW    204600    [31:0] samples before a LOST slot asks again
0x54C    ``REACQ_BIN_STEP``      RW    0         [31:0] signed bin step of reacquisition jobs
0x550    ``REACQ_BINS``          RW    0         [6:0] bin count, 1 to 64
0x554    ``REACQ_INTEGRATION``   RW    0         [7:0] coherent, [15:8] noncoherent, [18:16] decim_shift
0x558    ``REACQ_THRESHOLD``     RW    0         [31:0] minimum winner power
0x55C    ``REACQ_RATIO``         RW    0         [15:0] minimum winner to runner-up ratio, unsigned 8.8
=======  ======================  ====  ========  ========================================================

The job searches ``JOB_BINS`` Doppler bins of ``JOB_HYP`` hypotheses, half a
chip apart. Each coherent interval is ``coherent`` code periods long and
``noncoherent`` intervals are summed, both counted from 1 (0 is taken as 1).
The capture wipes the stream at ``JOB_CAPTURE_FREQ`` at the input rate, sums 5
wiped samples and shifts the sum right by ``decim_shift`` (after the table's
own gain of 32) before rounding and saturating it to 4 bits. Software normally
sets ``JOB_CAPTURE_FREQ`` to the centre of the job's Doppler window, and the
bins are then searched relative to it. A reacquisition job captures at the
lost slot's carrier frequency. ``reuse`` asks to run on the last
capture, and ``code_lane`` names the lane whose code RAM supplies a memory
code.

A push that finds the queue full is refused with ``SLVERR``, sets
``PUSH_ERROR`` and ``IRQ_STATUS.PUSH_ERROR``, increments
``PUSH_REJECT_COUNT`` and queues nothing. A job leaving the queue in the same
cycle does not make room for it. The write response of an accepted push is
returned once the queue has taken the job.
A valid target of ``SLOTS`` or more is forbidden. Such a push is not refused,
but a passing job with that target leaves the queue waiting for a restart
notice, which the correlator does not send for a slot it lacks, so no further
job, software or reacquisition, starts until a commit with ``START`` writes a
restart to a slot of the build.

A job passes when the winner power is at least ``JOB_THRESHOLD`` and the
winner power times 256 is at least ``JOB_RATIO`` times the runner-up power. A
passing job with a valid target is handed to the target slot as a restart at
S0 + 10h + kP, where h is the winner hypothesis, P is 5 x ``JOB_PERIOD`` (the
code period in input samples) and k the smallest count that puts it at least 1,024 samples ahead of
the sample index at hand-off. A commit or restart written to the target slot
after the job was pushed cancels the handoff (the job still runs and reports,
and a ``HANDOFF_CANCEL`` event is queued). A commit written before the push is
applied together with the handoff's restart at the latest. The queue decides
whether the handoff stands in one cycle, after the handoff words are ready. A
commit written up to that cycle cancels the handoff. The correlator writes no
commit from that cycle until the handoff's restart has been written, so a later
commit is written after the restart and never cancels it (see Where requests
meet, Commit and the handoff decision).

A job asking for reuse runs on the last capture only if that capture was made
by a software job on the same stream. Otherwise it captures again and its
record has ``RECAPTURED`` set.

When a master or single goes LOST, the job queue makes a reacquisition job for
it. The five registers from ``REACQ_BIN_STEP`` to ``REACQ_RATIO`` hold the
part of that job that software chooses (bin count, bin step, coherent and
noncoherent counts, decimation shift, threshold and ratio). They are laid out
like the staging words of the same names, and a zero count is taken as 1 and a
bin count above 64 as 64, as for a software job. Everything else comes from
the slot. Its code, stream and code period come from the config last committed
to it, and the carrier frequency and code rate words come from the dump at
which it asked, with the bins centred on that carrier word. The job searches
one whole code period, never reuses a capture and hands a passing winner back
to the slot. For example, ``REACQ_BINS`` = 5 and ``REACQ_BIN_STEP`` =
0x00019A00 (about 500 Hz in the product) search the slot's last carrier word
and two steps either side of it.

A reacquisition job reads the settings when it starts, so a write reaches
the jobs that start after its write response. With the reset values a job
searches one bin at the slot's last carrier word over one code period, and
passes whatever its winner, because a threshold and a ratio of 0 reject
nothing. Software should therefore set these registers before it starts any
slot.

Acquisition result register file
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The result register file holds the best and the runner-up of each of 64
bins, as written by the last job that covered the bin. Bin b is at 0x2000 +
0x10 x b.

======  ==========================  ==========================================
Offset  Name                        Fields
======  ==========================  ==========================================
+0x0    ``RESULT_BEST``             [15:0] best hypothesis, [22:16] bin
+0x4    ``RESULT_BEST_POWER``       [31:0] best power
+0x8    ``RESULT_SECOND``           [15:0] runner-up hypothesis
+0xC    ``RESULT_SECOND_POWER``     [31:0] runner-up power
======  ==========================  ==========================================

All four words are RO and read 0 after reset. The runner-up of a bin is its
largest power more than 2 hypotheses (one chip) from the bin's best, counted
cyclically when the job covers a whole code period. Ties go to the lower
hypothesis.

Where requests meet
-------------------

=========================================================  ========================================================
Meeting                                                    Outcome
=========================================================  ========================================================
AXI4-Lite write and read arriving together                 write first; the read sees the written value
Hardware set and W1C clear of one status bit in a cycle    set wins, the bit stays 1
Commit and the dump of that slot in one cycle              the commit applies at the following dump
Pair commit and the slave's dump                           both slots apply at the master's dump
Second commit to a slot before the first applies           the later commit replaces the earlier
Commit with START while an earlier restart waits           the later restart replaces the earlier and takes its
                                                           generation
Commit restart and handoff restart to one slot in a cycle  handoff first, then the commit, and the commit's restart
                                                           stands
Restart and a loop update of one slot                      the update carries the old generation and is discarded,
                                                           even if already stored
Commit, then a job that targets the slot                   the handoff applies, with the commit at the latest
Job that targets a slot, then a commit or restart to it    the handoff is cancelled and reported
Reacquisition capture while reuse jobs wait                the reuse jobs capture again and say so
Reacquisition and software jobs both waiting               they start alternately
Reacquisition settings write while such a job runs         the running job keeps the settings it started with
Restart written to a LOST slot with a request pending      the restart clears the reacquisition request
Request whose slot's generation moved after it was read    the request is dropped, as the restart answers the loss
Commit around the queue's handoff decision                 cancelled if written up to the decision, otherwise
                                                           written after the handoff's restart (see below)
Restart to a slot whose generation stepped in this block   waits until the 32-sample block ends
Restart written while a visit drops the slot's bad entry   the new restart stands and nothing is set back
Host code RAM write and the acquisition code copy          order free (old or new word)
Between-band slip and a job of that slave in the chain     a pending flag is set, folded in by the next job
Host code RAM access and a lane read in one cycle          lane first, the host waits at most 4 frames
Host code RAM write and a lane read of that word           order free (old or new word), within a frame
Two event sources in one cycle                             lower type first, the other waits in its skid entry
Event pop and a new event in one cycle                     both happen; a pop of an empty queue removes nothing
Event pop on an empty queue                                no effect, ``OKAY``
Job push into a full queue                                 ``SLVERR``, sticky ``PUSH_ERROR``, nothing queued
Job push in the cycle a job leaves a full queue            refused
Epoch while the previous records are pending               the new epoch is skipped and counted
Dump into a full lane dump FIFO                            dropped, ``DUMP_OVERRUN`` event and count
Record for a full, disabled or stopped ring                dropped and counted
``RING_READ_INDEX`` write and a full test in one cycle     the test uses the old read index
Ring ``ERROR`` clear and a new error response in a cycle   set wins, the ring stays stopped
Ring disabled with bursts outstanding                      they complete and advance the write index
Ring enabled again while its old bursts are outstanding    the index is cleared once they complete, and they do
                                                           not advance it
Ring enabled in the cycle an old burst's response acts     the record is dropped and counted, the index is cleared
Slot status read while a job of that slot finishes         order free, each word is old or new
Result file read while a job writes that bin               order free, each word is old or new
``EPOCH_PERIOD`` write while epochs run                    the gap after the next epoch uses it
``IRQ_ENABLE`` write and a status set in one cycle         ``irq`` reflects both one cycle later
``INGRESS_WINDOW`` write in a window's last frame          abandoned unpublished if answered up to cycle 1 of the
                                                           frame, published as usual if answered from cycle 2
Histogram read while a window is published                 order free, each word is old or new (``SEQUENCE``
                                                           tells)
Gap or blank event while the previous one still waits      merged into the waiting event
=========================================================  ========================================================

Commit and the handoff decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The job queue decides whether a passing job's handoff stands in one cycle D,
the first cycle after its handoff words are ready. The correlator takes a
commit or a handoff restart into a one-entry buffer at its port whenever that
buffer is free, and writes it from there. A transfer that leaves its buffer in
cycle T is written in T + 1, and the queue sees a commit's notice in T + 1. A
commit without ``START`` leaves in the cycle it is taken unless a handoff
holds it. From D until the cycle K in which the correlator takes the handoff's
restart, the queue holds ``restart_hold`` high, and no commit leaves its
buffer while ``restart_hold`` is high or while the handoff's restart waits in
its own buffer. The restart leaves in K + 1 at the earliest, so it is written
in K + 2 and its notice comes in K + 3. K is D + 1 when the restart is taken at
once.

The table gives, for a commit without ``START`` to the target slot that the
host offers in cycle D + j with nothing else waiting, the cycle it is taken,
the cycle it is written and the outcome. The handoff's restart is taken at
once (K = D + 1) and leaves its buffer in D + 2. Job records are those of the
acquisition result record, and every row leaves the commit applied.

=====  ======  =========  =============================================================
j      Taken   Written    Outcome
=====  ======  =========  =============================================================
-4     D - 4   D - 3      cancelled: ``CANCELLED`` = 1, ``HANDOFF`` = 0,
                          ``HANDOFF_CANCEL`` event, no restart offered
-3     D - 3   D - 2      cancelled, as above
-2     D - 2   D - 1      cancelled, as above
-1     D - 1   D          cancelled, as above (the decision sees it)
0      D       D + 4      handed off: ``HANDOFF`` = 1, ``CANCELLED`` = 0, ``HANDOFF``
                          event. The restart is written in D + 3, the commit after it
1      D + 1   D + 4      handed off, as for j = 0
2      D + 2   D + 4      handed off, as for j = 0
3      D + 3   D + 4      handed off, the commit does not touch the job
4      D + 4   D + 5      handed off, as for j = 3
=====  ======  =========  =============================================================

When the restart waits, at the port (K later than D + 1) or in its buffer
(because of its slot's visit or 32-sample block), every commit offered from D
until the cycle L in which the restart leaves its buffer leaves in L + 1. When
the decision is to cancel, because an earlier commit or restart touched the
target, the queue offers no restart, ``restart_hold`` falls in D + 1 and a
commit offered from D on leaves in D + 1 or its own cycle. A job is never both
handed off and cancelled, and no commit is lost between the two. A commit with
``START`` leaves its buffer a cycle after it is taken at the earliest, and
later while its slot's visit or 32-sample block holds it. It then follows the
table as a commit offered in the cycle it could first leave. For example, one
offered in D - 2 is written in D and cancels the handoff, while one offered in
D - 1 cannot leave in D, is written after the handoff's restart and replaces
that restart with its own.

.. end of interface specification

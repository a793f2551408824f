Timing
======

The core runs on one clock, ``clk``, at 572.88 MHz (1,745.6 ps), and the
sample port on ``fe_clk`` at 20.46 MHz (48,876 ps). Every path that matters
for speed is inside the ``clk`` domain. The full-size design (28 slots per
lane) is synthesized and timed at the slow corner of the ASAP7 kit, with the
same libraries and excluded cells as the layout runs, by ``make synth``. The
scripts behind the target are listed in ``tools/README.rst``.

Constraints
-----------

``syn/constraints.sdc`` holds all constraints of the design. Times are in
picoseconds.

Both clocks are created on their ports. They come from one reference, but
every signal that crosses between them goes through the asynchronous FIFO or
a synchronizer wrapper, so the two clocks are declared asynchronous and no
path between them is timed.

The AXI4-Lite slave, the AXI4 master and ``irq`` are timed against ``clk``,
with a maximum input and output delay of 500 ps and a minimum of 50 ps. The fe
port inputs (``fe_valid``, ``fe_data`` and ``fe_rst_n``) are timed against
``fe_clk`` with a maximum input delay of 12,000 ps and a minimum of 1,000 ps.

Besides the clock groups there is one exception. The reset ports are false paths, because they
reach only the reset synchronizers in ``bk_top``, whose first stage is allowed
to go metastable. Nothing after the synchronizers is excepted, and there are no
multicycle paths.

How slack is judged
-------------------

Synthesis reports two slacks, and they differ by a lot on this design.

The first is the synthesis estimate of the layout. It counts wire load from
the placed area, a clock tree and the buffers that layout will put on wide
nets and ports. ``make synth`` passes only when this estimate meets the clock,
no clock was relaxed for a path that misses it by far, and no constraint line
was skipped.

The second is the path report before repair. It takes ideal clocks and
leaves every net as synthesis built it, so a net that one small cell drives
into a dozen macro pins shows a slew of several nanoseconds. We keep this
report because it points at nets that layout must buffer well, but a negative
figure here is not by itself a failing path.

Note that synthesis trades spare time for area. The latest paths therefore
sit just inside the clock whatever the design, and a slack near zero says
little about how hard a path is. The same run estimates that a build for
speed would have about 400 ps to spare.

Results
-------

These figures come from one run of ``make synth`` at 28 slots per lane. The
file list of that run did not yet contain ``bk_snap`` and ``bk_acq``, so the
capture RAM and the acquisition chain are not in them.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (``make synth``)
     - Value
   * - Cells
     - 402,766
   * - Registers
     - 117,581
   * - Cell area
     - 99,425 µm²
   * - Memory macros
     - 214
   * - Slack by the estimate of the layout, ``clk``
     - +28 ps (met)
   * - Worst slack before repair, ``clk``
     - -1,164.7 ps
   * - Total negative slack before repair
     - -67,545 ps

.. list-table:: Memory macros
   :header-rows: 1
   :widths: 40 25 35

   * - Instance
     - Macro
     - Count
   * - ``u_corr`` code RAMs
     - fakeram7_256x34
     - 28 (7 per lane)
   * - ``u_corr`` lane state, update, config and dump FIFO
     - fakeregfile_32x46
     - 124
   * - ``u_meas`` snapshot banks
     - fakeregfile_32x46
     - 20
   * - ``u_integ`` event queue
     - fakeregfile_32x46
     - 4
   * - ``u_loop`` state RAM
     - fakeregfile_128x64
     - 10
   * - ``u_lock`` row RAM and symbol RAM
     - fakeregfile_128x64
     - 19
   * - ``u_integ`` status tables and band phases
     - fakeregfile_128x64
     - 9

The estimate report of the same synthesis names the latest paths. The latest
register-to-register paths end in ``u_integ`` (the reacquisition due flag of
the tail, +28 ps, and a partial sum of the band check, +88 ps), in ``u_lock``
(stage 5 of the lock pipeline, +90 ps) and in ``u_corr`` (the slave carrier
phase in stage 9 of a lane, +91 ps). The latest path to an output port
(``s_axil_wready``) has 348 ps to spare.

Paths that fail before repair
-----------------------------

The path report before repair has 282 endpoints with negative slack. They are
listed below, grouped by unit and by register or macro pin. ``make synth``
prints the five worst paths only, and the full list came from the same
synthesis with an endpoint report added. In the larger groups the worst path
has one net whose driver was left small for a large load, and that single
stage takes most of the miss. All of these paths meet by the estimate of the
layout.

.. list-table::
   :header-rows: 1
   :widths: 10 30 8 10 42

   * - Unit
     - Endpoints
     - Count
     - Slack (ps)
     - Cause and planned fix
   * - bk_lock
     - symbol RAM write address
     - 33
     - -1,164.7
     - The address (slot times 12 plus bank and word) is added in the write
       cycle and drives 11 macros from one adder cell. Planned fix: register
       the write address, data and enable in ``bk_lock_nav``, or carry the
       slot's base address down the lock pipeline as a field.
   * - bk_lock
     - symbol RAM read address
     - 22
     - -539.4
     - Same address sum for the packet builder. Planned fix: load a word
       address register with the base when a packet is taken and increment
       it per word.
   * - bk_lock
     - lock pipeline stage 5
     - 18
     - -91.5
     - The magnitude and PLI means shift by a threshold field and then add.
       Planned fix: do the shifts in stage 4 and keep only the add in stage 5.
   * - bk_corr
     - pair hold, held event, dump FIFO write data, snapshot
     - 44
     - -463.8 to -347.0
     - One bit of the stage 9 visit register steers the dump record, the
       event and the snapshot, and drives 39 loads through one inverter.
       Planned fix: the buffer tree of layout. If layout misses it, decode the
       select in stage 8 as a registered field.
   * - bk_corr
     - lane state RAM write enable
     - 48
     - -119.8
     - Same stage 9 bit into 12 macro enables. Planned fix as above.
   * - bk_corr
     - stale update flags and record sequence of the config block
     - 102
     - -160.5 and -42.7
     - One sum bit of an adder fans out to 26 loads. Planned fix: buffering,
       or register that bit where the protocol leaves a cycle.
   * - bk_corr
     - dump FIFO count
     - 2
     - -98.1
     - The arbiter's grant becomes the FIFO pop, which one small gate drives
       into 16 loads ahead of the count update. Planned fix: buffering.
   * - bk_corr
     - stage 9 slave carrier phase and accumulators
     - 5
     - -25.4 and -25.2
     - Wide adds, near the clock before buffering. Planned fix: buffering.
   * - bk_integ
     - band check partial sum, product and carry
     - 6
     - -64.6 to -26.1
     - The product index selects the operands (41 loads) in front of the
       multiply-add, so the select and the add share one stage. Planned fix:
       register the selected operands one stage earlier.
   * - bk_loop
     - CORDIC x and y of one iteration
     - 2
     - -10.6 and -4.6
     - The sign of y steers 40 adder inputs. Planned fix: buffering. A copy of
       the sign register is merged away by synthesis, and summing both
       directions and selecting after the adders came out slower.

``bk_fe``, ``bk_meas``, the DMA engine and the register block have no
endpoint with negative slack in either report.

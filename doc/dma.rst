DMA engine (bk_host_dma)
========================

The DMA engine writes 64-byte records into three rings in memory through the
64-bit AXI4 master. Ring 0 takes measurement records, ring 1 navigation symbol
packets and ring 2 acquisition results. Each producer offers its records on a
valid and ready stream of ``bk_record_t``. The engine picks one waiting record
at a time, round robin over the rings, decides whether it is written or
dropped, and turns a written record into one 8-beat INCR burst. Up to four
bursts wait for their write responses, and each ring's write index moves only
when the response of its oldest burst comes back. The ring registers
themselves live in bk_host_regs, which reads the write index, error bit and
drop count from the engine.

The register view and the ring rules are in the DMA rings section of the
interface specification. This page explains how the engine meets them and
fixes the few details that the register view leaves open.

Ports
-----

The module takes the type parameters ``record_t`` (default
``bk_pkg::bk_record_t``) and ``event_t`` (default ``bk_pkg::bk_event_t``). All
ports are in the ``clk`` domain. Ring arrays are indexed by ring number.

======================  ===  ==================  ==================================================
Port                    Dir  Width or type       Meaning
======================  ===  ==================  ==================================================
``clk``                 in   1                   core clock
``rst_n``               in   1                   core reset, active low, asynchronous
``sample_index``        in   48                  current sample index, stamped on drop events
``record_valid``        in   3                   a record is offered on ring r
``record_ready``        out  3                   the record of ring r is taken
``record``              in   ``record_t [3]``    record of ring r, word b goes out on beat b
``ring_base``           in   40 x 3              ``RING_BASE``, bits 5:0 zero
``ring_size``           in   16 x 3              ``RING_SIZE``
``ring_read_index``     in   16 x 3              ``RING_READ_INDEX``
``ring_enable``         in   3                   ``RING_CTRL.ENABLE``
``ring_error_clear``    in   3                   one-cycle pulse, software wrote 1 to ``ERROR``
``ring_write_index``    out  16 x 3              ``RING_WRITE_INDEX``
``ring_error``          out  3                   ``RING_STATUS.ERROR``
``ring_drop_count``     out  32 x 3              ``RING_DROP_COUNT``
``ring_advanced``       out  3                   one-cycle pulse per write index step
``ring_dropped``        out  3                   one-cycle pulse in a cycle with one or two drops
``dma_awcache``         in   4                   ``DMA_CTRL.AWCACHE``
``dma_awprot``          in   3                   ``DMA_CTRL.AWPROT``
``dma_outstanding``     out  3                   ``DMA_STATUS``, bursts in flight
``event_valid``         out  1                   a ``RING_DROP`` event is offered
``event_ready``         in   1                   the event queue takes it
``event_out``           out  ``event_t``         type ``RING_DROP``, slot 0, detail = ring
``m_axi_aw*``           out                      write address channel, see below
``m_axi_w*``            out                      write data channel
``m_axi_b*``            in                       write response channel (``m_axi_bready`` out)
======================  ===  ==================  ==================================================

The AXI4 signals are those of the top level: ``m_axi_awid`` [3:0],
``m_axi_awaddr`` [39:0], ``m_axi_awlen`` [7:0], ``m_axi_awsize`` [2:0],
``m_axi_awburst`` [1:0], ``m_axi_awlock``, ``m_axi_awcache`` [3:0],
``m_axi_awprot`` [2:0], ``m_axi_awvalid``, ``m_axi_awready``,
``m_axi_wdata`` [63:0], ``m_axi_wstrb`` [7:0], ``m_axi_wlast``,
``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_bid`` [3:0], ``m_axi_bresp``
[1:0], ``m_axi_bvalid`` and ``m_axi_bready``. They connect straight to the top
ports. A producer must hold ``record_valid`` and its record until
``record_ready``, and ``record_ready`` comes from a register.

From record to burst
--------------------

A record that is written becomes one burst at base + 64 x issue index, with
``AWID`` the ring number, ``AWLEN`` 7, ``AWSIZE`` 3, ``AWBURST`` INCR,
``AWLOCK`` 0, all strobes set, and ``AWCACHE`` and ``AWPROT`` as they stood in
``DMA_CTRL`` when the record was taken. The base is 64-byte aligned, so a
burst never crosses a 4 KB boundary.

The address and the first data beat are offered in the same cycle. We never
offer a beat before its burst's address is offered, and we never wait for
``AWREADY`` before offering the data, because a slave may wait for both valids
before it raises either ready. The slave may therefore take the first beats
before the address. The record sits in a 512-bit shift register that moves
down one word per accepted beat, and ``WLAST`` marks the eighth beat. A new
burst starts only once the previous address and all eight beats have been
taken, so the W channel always carries the bursts in address order. Every
valid and its payload hold until the matching ready.

Picking and deciding
--------------------

In a cycle where no grant is pending, a ring is a candidate when it offers a
record, its state has settled (see below) and either the record must be
dropped or the engine is free. The engine is free when neither ``AWVALID`` nor
``WVALID`` is high and fewer than four bursts are in flight. The candidates are
served round robin, starting with the ring after the one granted last (ring 0
first after reset). The grant is registered, so a record decided in cycle
T - 1 is taken in cycle T, where ``record_ready`` is high.

A record is dropped when, in the decision cycle, the ring is disabled, its
``ERROR`` bit is set, its size is below 2, or it is full. It is also dropped
when the ring is disabled or stopped in the take cycle itself. A record taken
in the cycle an error response acts on its ring is still issued and completes
as a drop. Dropping needs no bus, so drops go ahead while a burst is under
way, at most one every two cycles. A written
record is one burst every 10 cycles at best (decide, take, eight beats).

The full test counts the bursts still in flight. We keep an issue index per
ring, the slot the next burst goes to, which runs ahead of the write index by
the bursts in flight. A ring is full when (issue index + 1) mod size equals
the read index. With nothing in flight this is the specification's test on
the write index. With bursts in flight it stops us from issuing a burst onto a
record software has not read yet. ``RING_STATUS.FULL`` in the register block
still uses the write index as it stands.

A ring's issue index changes when a burst is issued, when ``ENABLE`` rises
(it goes to 0) and when ``ERROR`` is cleared (it goes to the write index). In
the cycle of the change and the one after it the ring takes no part in
picking. This gives the registered full test and burst address, which follow
the issue index a cycle late, time to catch up. ``RING_BASE`` and
``RING_SIZE`` can only change while the ring is disabled, and a re-enable
settles the ring in the same way.

Responses and the write index
-----------------------------

``BREADY`` is low during reset and in the first cycle after it, and high from
then on. A
response is captured in a register and acts on its ring in the next cycle. As
``AWID`` is the ring number, the responses of one ring come back in issue
order, and the oldest burst in flight is always the one answered. Responses
of different rings may come back in any order.

Each ring counts its bursts in flight (up to four) and how many of the oldest
of them are stale. A response to a burst that is not stale, with ``OKAY`` or
``EXOKAY``, advances the write index by one, wrapping at the size, and pulses
``ring_advanced``. Every other response drops its record. So every record that
is taken is counted exactly once, either as a step of the write index or in
``RING_DROP_COUNT``.

``SLVERR`` and ``DECERR`` set ``ERROR``, drop the record and make every burst
still in flight on that ring stale, so those complete without moving the write
index and are counted as drops. ``ERROR`` stays set until software writes 1
to it, and if a new error response acts in that same cycle it stays set. On
the clear the issue index goes back to the write index, so the ring resumes at
the record that failed.

Clearing ``ENABLE`` only stops new bursts. Bursts already issued complete and
advance the write index as usual. When ``ENABLE`` rises again while old
bursts are still in flight, those bursts become stale. The write index keeps
its value until the last of them has completed and then goes to 0, so old
responses never move it. The issue index goes to 0 at once, so new records
can be written from slot 0 straight away. Their responses follow the stale
ones, because they share the ring's ID. The stale completions are counted as
drops, as their records never reach software in the new ring. A response that
acts in the very cycle ``ENABLE`` rises is treated the same way. Its burst was
in flight when the new enable began, so it drops and never steps the write
index, which is cleared in that cycle when no other old burst is left.

Timing
------

The model of the bench follows these latencies. Cycle numbers count the
``clk`` cycles in which a signal is high.

===================================================  =======================================
Event                                                Effect
===================================================  =======================================
record taken in cycle T                              decided on the inputs of cycle T - 1 and
                                                     checked again on ``ENABLE`` and
                                                     ``ERROR`` in cycle T
response handshake in cycle t                        write index, ``ERROR``, drop count and
                                                     bursts in flight change in cycle t + 2
record taken in cycle T                              ``dma_outstanding`` and the drop count
                                                     change in cycle T + 1
``ring_error_clear`` high in cycle k                 ``ERROR`` reads 0 from cycle k + 1, unless
                                                     an error response acts in cycle k
``ENABLE`` rises in cycle c                          issue index 0, and the write index 0 from
                                                     cycle c + 1 when no old burst is in flight
response handshake in cycle c - 1, ``ENABLE``        the record is dropped, the drop count
rises in cycle c                                     changes in cycle c + 1 and
                                                     ``ring_advanced`` stays low
first cycle after ``rst_n`` rises                    ``BREADY`` still low, ENABLE seen as
                                                     rising if it is set
===================================================  =======================================

A burst counts in ``DMA_STATUS`` from the cycle after its record is taken
until its response has acted, so the count also covers a burst whose address
has not gone out yet. It never exceeds 4.

Drop events
-----------

Every drop pulses ``ring_dropped`` for the ring, which sets
``IRQ_STATUS.RING_DROP`` in the register block. The engine also holds one
``RING_DROP`` event per ring for the event queue, stamped with the sample
index of the drop. While a ring's event waits for the queue, further drops of
that ring add no event, so a full ring that drops a thousand records raises
one event and a drop count of a thousand. A drop in the cycle after another
drop of the same ring always merges into its event. When several rings hold
an event, the lowest ring goes first.

Reset
-----

While ``rst_n`` is low, ``record_ready``, ``AWVALID``, ``WVALID`` and
``BREADY`` are low and every ring state is cleared. A core reset in the middle
of a burst abandons it. The memory side sees a burst cut short, either an
address that was taken with fewer than eight beats, or beats without an
address, and no more traffic for it. The interconnect must be reset with the
core, because the engine does not finish or wait for the cut burst. A write
response that still arrives after the reset is taken and ignored, and the
response assertion reports it in simulation. A record offered in the first
cycle after reset is decided in the third cycle and taken in the fourth,
because the rings settle first.

Assertions
----------

The module ends with concurrent assertions that address and data valids hold
with a stable payload until ready, that the first beat rises with its address,
that a burst starts only on an idle bus at a 64-byte aligned address, that no
more than four bursts are in flight and the per-ring counts add up to the
total, that every response matches a burst in flight, that producers hold
their records until taken, and that a held event is stable. Each ring adds
checks that nothing is issued into a stopped, unsettled or busy ring and that
its stale count never exceeds its bursts in flight.

Verification
------------

The bench ``dma`` (``make test BENCH=dma``) runs bk_host_dma on its own. Its
memory is cocotbext-axi's ``AxiRamWrite`` with pause generators on the AW, W
and B channels, or a bench slave that holds responses and returns them out of
order across IDs, with ``SLVERR`` or ``DECERR`` where a test asks for it. A
Python model of the ring protocol, written from the interface specification
and the timing table above, is stepped every cycle. The bench compares every
burst address and beat, and in every cycle the write index, ``ERROR``, drop
count and bursts in flight, against the model, and reads the memory back at
the end.

===========================  ===========================================================
Test                         What it exercises
===========================  ===========================================================
``single_records``           three records per ring, addresses and ``DMA_CTRL`` attributes
``backpressure``             random pauses on every channel, three busy rings, reading
``full_ring``                a ring of 4 filling up, sizes 1 and 0, drop events
``ring_wrap``                23 records through a ring of 5
``error_response``           ``SLVERR`` with bursts in flight, restart after the clear
``out_of_order_responses``   responses reordered across IDs, four bursts in flight
``decode_error``             ``DECERR`` and ``SLVERR`` from the reordering slave
``error_then_reenable``      ``ERROR`` cleared after a re-enable, with stale bursts in flight
``four_outstanding``         no responses, four bursts out and the fifth waiting
``stop_at_take``             ``ENABLE`` falling between the decision and the take
``reset_mid_burst``          core reset during a burst, a record in the first cycle after
``disable_and_reenable``     disabled ring completing, re-enable with old bursts in flight
``random_traffic``           random records, pauses, reading, enables and error windows
``dma_reenable_in_flight``   re-enable with one to four old bursts held, index cleared
``reenable_meets_response``  ``ENABLE`` rising in the cycle an old response acts, and one
                             and two cycles later
===========================  ===========================================================

The first thirteen tests pass with seeds 1 to 3, and the random, back-pressure,
reordering, error and reset tests also with seeds 4 to 20. An error response
landing exactly between the decision and the take is covered only by the take
check and its assertion, not by a directed test. ``dma_reenable_in_flight``
passes with seeds 1 to 5 and 11, and ``reenable_meets_response`` with seeds 1
to 3.

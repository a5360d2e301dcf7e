Prediction segments
===================

``cpg_pred`` keeps, for every target, a queue of the next prediction segments
the target will switch to. It fills the queues from the targets' prediction
rings through the DMA reader while the targets run, and serves the head of a
queue to the lane or search slot that asks for it. The client applies the
segment at its switch sample and then pops it, which frees room for the next
fetch. Each queue holds four segments, so a target always has the segment after
next at hand and a fetch has a whole segment length (1 ms at least) to arrive.

Segment format
--------------

A segment is one 32-byte entry of the target's prediction ring (ring
``CPG_RING_PRED_BASE + t``), little-endian, and the lookup port returns it
unchanged as the ``CPG_SEG`` word. Beat 0 of the DMA reader carries bytes 0 to
15.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Bits
     - Field
     - Format
     - Meaning
   * - 0 to 7
     - 63:0
     - ``START``
     - unsigned 64, even
     - receiver count of the switch sample
   * - 8 to 15
     - 127:64
     - ``F``
     - signed 64, 2^-64 cycle per sample
     - ``F_p`` from the switch on
   * - 16 to 23
     - 191:128
     - ``R``
     - signed 64, 2^-72 cycle per sample squared
     - ``R_p`` from the switch on
   * - 24 to 27
     - 223:192
     - ``J``
     - signed 32, 2^-72 cycle per sample squared per block
     - ``J`` from the switch on
   * - 28 to 31
     - 255:224
     - ``G_SEG``
     - signed 32, 2^-40 chip per sample
     - ``G_seg`` from the switch on

The switch sample in tracking samples is ``START >> 1`` on L1 and ``START`` on
L5, and segments must follow each other in the ring in switch order.

Fetching
--------

A target is fetched for while ``target_enable[t]`` is high, its queue has room,
and it is not resting. The unit picks such targets round-robin and has one
request in flight at a time. The pick is made from the enables of the cycle
before and is dropped when its target has been disabled since, or when
``time_break`` is high, so a request leaves one cycle after the pick. Each request asks for as many entries as the queue
has room for (``rd_req_count`` is 1 to 4) from ring ``t``. The entries are
written behind the queue's entries as they arrive, and they join the queue only
when the request's done comes without an error, one cycle after the done.

A request that comes back with fewer entries than asked for, or with an error,
puts the target to rest. A 1,024-cycle retry timer wakes all resting targets at
once, so a segment that software adds to an empty ring is fetched after the
next tick, once the targets ahead of it in the round-robin have been served. A target also stops resting when it is disabled. Software should
keep each ring at least two segments ahead of the switch being tracked.

Flush
-----

While ``target_enable[t]`` is low the target's queue is empty, and nothing is
fetched for it. A high ``time_break`` empties every queue in the same way.
A request in flight is dropped, its entries lost, if its target is disabled, or
``time_break`` is high, in any cycle from the first cycle of ``rd_req_valid`` to
the cycle after ``rd_done_valid``. The ring's ``HEAD`` has moved past those
entries by then, so software that restarts the target also rewinds or refills
its ring.

A request whose done reports an error is dropped the same way and counted in
``ERROR_COUNT``. The bus stops the ring on an error, so the request is retried
at every retry tick, and counted again, until software restarts the ring.

Lookups and pops
----------------

Seven clients use the ``seg`` port: the lanes (clients 0 to 3), the search
slots (4 and 5) and the handover engine of channel control (6). A lookup names a target and is answered with
``seg_rsp_present`` and, when it is 1, the head segment in ``seg_rsp_data``.
A target beyond the build reads as not present. The clients share one RAM read,
granted round-robin, so a lookup is accepted within 7 cycles and answered
exactly 2 cycles after the cycle in which it was accepted. The answer shows the
queue after every pop, commit and flush of the acceptance cycle and the cycles
before it.

``seg_pop_valid[c]`` removes the head of the queue of ``seg_pop_target[c]`` at
the end of the cycle. Pops from several clients in one cycle are all taken, two
pops of the same target removing two entries. A pop never takes more than the
queue held at the start of the cycle, so a pop of an empty queue does nothing,
and a pop that meets the commit of new entries takes the old head and leaves
the new entries behind it. A flush in the same cycle wins over both.

Lateness is judged by the clients, not here. A lane or slot that first sees a
segment whose switch is already behind it applies the segment at its next block
start and raises SEG_LATE itself. The unit raises no interrupt.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Access
     - Meaning
   * - ``0x0600``
     - ``FETCH_COUNT``
     - 31:0
     - RO
     - requests made, wrapping
   * - ``0x0604``
     - ``ENTRY_COUNT``
     - 31:0
     - RO
     - entries that joined a queue, wrapping
   * - ``0x0608``
     - ``ERROR_COUNT``
     - 31:0
     - RO
     - requests whose done reported an error, wrapping
   * - ``0x060C``
     - ``LEVEL_TARGET``
     - 5:0
     - RW
     - target shown in ``LEVEL``
   * - ``0x0610``
     - ``LEVEL``
     - 2:0, 8, 9
     - RO
     - entries held (0 to 4), a request in flight for the target (bit 8), the
       target resting (bit 9); 0 for a target beyond the build

Every access is answered the next cycle. Another offset in the region, or a
write to a read-only register, answers SLVERR.

Reset
-----

A core reset empties every queue, clears the counters and forgets a request in
flight. The bus is reset with the core, so no beat of that request arrives
after the reset. No lookup is accepted while the unit is in reset.

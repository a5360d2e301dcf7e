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

A target is a candidate for a fetch while ``target_enable[t]`` is high, its
queue has room, it is not resting, it has no request in flight and no flush
holds it. The unit picks candidates round-robin from registered flags and keeps
up to four requests in flight (``CPG_PRED_INFLIGHT``), each for a different
target, on its one read client. A pick is offered in the next cycle and dropped
there if its target has been disabled or flushed since, or if ``time_break`` is
high. Otherwise the request appears on ``rd_req_valid`` in the cycle after the
offer and is held until ``rd_req_ready``. The next pick is made once the
request has been taken and fewer than four are in flight, so the unit can ask
for a new request every three cycles. Each request asks for as many entries as
the queue has room for (``rd_req_count`` is 1 to 4) from ring ``t``.

The reader answers the requests in the order it took them, the beats in one
stream and the dones in another. A request's beats end with ``rd_data_last``,
so the unit moves on to the next request at that mark, and the next request's
beats may come before the done of the one before. A request that reads no entry
has no beats, and the unit moves on at its done instead. The reader sends such
a done before the first beat of any later request of the unit, because it takes
the unit's next request only after that done (Bus, registers and DMA, "Reading
an input ring"). The entries are written behind the queue's entries as they
arrive, and they join the queue only when the request's done comes without an
error, one cycle after the done. A request's done comes after its last beat or
with it.

A request that comes back with fewer entries than asked for, or with an error,
puts the target to rest. A resting target wakes in any of three ways:

* the 1,024-cycle retry timer wakes every resting target at once;
* a ``tail_wake_valid`` pulse from the bus, sent after software has written
  the ``TAIL`` of the target's prediction ring, ends that target's rest in the
  next cycle;
* disabling the target clears its rest.

A short answer does not put the target to rest if a TAIL wake or a flush of the
target came while the request was in flight, because software may have added
segments after the bus read the ring. When every target of the L1/L5 build is
given a segment at once, the last one is served after about ten latencies of
the reader. The figures are in the test plan, "Prediction queues".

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

Flush for an AIDING command
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An AIDING command with FLUSH (Vector-tracking aiding, "Flush") reaches the unit
as a one-cycle pulse on ``flush_valid`` with the channel's target and the
command's block ``b``. The unit takes it at once and carries it out in this
order:

#. In the cycle after the pulse the target's queue keeps only the segments
   ahead of the first one that switches at or after the block's first sample.
   Segments of a ring follow each other in switch order, so these are exactly
   the segments that switch before the block. A lookup or pop of the target in
   that cycle sees the trimmed queue.
#. In the cycle after the pulse the unit raises ``skip_req_valid`` with
   ``skip_req_ring`` set to ``CPG_RING_PRED_BASE + t`` and holds it until
   ``skip_req_ready``. The target is held from new fetches until then.
#. A request of the target that the reader has taken is dropped, its entries
   lost, if the pulse comes in any cycle from its ``rd_req_ready`` to the
   cycle of its done. A request whose entries join in the cycle of the pulse
   is not dropped, and its entries are trimmed like the others.
#. A request of the target that still waits for ``rd_req_ready`` at the pulse
   is dropped if it is taken in the cycle of the pulse or later, up to the
   cycle of ``skip_req_ready``. It was then taken before the move and holds
   entries that the move skips. If it is taken after ``skip_req_ready`` it is
   kept, because it reads only entries written after the move. Its entries
   join the queue behind the segments that the trim kept.
#. ``flush_done`` pulses in the cycle after ``skip_req_ready``. The target is
   not resting and is fetched for as usual from then on.

The bus never answers a request and a move in one cycle (Bus, "Ring move"),
so a request taken in the cycle of ``skip_req_ready`` does not occur. It would
count as taken before the move. With the bus's bound on the move,
``flush_done`` comes at most 35 cycles after the ``flush_valid`` pulse once the
bus has swept its ring table after reset, whatever
the reader does with the requests of the target, so the flush never waits for
a request that the reader holds back for a memory latency.

A segment switches at or after the block when ``((s >> 10) - b) mod 2^32 <
2^31`` for its switch tracking index ``s``, which is ``START >> 1`` on L1 and
``START`` on L5. This agrees with the rule ``(s - 1024 b) mod 2^64 < 2^63`` of
Vector-tracking aiding, "Flush", whenever ``s`` is below 2^42 and the switch
lies within 2^31 blocks of ``b``, and unlike that rule it still holds once the
32-bit ``BLOCK_L1`` and ``BLOCK_L5`` have wrapped. We take the band from the
target number: targets 24 to 35 of the L1/L5 build are L5 channels, and every
other target is read as L1, as a search slot is never flushed. The unit keeps
the switch block of every queued segment in four RAMs of one word per target,
one RAM per queue slot, written as each segment arrives, so all four are read
in the cycle of the pulse.

A ``time_break`` in the cycle of the pulse or later, up to the cycle in which
the move is taken, ends the flush. ``flush_done`` pulses in the next cycle,
``skip_req_valid`` falls in the next cycle even if the bus has not taken it, and
no move is made. The time break empties every queue anyway. Channel control
sends a flush only after the ``flush_done`` of the one before, and the unit
handles one at a time.

Example: a pulse for target 30 in cycle ``F`` raises ``skip_req_valid`` in
cycle ``F + 1`` and trims the queue at the end of that cycle. If the bus takes
the move in cycle ``F + 1``, ``flush_done`` pulses in cycle ``F + 2``. Suppose a
request of target 30 for two entries has waited for ``rd_req_ready`` since
cycle ``F - 10`` and the reader takes it in cycle ``F + 300``. It is kept, and
the entries it reads are the first two that software wrote after the command's
answer.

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

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``reg_req_*``, ``reg_rsp_*``
     - in/out
     - register port, every access answered the next cycle
   * - ``time_break``, ``target_enable``
     - in
     - empty every queue, or the queue of each disabled target
   * - ``rd_req_*``, ``rd_data*``, ``rd_done_*``
     - out/in
     - read client of the bus reader, up to four requests in flight
   * - ``seg_req_*``, ``seg_rsp_*``, ``seg_pop_*``
     - in/out
     - lookups and pops of the seven clients
   * - ``flush_valid``, ``flush_target``, ``flush_block``
     - in
     - flush of an AIDING command from channel control, one-cycle pulse,
       always taken
   * - ``flush_done``
     - out
     - one-cycle pulse after the ring move was taken or the flush was ended
       by ``time_break``
   * - ``skip_req_valid``, ``skip_req_ready``, ``skip_req_ring``
     - out/in/out
     - ring move to the bus, held until ready unless a time break ends the
       flush
   * - ``tail_wake_valid``, ``tail_wake_target``
     - in
     - a register write of ``TAIL`` of the target's prediction ring, one-cycle
       pulse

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
     - requests taken by the reader, wrapping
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
       target resting (bit 9); 0 for a target beyond the build. Bit 8 is set
       from the cycle after the request is offered to the cycle in which its
       entries join

Every access is answered the next cycle. Another offset in the region, or a
write to a read-only register, answers SLVERR.

Reset
-----

A core reset empties every queue, clears the counters and forgets the requests
in flight and a flush under way, which gets no ``flush_done``. The bus and
channel control are reset with the core, so no beat of those requests arrives
after the reset and no flush waits for its answer. No lookup is accepted while
the unit is in reset.

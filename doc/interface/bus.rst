Bus, registers and DMA
======================

``cpg_bus`` connects the core to the outside world through two AXI ports. The
32-bit AXI4-Lite slave gives software the register map. The bus serves the
global registers and the ring table itself and forwards every other region to
the unit that owns it. The 128-bit AXI4 master moves ring entries between
memory and the units: a DMA reader fetches prediction segments and assistance
words from input rings, and a DMA writer stores measurement records, search
results, maps and discriminator records into output rings. A ring table holds
base, size and the two pointers of every ring, and the interrupt registers
collect the event pulses of all units into one level output. cpg_pred can also
move the ``HEAD`` of a prediction ring to its ``TAIL`` in one table operation,
and the bus tells it when software has written the ``TAIL`` of a prediction
ring.

Everything runs on ``clk`` and is reset by ``rst_n``, which is synchronous to
``clk`` inside the core. The bus has the same ports in both builds. The build
parameter only changes the ring count and the measurement record size.

The gates that hold the AXI valids and readies low in reset take
``port_rst_n`` instead of ``rst_n``. The core's reset synchronizer drives it
from a flop of its own beside the one that drives ``rst_n``, so the two are
equal at every moment, but ``port_rst_n`` reaches only these ten gates. The
chip outputs keep 30% of the period, and this way their timing does not
depend on the buffer tree of a reset that reaches every register of the core.

Register map
------------

Addresses are byte addresses of 32-bit words. The two low address bits are
ignored, so every access is taken as a word access.

.. list-table::
   :header-rows: 1

   * - Range
     - Served by
   * - ``0x0000`` to ``0x00FF``
     - bus, global and interrupt registers
   * - ``0x0100``, ``0x0200``, ... ``0x0900`` (``0x100`` each)
     - time, fe, corr, loop, meas, pred, gen, acqmf, acqpost
   * - ``0x0A00`` to ``0x0BFF``
     - fe, statistics banks (L1 at ``0x0A00``, L5 at ``0x0B00``)
   * - ``0x0C00`` to ``0x0FFF``
     - chan
   * - ``0x1000`` to ``0x2FFF``
     - bus, ring table (ring ``r`` at ``0x1000 + 32r``)
   * - ``0x3000`` to ``0x3FFF``
     - gen, per target (target ``t`` at ``0x3000 + 64t``)
   * - ``0x4000`` to ``0x5FFF``
     - chan, per channel (128 bytes each)
   * - ``0x6000`` to ``0x6FFF``
     - loop, per channel (64 bytes each)
   * - ``0x7000`` to ``0x7FFF``
     - corr, per channel (32 bytes each)
   * - ``0x8000`` to ``0x81FF``
     - fe, mitigation registers (L1 at ``0x8000``, L5 at ``0x8100``)
   * - ``0x8200`` to ``0xFFFF``
     - unmapped, SLVERR from the bus

The bus forwards the whole mitigation range in both builds. In the L1 build
the fe unit answers every access to the L5 half with an error.

AXI4-Lite slave
---------------

The slave serves one transaction at a time. While it is idle it looks at the
valid signals once per cycle. A write is taken when ``AWVALID`` and ``WVALID``
are both high, and otherwise a read is taken when ``ARVALID`` is high, so a
write wins when both arrive in the same cycle. The chosen transaction is
accepted one cycle later: ``AWREADY`` and ``WREADY`` rise together for exactly
one cycle (or ``ARREADY`` alone), and the master's valid signals must still be
high then, as AXI requires. No other ready signal is raised until the response
has been taken with ``BREADY`` or ``RREADY``. ``AWPROT`` and ``ARPROT`` are
ignored.

The response is ``OKAY`` or ``SLVERR``. A failed read returns ``RDATA = 0``.
The slave answers ``SLVERR`` and changes nothing for:

* a write whose ``WSTRB`` is not ``4'hF`` (it is never forwarded);
* an unmapped address, an unmapped offset in the global region or ring table,
  or a ring id that the build does not have;
* a write to a read-only register, or a ring-table write that breaks the rules
  given below;
* a forwarded access that the unit answers with ``reg_rsp_error``;
* a forwarded access that the unit leaves unanswered (time-out).

Forwarding
~~~~~~~~~~

An access to a unit's region becomes one ``reg_req_valid`` pulse on that unit's
port, with ``reg_req_write``, ``reg_req_addr`` (the full byte address with bits
1:0 cleared) and ``reg_req_wdata`` held from the pulse until the transaction
ends. A ``reg_rsp_valid`` from that unit in any of the 256 cycles after the
pulse ends the access, with ``reg_rsp_rdata`` and ``reg_rsp_error``. If none
comes, the bus answers ``SLVERR`` with ``RDATA = 0``. A response from a unit
that the bus is not waiting on is ignored, and it breaks the unit's contract
(at most 64 cycles).

Reset
~~~~~

``AWREADY``, ``WREADY``, ``ARREADY``, ``BVALID`` and ``RVALID`` are low while
``rst_n`` is low. Let edge 0 be the first rising edge of ``clk`` at which
``rst_n`` is sampled high. The ready signals stay low in the cycle after edge 0
too, so no handshake can complete on edge 0 or edge 1. A master that raises its
valid signals right after edge 0 sees its transaction accepted on edge 2.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x43504701``
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010001`` (major in bits 31:16, minor in bits 15:0)
   * - ``0x008``
     - ``CONFIG``
     - RO
     - build description, see below
   * - ``0x00C``
     - ``SCRATCH``
     - RW
     - 32 bits for software, reset to 0
   * - ``0x010``
     - ``IRQ_STATUS``
     - RW1C
     - one bit per interrupt source, reset to 0
   * - ``0x014``
     - ``IRQ_ENABLE``
     - RW
     - one bit per interrupt source, reset to 0
   * - ``0x018``
     - ``IRQ_PENDING``
     - RO
     - ``IRQ_STATUS & IRQ_ENABLE``
   * - ``0x020`` to ``0x030``
     - ``RING_ERROR0`` to ``RING_ERROR4``
     - RO
     - stopped rings, bit ``r % 32`` of ``RING_ERROR(r / 32)`` for ring ``r``

Every other offset in ``0x000`` to ``0x0FF`` is unmapped. The interrupt
registers use bits 21:0 and read zero above.

.. list-table:: ``CONFIG``
   :header-rows: 1

   * - Bits
     - Field
     - L1 build
     - L1/L5 build
   * - 7:0
     - ``CHANNELS``
     - 24
     - 36
   * - 15:8
     - ``TARGETS``
     - 26
     - 38
   * - 19:16
     - ``LANES``
     - 2
     - 4
   * - 23:20
     - ``SLOTS``
     - 2
     - 2
   * - 24
     - ``L5``
     - 0
     - 1

Interrupts
~~~~~~~~~~

Each unit pulses its own bits of ``irq_event`` for one cycle, and the bus pulses
bit 7 (``RING_ERROR``) when it stops a ring. A pulse sets its bit in
``IRQ_STATUS``. Writing a 1 clears a bit, and writing 0 leaves it alone. The bit
numbers are:

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Bit
     - Name
   * - 0
     - ``TIME_BREAK``
     - 11
     - ``SEARCH_ERROR``
   * - 1
     - ``FE_LOSS``
     - 12
     - ``CHAN_STATE``
   * - 2
     - ``LANE_OVERRUN``
     - 13
     - ``CHAN_CMD``
   * - 3
     - ``LATE_CORR``
     - 14
     - ``PPS``
   * - 4
     - ``SEG_LATE``
     - 15
     - ``EVENT``
   * - 5
     - ``ASSIST_UNDERRUN``
     - 16
     - ``STEER``
   * - 6
     - ``WIPE_MISMATCH``
     - 17
     - ``ACQ_SAT``
   * - 7
     - ``RING_ERROR``
     - 18
     - ``FE_STATS``
   * - 8
     - ``MEAS_RECORD``
     - 19
     - ``RECORD``
   * - 9
     - ``MEAS_DROP``
     - 20
     - ``MIT_OVERLOAD``
   * - 10
     - ``SEARCH_DONE``
     - 21
     - ``MIT_NOTCH``

A global register write takes effect on the clock edge at which ``BVALID``
rises. A read returns the value held just before the edge at which ``RVALID``
rises. When an event pulse and a clearing write of the same bit fall on the same
edge, the pulse wins and the bit stays set.

``irq`` is a register. In every cycle it equals the OR of
``IRQ_STATUS & IRQ_ENABLE`` as they stand in that cycle, so it rises on the edge
that sets a pending bit and falls on the edge of the write that clears or masks
the last one.

Rings
-----

A ring is an array of ``SIZE`` equal entries in memory, starting at ``BASE``.
Entry ``i`` starts at byte address ``BASE + i * E``, where ``E`` is the entry
size of the ring's kind. Each ring has two pointers below ``SIZE``. The producer
moves ``TAIL`` past the entries it has filled, and the consumer moves ``HEAD``
past the entries it has used. A ring holds ``(TAIL - HEAD) mod SIZE`` entries,
so it is empty when ``HEAD == TAIL`` and full when ``(TAIL + 1) mod SIZE ==
HEAD``, and it can hold ``SIZE - 1`` entries at most.

Input rings carry data from software to the units. Software fills entries and
moves ``TAIL``, and the DMA reader moves ``HEAD``. Output rings carry data to
software. The DMA writer fills entries and moves ``TAIL``, and software moves
``HEAD``.

.. list-table::
   :header-rows: 1

   * - Ring id
     - Kind
     - Entry size ``E``
     - Beats
   * - 0 to ``NT - 1``
     - input, prediction segments of target ``id``
     - 32 bytes
     - 2
   * - 64 to ``64 + NT - 1``
     - input, assistance words of target ``id - 64``
     - 16 bytes
     - 1
   * - 128
     - output, measurement records
     - 32 + 32 × channels (800 in L1, 1184 in L1/L5)
     - 50 or 74
   * - 129
     - output, acquisition results
     - 128 bytes
     - 8
   * - 130, 131
     - output, acquisition maps of slots 0 and 1
     - 131072 bytes
     - 8192
   * - 132
     - output, discriminator records
     - 128 bytes
     - 8

``NT`` is the target count (26 in the L1 build, 38 in the L1/L5 build). Every
other id is unmapped. Beat ``k`` of an entry is bytes ``16k`` to ``16k + 15``,
little-endian, so for example prediction segment ``i`` of target 3 is read as
two beats from ``BASE + 32i`` and ``BASE + 32i + 16``. A stop of ring 132 shows
in bit 4 of ``RING_ERROR4``.

Ring table registers
~~~~~~~~~~~~~~~~~~~~

Ring ``r`` has eight words at ``0x1000 + 32r``. All fields are 0 after reset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x00``
     - ``BASE_LO``
     - RW
     - byte address bits 31:4 in bits 31:4. Bits 3:0 read 0 and are ignored
       on write, so ``BASE`` is always 16-byte aligned
   * - ``0x04``
     - ``BASE_HI``
     - RW
     - byte address bits 39:32 in bits 7:0. Bits 31:8 read 0 and are ignored
   * - ``0x08``
     - ``SIZE``
     - RW
     - number of entries, 2 to 65535, in bits 15:0
   * - ``0x0C``
     - ``HEAD``
     - RW
     - entry index in bits 15:0
   * - ``0x10``
     - ``TAIL``
     - RW
     - entry index in bits 15:0
   * - ``0x14``
     - ``CTRL``
     - RW
     - bit 0 ``ENABLE``. Bits 31:1 read 0 and are ignored
   * - ``0x18``
     - ``STATUS``
     - RO
     - bit 0 ``STOPPED``, bits 2:1 ``RESP``, bit 3 ``BUSY``
   * - ``0x1C``
     - reserved
     -
     - unmapped

``STOPPED`` is set when an AXI error stops the ring, and ``RESP`` keeps the
response code of the last such error (2 for SLVERR, 3 for DECERR) until the
next one. ``BUSY`` is 1 while a DMA transfer of the ring is in flight, from the
moment the bus takes the request until its pointer update. ``RING_ERROR`` in the
global region mirrors ``STOPPED`` of every ring.

We call ``TAIL`` of an input ring and ``HEAD`` of an output ring the software
pointer, and the other one the hardware pointer. Writes follow these rules, and
a write that breaks one answers SLVERR and changes nothing:

.. list-table::
   :header-rows: 1

   * - Register
     - Rule
     - Effect
   * - ``BASE_LO``, ``BASE_HI``
     - ring disabled and not ``BUSY``
     - sets the base
   * - ``SIZE``
     - ring disabled and not ``BUSY``, value 2 to 65535
     - sets the size and clears ``HEAD`` and ``TAIL`` to 0
   * - hardware pointer
     - ring disabled and not ``BUSY``, value below ``SIZE``
     - sets the pointer
   * - software pointer
     - value below ``SIZE``, at any time
     - sets the pointer
   * - ``CTRL``
     - ``ENABLE = 1`` needs ``SIZE >= 2``
     - sets ``ENABLE``, and writing ``ENABLE = 1`` also clears ``STOPPED``
   * - ``STATUS``
     - read-only
     -

Clearing ``ENABLE`` stops new transfers only. A transfer already taken runs to
its end and updates its pointer as usual.

Reading an input ring
~~~~~~~~~~~~~~~~~~~~~

A read client asks for ``rd_req_count`` entries of ``rd_req_ring`` and holds
``rd_req_valid`` until ``rd_req_ready``. A count of 0 reads nothing, and a count
above 16 is taken as 16. The bus takes requests one at a time, round-robin over
the clients that have one waiting, and decides from the table:

.. list-table::
   :header-rows: 1

   * - Ring state
     - Entries read
     - ``rd_done_count``
     - ``rd_done_error``
   * - not an input ring id of the build
     - none
     - 0
     - 1
   * - ``STOPPED``
     - none
     - 0
     - 1
   * - disabled
     - none
     - 0
     - 0
   * - enabled, holding ``A`` entries
     - ``n = min(count, A)`` from ``HEAD``
     - ``n``
     - 1 if any beat had an error response

If ``n`` is 0 (an empty ring) nothing is read. Otherwise the bus marks the ring
``BUSY`` and reads entries ``HEAD`` to ``HEAD + n - 1`` (wrapping past
``SIZE - 1`` to entry 0). Their beats go to the client in ring order, one per
cycle on ``rd_data_valid`` whenever they arrive, with ``rd_data_last`` on the
final one. The client can't stall them.

After the final beat the bus updates the table and then pulses
``rd_done_valid``. Without an error it sets ``HEAD`` to ``(HEAD + n) mod
SIZE``. If any beat of the request came back SLVERR or DECERR, the beats are
still delivered, ``rd_done_error`` is 1 and the client must drop them. ``HEAD``
then stays where it was, and the ring is stopped: ``ENABLE`` is cleared,
``STOPPED`` is set, ``RESP`` takes the code of the first error of the request,
and the ``RING_ERROR`` interrupt is raised. In every case ``rd_done_valid``
comes at least one cycle after ``rd_req_ready``, and ``BUSY`` is clear again by
the time it comes.

Each ring has one transfer in flight at most. A request for a ring that is
``BUSY`` waits, with ``rd_req_ready`` low, until the earlier transfer is done.
Requests for different rings overlap freely.

A client may have up to four requests in flight, counted from ``rd_req_ready``
to ``rd_done_valid``. It can offer its next request as soon as the one before
has been taken, and the bus takes it while fewer than four of the client's
requests and fewer than eight taken requests of all clients are in flight. The
beats and dones of one client come back in the order of its requests, so the
client matches them to its requests by counting. Every answered request has a
done, including a refused one, and a refused request's done waits for those of
the client's earlier requests. The beats of a later request may arrive before
the done of an earlier one. A request for a ``BUSY`` ring still waits, and the
client's later requests wait behind it. For example, cpg_pred may ask for
targets 3, 7, 12 and 20 in four consecutive requests. The beats of target 3
then come before those of target 7, and the done of target 3 comes before the
done of target 7, though it may come after some of target 7's beats.

A request that reads nothing (a count of 0, an empty, disabled or stopped ring,
or an id the build does not have) has no ``rd_data_last`` for the client to move
on at, only its done. The beats of a client's request must therefore never
arrive before the done of an earlier request of the same client that delivered
no beat. The bus keeps this by taking no further request of the client until
that done has been sent. In the example, if target 7's ring is empty, the bus
takes the request for target 12 only after the done of target 7, which itself
follows the done of target 3. The client loses up to one read latency after such
a request whenever an earlier request is still in flight. cpg_pred rests a
target after an empty read, so this is rare.

Writing an output ring
~~~~~~~~~~~~~~~~~~~~~~

The bus has three write clients: measurement records (client 0), search results
and maps (client 1) and discriminator records (client 2). A write client offers
a record of ``wr_req_beats`` beats for ``wr_req_ring`` and holds
``wr_req_valid`` until ``wr_req_ready``. Each client has one record in flight
at most. The bus takes requests one at a time, round-robin, and answers in the
``wr_req_ready`` cycle with ``wr_req_accept``:

.. list-table::
   :header-rows: 1

   * - Ring state
     - ``wr_req_accept``
   * - not an output ring id of the build
     - 0
   * - ``STOPPED`` or disabled
     - 0
   * - ``wr_req_beats`` is 0 or more than the ring's entry beats
     - 0
   * - full
     - 0
   * - otherwise
     - 1, entry ``TAIL`` is reserved and the ring is ``BUSY``

A refused client sends nothing and gets no ``wr_done_valid``. An accepted
client streams exactly ``wr_req_beats`` beats on ``wr_data_valid`` and
``wr_data_ready``. Beat ``k`` goes to byte ``BASE + TAIL * E + 16k``, and any
rest of the entry is left as it was. After the last write response of the record
the bus sets ``TAIL`` to ``(TAIL + 1) mod SIZE`` and then pulses
``wr_done_valid`` with ``wr_done_error = 0``. If any response of the record was
SLVERR or DECERR, the bus still takes every beat, leaves ``TAIL`` alone, stops
the ring as for a read and pulses ``wr_done_valid`` with ``wr_done_error = 1``.

As for reads, a request for a ring that is ``BUSY`` waits until that ring's
record is done, and a disabled or stopped ring refuses at once.

The records in flight share the write channels burst by burst, so a short
record never waits behind a whole map of 8192 beats. Once a record is accepted
its first burst goes out after at most one burst of each other record in
flight, plus a burst already presented on ``AW``. In the unit test
(``make test TESTS_ONLY="bus_disc*"``) a discriminator record written beside a
map waited at most 37 cycles from ``wr_req_ready`` to the ``AW`` handshake of
its first burst with the memory at full speed, and 149 cycles with random
backpressure on every channel, with at most one map burst in between.

AXI4 master
-----------

Both directions use ID 0, ``SIZE = 3'b100`` (16 bytes), ``BURST = INCR``,
``CACHE = 4'b0010`` (normal, non-cacheable, non-bufferable, so a write response
means the data has reached memory), ``PROT = 3'b000`` and a full write strobe.
Bursts are 1 to 16 beats long. A transfer is cut into bursts in address order,
each one as long as it can be without passing 16 beats, a 4 KB boundary or the
end of the ring. For example, with ``BASE = 0x8000_0FE0`` and ``SIZE = 8``,
three prediction segments from ``HEAD = 7`` are read as three bursts of 2 beats,
at ``0x8000_10C0``, ``0x8000_0FE0`` and ``0x8000_1000``. The first one ends at
the ring's end, and the other two are split at the 4 KB boundary.

At most four read bursts and four write bursts are outstanding. A read burst
is outstanding from its ``AR`` handshake to its last ``R`` beat, and a write
burst from its ``AW`` handshake to its ``B`` response. The bus may present write
data before the address. It holds ``RREADY`` and ``BREADY`` high out of reset.

Reads are issued request by request: the bursts of one request go out before
those of the next, and the requests of different clients overlap as soon as
the table has taken them. Writes are scheduled burst by burst, round-robin over
the records in flight, so the records of the three write clients interleave.

Reset
~~~~~

``rst_n`` resets the whole AXI interface, the memory side included, as AXI
requires. After a reset no burst, beat or response is owed in either direction,
and every client request is forgotten. The ring table is cleared to zero by a
sweep that takes one cycle per ring after the release. Ring-table accesses,
ring moves and DMA requests wait until it is done, so the first access after a
reset already sees every field at 0, and ``AWVALID``, ``WVALID`` and
``ARVALID`` stay low from the moment ``rst_n`` falls until the sweep is over.
Memory contents are not touched.

Ring move
---------

cpg_pred empties the way for new segments with a ring move, which sets
``HEAD`` to ``TAIL`` of a prediction ring in one ring-table operation.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Use
   * - ``skip_req_valid``
     - in
     - 1
     - a move is asked for, held until ``skip_req_ready``
   * - ``skip_req_ready``
     - out
     - 1
     - the move is taken and applied in this cycle
   * - ``skip_req_ring``
     - in
     - 8
     - ring id, held with ``skip_req_valid``

The move applies to an input ring of the build whatever its ``ENABLE`` and
``STOPPED`` bits, and it changes nothing else in the entry. Any other id is
answered with ``skip_req_ready`` and changes nothing. A move is ordered against
every other table operation by the grant, so an access that the table takes
after ``skip_req_ready`` already sees the new ``HEAD``.

cpg_pred must know which of its read requests the move skipped, so the bus
keeps the move apart from the lookups of the prediction read client
(``CPG_RD_PRED``). The move is not granted while such a lookup is under way,
from the cycle after the reader picks it to its ``rd_req_ready`` pulse. A move
that has waited for one lookup also keeps the reader from picking the next one
of that client until the move is taken. ``skip_req_ready`` and the client's
``rd_req_ready`` therefore never come in one cycle, and they come in the order
in which the table served them. A request whose ``rd_req_ready`` comes before
``skip_req_ready`` was taken before the move and reads entries that the move
skips, while one whose ``rd_req_ready`` comes after reads only entries from the
new ``HEAD`` on. A request still waiting for a ``BUSY`` ring is looked up again
later, and so falls on the side of the move on which it is finally taken.

Once the table has finished its sweep after reset, ``skip_req_ready`` comes at
most 33 cycles after the first cycle of ``skip_req_valid``. Every table
operation takes five cycles. The move waits for at most one lookup of the
prediction client, which may itself wait behind the operation in progress and
one of each other source (11 cycles to its grant, then 7 to its ready pulse),
and then for the operation in progress and one of each of the two other
sources. The bus checker asserts this bound.

When the ring is ``BUSY`` with a read, the transfer goes on. Its beats and its
done reach the client as usual, but its end leaves ``HEAD`` where the move put
it. If one of its beats had an error, the ring is still stopped at the end and
``HEAD`` again stays where the move put it. For example, with ``HEAD = 0``,
``TAIL = 12`` and a read of 8 entries in flight, a move sets ``HEAD`` to 12,
the reader still delivers entries 0 to 7, and ``HEAD`` reads 12 after the done.

TAIL wake
---------

After a register write of ``TAIL`` of prediction ring ``t`` (``t`` below the
build's target count) has been applied, the bus pulses ``tail_wake_valid`` for
one cycle with ``tail_wake_target = t``. The pulse comes before the write's
``BVALID``. A write of the same value still wakes the target. A refused write,
a write of another register or ring, a ``SIZE`` write that clears ``TAIL`` and a
ring move give no pulse.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Use
   * - ``tail_wake_valid``
     - out
     - 1
     - one-cycle pulse after an applied ``TAIL`` write of a prediction ring
   * - ``tail_wake_target``
     - out
     - 6
     - the target of that ring, valid with the pulse

Where requests meet
-------------------

Every ring-table access is one atomic read-modify-write of the ring's table
entry. That holds for a register read or write, the table lookup that takes a
DMA request, and the update at the end of a transfer. An update only follows a
taken lookup, so it always names a ring of the build. The table still checks
the ring id and writes nothing for an id the build does not have. The table
serves these one at a time in the order it grants them, round-robin between
the register slave, the reader, the writer and the ring move. Software can't
see that order, so it is free, and the outcomes are:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - software moves ``TAIL`` of an input ring while a read request is taken
     - the request counts the entries with the old or the new ``TAIL``
   * - software moves ``HEAD`` of an output ring while a write request is taken
     - the full check uses the old or the new ``HEAD``
   * - a register read of ``HEAD``, ``TAIL`` or ``STATUS`` meets a pointer
       update or a stop
     - the value before or after the update, never a mix
   * - software writes the software pointer while the hardware moves the other
     - both take effect
   * - software writes ``BASE``, ``SIZE`` or the hardware pointer while the ring
       is enabled or ``BUSY``
     - SLVERR, nothing changes
   * - software clears ``ENABLE`` during a transfer
     - the transfer completes and moves its pointer, new requests are refused
   * - software sets ``ENABLE`` while an error of the same ring is being
       recorded
     - if the write comes first the ring ends stopped, otherwise it ends
       enabled with ``STOPPED`` clear and ``RESP`` holding the error code
   * - two clients ask for the same ring
     - the second waits until the first transfer is done
   * - a client's request for a ring that its own earlier request holds
     - the request waits until that transfer is done, and the client's later
       requests wait behind it
   * - a client's request reads nothing while its earlier requests are in
       flight
     - its done follows theirs, and the client's next request is taken only
       after that done
   * - a ring move while a read of the ring is in flight
     - the read delivers its beats and its done, and its end leaves ``HEAD``
       where the move put it (an error still stops the ring)
   * - a ring move and a read request of the same ring
     - if the move is granted first, the request counts from the new ``HEAD``,
       otherwise the read is in flight when the move comes
   * - a ring move and a request of the prediction read client
     - never answered in one cycle, and ``rd_req_ready`` before
       ``skip_req_ready`` means the request was taken before the move
   * - a ring move and a software write of ``TAIL`` of the same ring
     - the move sets ``HEAD`` to the ``TAIL`` before or after the write,
       whichever the table granted first
   * - a ring move of a disabled or stopped ring
     - ``HEAD`` moves, ``ENABLE``, ``STOPPED`` and ``RESP`` stay
   * - a ``TAIL`` write of a prediction ring that the table refuses
     - SLVERR and no ``tail_wake_valid``
   * - an ``irq_event`` pulse and a ``IRQ_STATUS`` write clearing the same bit
       on one edge
     - the bit stays set
   * - a read and a write arrive on the AXI4-Lite slave in one cycle
     - the write is served first, then the read

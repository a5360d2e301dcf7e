Measurement records
-------------------

cpg_meas writes one record to the measurement ring (``CPG_RING_MEAS``) for each
measurement epoch. When the time base reports an epoch, the unit opens a
record, collects the snapshot that each lane sends for each of its channels at
the epoch's sample, and writes the record through its DMA write port once every
lane has finished the epoch's block. Records are written in epoch order. A
record holds a 32-byte header and a 32-byte entry for every channel of the
build (24 or 36), in channel order, so it is 800 bytes (50 beats) long in the
L1 build and 1,184 bytes (74 beats) in the L1/L5 build.

Records are built only while ``CTRL.ENABLE`` is set. It is clear after reset.
While ``rst_n`` is low the unit holds ``snap_ready`` and ``wr_req_valid`` low,
and a reset in the middle of a record abandons it (the bus resets with it).

Record format
~~~~~~~~~~~~~

All fields are little-endian. Beat 0 of the write carries bytes 0 to 15 of the
record, byte ``i`` of a beat in bits ``8i + 7:8i``. The entry of channel ``ch``
starts at byte ``32 + 32 * ch`` (beats ``2 + 2ch`` and ``3 + 2ch``).

.. list-table:: Header
   :header-rows: 1

   * - Bytes
     - Field
     - Content
   * - 0-3
     - epoch number
     - ``CPG_EPOCH_NUMBER`` of the epoch
   * - 4-5
     - flags
     - bits 5:0 ``CPG_EPOCH_FLAGS`` as the time base sent them, bits 9:6 the
       L1 mitigation flags and bits 13:10 the L5 mitigation flags (``BLANKED``,
       ``NOTCH0``, ``NOTCH1``, ``OVERLOAD`` from the lowest bit up, L5 zero in
       the L1 build), bits 15:14 zero
   * - 6
     - entry count
     - 24 or 36
   * - 7
     - reserved
     - zero
   * - 8-15
     - ``N_e``
     - receiver count of the epoch (``CPG_EPOCH_COUNT``)
   * - 16-19
     - seconds
     - receiver time, whole seconds (``CPG_EPOCH_SEC``)
   * - 20-27
     - sub-second
     - receiver time below the second in nominal samples, LSB 2^-32 sample
       (``CPG_EPOCH_SUB``, 58 bits, zero-extended)
   * - 28-31
     - dropped
     - the ``DROPPED`` counter when the record's write request was accepted

.. list-table:: Channel entry
   :header-rows: 1

   * - Bytes
     - Field
     - Content
   * - 0-3
     - code period count
     - snapshot ``CPG_SNAP_PERIOD``
   * - 4-5
     - chip index
     - snapshot ``CPG_SNAP_CHIP``
   * - 6-7
     - flags
     - bit 0 VALID, bit 1 INVALID_BLOCK, bit 2 SEG_LATE, bit 3 LATE_CORR
       (snapshot flag bits 3:0), bits 15:4 zero
   * - 8-11
     - code fraction
     - unsigned, 2^-32 chip (``CPG_SNAP_CODE_FRAC``)
   * - 12-15
     - carrier cycles
     - signed whole cycles (``CPG_SNAP_CYCLES``)
   * - 16-19
     - carrier fraction
     - unsigned, 2^-32 cycle (``CPG_SNAP_CARRIER_FRAC``)
   * - 20-23
     - Doppler
     - signed, ``F >>> 32``, 2^-32 cycle per tracking sample
       (``CPG_SNAP_FREQ``)
   * - 24-27
     - code rate
     - unsigned, ``G >> 8``, 2^-32 chip per tracking sample
       (``CPG_SNAP_CODE_RATE``)
   * - 28-29
     - C/N0
     - ``CPG_LSTAT_CN0`` of the channel's latest ``lstat`` word
   * - 30
     - channel
     - channel number
   * - 31
     - lock
     - bits 23:16 of the channel's latest ``lstat`` word (phase lock, frequency
       lock, code lock, bit sync, lost, wipe mismatch, assistance underrun,
       Costas, from bit 0 up)

The code and carrier phases are the snapshot's, which the NCO rules define
(including the L1 correction to band sample ``N_e``). The unit copies them
without change.

The latest ``lstat`` word of a channel is the last one received up to and
including the cycle in which the channel's snapshot is handed over. Before the
first word after reset or a time break, C/N0 and lock are zero.

A channel that sent no snapshot for the epoch has an entry of zeros apart from
its channel number, so VALID is 0. VALID is the snapshot's own VALID flag, so a
snapshot that the lane sends with VALID clear gives an entry with VALID clear
and its fields filled in.

Building a record
~~~~~~~~~~~~~~~~~

An ``epoch_valid`` pulse opens a record for ``epoch_data``. The epoch's block
is ``N_e >> 11`` for the L1 lanes and ``N_e >> 10`` for the L5 lanes, the block
that holds tracking sample ``N_e >> 1`` or ``N_e``.

A snapshot joins the open record whose epoch number equals its
``CPG_SNAP_EPOCH``, in the entry of its ``CPG_SNAP_CHANNEL``. A second snapshot
for the same channel and epoch overwrites the first. A snapshot that matches
no open record, or names a channel beyond the build's, is discarded and counted
in ``DISCARDED``. The unit takes one snapshot per cycle, in round-robin order
of the lanes, so a lane waits at most three cycles on ``snap_ready``.

Lane ``l`` has passed block ``k`` once it has sent ``lane_done_valid`` with a
``lane_done_block`` ``d`` such that ``(d - k) mod 2^32 < 2^31``. A record is
complete when every lane of the build (lanes 0 and 1, and 2 and 3 in the L1/L5
build) has passed its band's block of the epoch and the time base has sent the
epoch's mitigation flags for every band of the build. It is then written.

The mitigation flags come on one report per band after ``epoch_valid``, as the
time base document describes. A report joins the open record whose epoch
number it carries and that has no report of that band yet, and its flags go
into the header. Two open records can match only when the time base's trackers
were started again inside the block of an epoch that still waits for its
flags. The newer record then takes the report, because the newer epoch's
report comes first in that case. A report that matches no open record is
ignored, for example the one of an epoch dropped because both buffers were in
use.

The lanes must keep two rules for this to work:

* a lane hands over each of its snapshots of block ``k`` (``snap_valid`` and
  ``snap_ready`` in one cycle) no later than the cycle of its
  ``lane_done_valid`` for block ``k``;
* a lane sends ``lane_done_valid`` for every block it finishes, whether or not
  it had channels to run in it.

The time base must send ``epoch_valid`` for an epoch before any lane hands over
a snapshot of it. This holds because a lane only takes a block after its last
sample has arrived.

Writing a record
~~~~~~~~~~~~~~~~

The unit holds two record buffers. A complete record requests the write port
with ``CPG_RING_MEAS`` and the record's beat count. When ``wr_req_accept`` is 1
it streams the beats, and when ``wr_done_valid`` arrives without error the
record counts as written (``RECORDS``, ``LAST_EPOCH``) and the MEAS_RECORD
interrupt is raised.

A record is dropped, counted in ``DROPPED`` and raises MEAS_DROP in these
cases:

* its epoch arrives while both buffers are in use (no record is opened);
* its write request is refused (``wr_req_accept`` = 0);
* its write ends with ``wr_done_error`` = 1;
* it is still open when a time break arrives.

So every epoch that arrives while the unit is enabled ends as exactly one
written or one dropped record. A buffer is in use from the cycle after its
epoch's ``epoch_valid`` up to and including the cycle after its
``wr_done_valid`` (or after the handshake that refused it). An open buffer
dropped by a time break is free in the next cycle.

Clearing ``CTRL.ENABLE`` stops new records from opening. Records already open
are completed and written. Snapshots that arrive while no record is open are
discarded and counted.

A time break (``time_break`` high) drops every open record and forgets which
blocks the lanes have passed. A complete record waiting for or in its write
goes on.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - snapshots from several lanes in one cycle
     - one is taken per cycle, round-robin, the others wait on ``snap_ready``
   * - an ``lstat`` word and a snapshot of the same channel in one cycle
     - the entry carries the new word
   * - an epoch and a write refusal or error in one cycle
     - both are counted, and the epoch finds the buffer of the failed record
       still in use
   * - an epoch and a time break in one cycle
     - the epoch is ignored (not counted)
   * - a mitigation report and a time break in one cycle
     - the report is lost with the open record that the break drops

Registers
~~~~~~~~~

The registers sit at ``0x0500``. Every other offset in the region answers
SLVERR, as does a write to a read-only register. Counters are 32 bits, wrap,
and are cleared only by ``rst_n``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x00``
     - ``CTRL``
     - RW
     - bit 0 ENABLE (reset 0)
   * - ``0x04``
     - ``STATUS``
     - R
     - bits 1:0 state of buffer 0, bits 3:2 state of buffer 1 (0 free, 1 open,
       2 complete, 3 writing), bit 4 the write port is busy
   * - ``0x08``
     - ``RECORDS``
     - R
     - records written
   * - ``0x0C``
     - ``DROPPED``
     - R
     - records dropped
   * - ``0x10``
     - ``DISCARDED``
     - R
     - snapshots discarded
   * - ``0x14``
     - ``LAST_EPOCH``
     - R
     - epoch number of the last record written, 0 before the first
   * - ``0x18``
     - ``RECORD_BEATS``
     - R
     - beats per record (50 or 74)

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``epoch_valid``, ``epoch_data``
     - in
     - one pulse per epoch from the time base
   * - ``l1_mit_valid``, ``l1_mit_number``, ``l1_mit_flags``
     - in
     - L1 mitigation flags of an epoch, with its number
   * - ``l5_mit_valid``, ``l5_mit_number``, ``l5_mit_flags``
     - in
     - the same for L5, ignored in the L1 build
   * - ``snap_valid``, ``snap_ready``, ``snap_data``
     - in/out
     - snapshots, one channel per port per lane
   * - ``lane_done_valid``, ``lane_done_block``
     - in
     - per lane, the block the lane has just finished for all its channels
   * - ``lstat_*``
     - in
     - loop status words, source of C/N0 and lock
   * - ``chan_running``
     - in
     - not used: validity comes from the snapshots alone, so a record does not
       depend on when a lane took a channel's start
   * - ``wr_*``
     - in/out
     - DMA write client, one record outstanding

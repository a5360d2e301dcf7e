Channel control
---------------

cpg_chan owns the tracking channels' state machines and the command mailbox.
Software starts a channel by writing the channel's initial NCO state into its
staging registers, then a START command naming a block. The unit checks the
block, writes one mailbox entry that the correlator lane reads when it loads
the channel, tells the loop to start, and from then on moves the channel
between pull-in, PLL lock and tracking on the lock indications the loop
reports. A STOP command, a loss of lock reported by the loop or a time break
ends the run.

Channels ``0`` to ``23`` are L1 and count blocks of the L1 tracking stream.
Channels ``24`` to ``35`` (L1/L5 build only) are L5 and count blocks of the L5
stream. A channel's current block ``c`` is the latest tracking index of its
band's stream shifted right by 10. It is readable in ``BLOCK_L1`` and
``BLOCK_L5``.

Commands
~~~~~~~~

A command is a write to the channel's ``CMD`` register. The write is answered
only after the command has been carried out, so a read of ``RESULT`` or
``STATUS`` that follows it sees the outcome.

.. list-table::
   :header-rows: 1

   * - ``CMD[1:0]``
     - Command
     - Outcome
   * - 1
     - START
     - accepted if the mode is valid and the block is at least two ahead,
       otherwise refused
   * - 2
     - STOP
     - always accepted
   * - 3
     - HANDOVER
     - refused with code UNSUPPORTED (the handover engine is not built yet)
   * - 0
     - none
     - refused with code BAD_COMMAND

The block of a command is the ``BLOCK`` register, or ``c + 2`` when
``CMD[4]`` (NEXT) is set. A START at block ``b`` is accepted only when
``(b - c - 2) mod 2^32 < 2^31``, that is when ``b`` is at least two blocks
ahead of the band's current block at the time of the check. A START whose
``MODE`` register is 0 is refused with BAD_MODE, and this is checked before the
block. A STOP whose block fails the same test is not refused. It is carried
out at ``c + 2`` instead. The block actually used by the last accepted command
is readable in ``LAST_BLOCK``.

An accepted START does the following in one cycle:

* increments the channel's run number and mailbox sequence number (both 8 bits,
  wrapping, kept across time breaks and reset only by ``rst_n``);
* writes the mailbox entry (kind START, the block, the staged NCO state);
* sends ``loop_cmd`` START with the new run number and the initial mode;
* raises ``chan_enable`` for the channel;
* sets the channel's state from the mode (table below), with reason COMMAND.

A command that changes the channel's state raises CHAN_STATE.

An accepted STOP increments the sequence number, writes a STOP entry (the run
number unchanged, the state field zero), sends ``loop_cmd`` STOP, lowers
``chan_enable`` and puts the channel in IDLE with reason COMMAND. A STOP to an
idle channel is carried out in the same way.

A START on a channel that is already running is a restart. The new entry
replaces the old state at its block, and the loop tells the runs apart by the
run number.

A refused command changes nothing but ``RESULT`` and the ``REFUSED`` counter,
and raises the CHAN_CMD interrupt.

.. list-table::
   :header-rows: 1

   * - Refusal code
     - Name
     - Cause
   * - 1
     - START_LATE
     - START block less than two blocks ahead
   * - 2
     - UNSUPPORTED
     - HANDOVER command
   * - 3
     - BAD_MODE
     - START with ``MODE`` = 0
   * - 4
     - BAD_COMMAND
     - ``CMD[1:0]`` = 0
   * - 5
     - TIME_BREAK
     - a time break arrived while the command was being carried out

Example START
~~~~~~~~~~~~~

To start L1 channel 3 from a truth state at block 5000 while ``BLOCK_L1`` reads
4998 or less, software writes the staging words of channel 3 (base
``0x4180``), then the block, mode and command:

.. code-block:: text

   0x4190 P[31:0]          0x41B4 R_o[31:0]
   0x4194 P[63:32]         0x41B8 R_o[63:32]
   0x4198 P[95:64]         0x41BC J
   0x419C F_p[31:0]        0x41C0 G_seg
   0x41A0 F_p[63:32]       0x41C4 G_dll
   0x41A4 F_o[31:0]        0x41C8 code period count
   0x41A8 F_o[63:32]       0x41CC chip
   0x41AC R_p[31:0]        0x41D0 code fraction[31:0]
   0x41B0 R_p[63:32]       0x41D4 code fraction[39:32]
                           0x41D8 secondary index
                           0x41DC PN seed
   0x4184 BLOCK = 5000
   0x4188 MODE  = 3        (PLL, truth-state start)
   0x4180 CMD   = 1        (START)

It then reads ``RESULT`` (``0x41E0``). The value ``0x5`` means START accepted.
``0x19`` means START refused with START_LATE, and software retries with a
later block or with ``CMD = 0x11`` (START at the next possible block).

Mailbox
~~~~~~~

Each channel has one mailbox entry of ``CPG_CMD_W`` (640) bits, written only by
cpg_chan and read by the lanes through the ``mbox`` lookup port. An entry is
written in one cycle, so a lookup returns either the whole old entry or the
whole new one.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 7:0
     - SEQ
     - sequence number, incremented by every entry written for the channel
   * - 15:8
     - RUN
     - run number of the channel's latest START
   * - 17:16
     - KIND
     - 0 none, 1 START, 2 STOP
   * - 49:18
     - BLOCK
     - block at whose first sample the command takes effect
   * - 639:50
     - STATE
     - ``CPG_NCO_STATE_W`` bits in the ``CPG_NCO_*`` layout (START), zero
       (STOP)

The STATE field is built from the staging words as follows (bit ranges within
the state word, spare bits 589:568 zero).

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - State bits
   * - ``0x10``, ``0x14``, ``0x18``
     - ``P0``, ``P1``, ``P2``
     - 95:0 (``P``, low word first)
   * - ``0x1C``, ``0x20``
     - ``FREQ_P0``, ``FREQ_P1``
     - 159:96 (``F_p``)
   * - ``0x24``, ``0x28``
     - ``FREQ_O0``, ``FREQ_O1``
     - 223:160 (``F_o``)
   * - ``0x2C``, ``0x30``
     - ``RATE_P0``, ``RATE_P1``
     - 287:224 (``R_p``)
   * - ``0x34``, ``0x38``
     - ``RATE_O0``, ``RATE_O1``
     - 351:288 (``R_o``)
   * - ``0x3C``
     - ``JERK``
     - 383:352 (``J``)
   * - ``0x40``
     - ``CODE_SEG``
     - 415:384 (``G_seg``)
   * - ``0x44``
     - ``CODE_DLL``
     - 447:416 (``G_dll``)
   * - ``0x48``
     - ``CODE_PERIOD``
     - 533:502
   * - ``0x4C``
     - ``CODE_CHIP``, bits 13:0
     - 501:488
   * - ``0x50``, ``0x54``
     - ``CODE_FRAC0``, ``CODE_FRAC1`` bits 7:0
     - 487:448
   * - ``0x58``
     - ``SEC_INDEX``, bits 10:0
     - 544:534
   * - ``0x5C``
     - ``PN_SEED``, bits 22:0
     - 567:545

A lane must look up the mailbox of each of its channels at every context load,
including the loads it makes to see whether an idle channel starts. It acts on
an entry only when SEQ differs from the last sequence number it acted on for
the channel. A START entry replaces the channel's whole state at the first
sample of BLOCK, as the NCO rules describe. A STOP entry ends the channel before
the first sample of BLOCK. Because an accepted START names a block at least two
ahead of the band, and the entry is written within a few cycles of the check,
no lane can have loaded that block when the entry appears. A command written
while the channel's block is in a lane therefore takes effect at its own block
and never in the middle of one.

While ``rst_n`` is low ``mbox_req_ready`` is held low. The first lookup can be
granted in the first cycle after the release. After ``rst_n`` and after a time
break, every lookup returns an all-zero entry
(kind none) until the channel's next command is written. This keeps a START
pending before a time break from firing when the restarted count reaches its
block again.

Channel states
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Loop mode
     - Entered by
   * - 0
     - IDLE
     - off
     - reset, STOP, time break
   * - 2
     - PULL_IN
     - FLL (1)
     - START with ``MODE`` = 1
   * - 3
     - PLL_LOCK
     - FLL_PLL (2)
     - START with ``MODE`` = 2, frequency lock in PULL_IN, phase unlock in
       TRACKING
   * - 4
     - TRACKING
     - PLL (3)
     - START with ``MODE`` = 3, phase lock in PLL_LOCK
   * - 5
     - LOST
     - off
     - the loop's LOST indication in PULL_IN, PLL_LOCK or TRACKING

Codes 1 (HANDOVER) and 6 (ARMED) are reserved for the handover engine and are
never entered yet.

The loop sends one ``lstat`` word per channel and integration. Each word of a
channel in PULL_IN, PLL_LOCK or TRACKING is judged as follows, in this order:

1. ``CPG_LSTAT_LOST`` set: the channel goes to LOST at once (reason LOST).
2. Otherwise, if the word meets the state's condition in the table below, the
   channel's count goes up by one, and when the count reaches the state's
   threshold the channel moves to the next state and the count restarts at 0.
3. Otherwise the count restarts at 0.

.. list-table::
   :header-rows: 1

   * - State
     - Condition
     - Threshold (``LOCK_CONFIG``)
     - Next state, reason
   * - PULL_IN
     - ``CPG_LSTAT_FREQ_LOCK`` = 1
     - ``FLL_COUNT``, default 4
     - PLL_LOCK, LOCK
   * - PLL_LOCK
     - ``CPG_LSTAT_PHASE_LOCK`` = 1
     - ``PLL_COUNT``, default 4
     - TRACKING, LOCK
   * - TRACKING
     - ``CPG_LSTAT_PHASE_LOCK`` = 0
     - ``UNLOCK_COUNT``, default 8
     - PLL_LOCK, UNLOCK

A threshold of 0 acts as 1. Each of these changes sends ``loop_cmd`` kind 3
(MODE) with the new state's mode and raises CHAN_STATE. The count also restarts
at 0 on every command and time break. Words for IDLE and LOST channels, and
words for channels beyond the build's, are ignored.

On LOST the unit sends ``loop_cmd`` STOP, lowers ``chan_enable`` and raises
CHAN_STATE in the same cycle. It then writes a STOP mailbox entry at block
``c + 2`` as soon as its command engine is free (within a few cycles, after a
command in progress). A START or STOP to the channel before that write replaces it.
The channel stays in LOST until software sends STOP (to IDLE) or START.

A time break (``time_break`` high in any cycle) puts every channel in IDLE with
reason TIME_BREAK, lowers every ``chan_enable``, clears the counts, makes every
mailbox lookup return the zero entry as above and raises CHAN_STATE if any
channel was not idle. A command still being carried out when the break arrives
is refused with code TIME_BREAK.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a command to a channel and an ``lstat`` word of that channel
     - the ``lstat`` word is judged first against the old state, then the
       command is carried out, because the command waits for a cycle without
       an ``lstat`` word
   * - a time break and a command
     - the command is refused with TIME_BREAK
   * - a time break and an ``lstat`` word
     - the word is ignored
   * - a mailbox write and lane lookups in one cycle
     - the write goes first, the lookups are served in the following cycles in
       round-robin order of the lanes
   * - a lane lookup of a channel while its entry is rewritten
     - the lookup returns the whole old or the whole new entry

Registers
~~~~~~~~~

Per-channel registers sit at ``0x4000 + 128 * ch`` for the build's channels.
Every other offset in the 128 bytes, and every channel beyond the build's,
answers SLVERR. A write to a read-only register answers SLVERR and changes
nothing. The staging registers and ``BLOCK`` and ``MODE`` are not reset, so
software writes all of them before a START. Unused high bits of the narrow
staging registers read as 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x00``
     - ``CMD``
     - W (reads 0)
     - bits 1:0 command, bit 4 NEXT
   * - ``0x04``
     - ``BLOCK``
     - RW
     - block of the next command
   * - ``0x08``
     - ``MODE``
     - RW
     - bits 1:0 initial loop mode of a START (``CPG_MODE_*``)
   * - ``0x0C``
     - ``STATUS``
     - R
     - bits 2:0 state, bits 6:4 reason of the last change, bits 15:8 run,
       bits 23:16 mailbox sequence, bit 24 ``chan_enable``, bit 25
       ``chan_running``
   * - ``0x10``-``0x5C``
     - staging words
     - RW
     - initial NCO state, see the mailbox table
   * - ``0x60``
     - ``RESULT``
     - R
     - bits 1:0 last command, bits 3:2 outcome (0 none, 1 accepted,
       2 refused), bits 7:4 refusal code
   * - ``0x64``
     - ``LAST_BLOCK``
     - R
     - block used by the last accepted command, 0 before the first

State change reasons in ``STATUS``: 0 none (after reset), 1 COMMAND, 2 LOCK,
3 UNLOCK, 4 LOST, 5 TIME_BREAK.

Global registers sit at ``0x0C00``. Every other offset up to ``0x0FFF``
answers SLVERR. Bits for channels the build does not have read as 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x00``-``0x10``
     - ``STATE0``-``STATE4``
     - R
     - state codes, 4 bits per channel, channel ``8w + i`` in bits
       ``4i + 3:4i`` of ``STATEw``
   * - ``0x20``, ``0x24``
     - ``ACTIVE_LO``, ``ACTIVE_HI``
     - R
     - one bit per channel not in IDLE (channels 0-31, then 32-35)
   * - ``0x28``, ``0x2C``
     - ``ENABLE_LO``, ``ENABLE_HI``
     - R
     - ``chan_enable``
   * - ``0x30``, ``0x34``
     - ``RUNNING_LO``, ``RUNNING_HI``
     - R
     - ``chan_running`` as the lanes report it
   * - ``0x40``
     - ``BLOCK_L1``
     - R
     - current block of the L1 stream
   * - ``0x44``
     - ``BLOCK_L5``
     - R
     - current block of the L5 stream (0 in the L1 build)
   * - ``0x50``
     - ``ACCEPTED``
     - R
     - commands accepted
   * - ``0x54``
     - ``REFUSED``
     - R
     - commands refused
   * - ``0x58``
     - ``LOSSES``
     - R
     - transitions to LOST
   * - ``0x5C``
     - ``BREAKS``
     - R
     - time breaks seen (cycles with ``time_break`` high)
   * - ``0x60``
     - ``LOCK_CONFIG``
     - RW
     - bits 7:0 ``FLL_COUNT`` (reset 4), bits 15:8 ``PLL_COUNT`` (reset 4),
       bits 23:16 ``UNLOCK_COUNT`` (reset 8)

Counters are 32 bits, wrap, and are cleared only by ``rst_n``.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``mbox_req_*``, ``mbox_rsp_*``
     - in/out
     - mailbox lookup by the lanes, one response per request, one cycle after
       the request is accepted when no write is pending
   * - ``loop_cmd_*``
     - out
     - one-cycle pulse to cpg_loop: kind 1 START (run, initial mode), kind 2
       STOP (run, mode 0), kind 3 MODE (run, new mode, loop state kept)
   * - ``lstat_*``
     - in
     - loop status words, at most one per cycle
   * - ``chan_enable``
     - out
     - to cpg_pred, high from an accepted START to STOP, LOST or time break
   * - ``chan_running``
     - in
     - the lanes' own view, reported in ``STATUS`` and ``RUNNING_*`` only
   * - ``ho_*``, ``tcfg_*``, ``rd_*``
     - out
     - requests held low until the handover engine is built

The handover engine will enter through the HANDOVER command. It will take the
result and peak from staging registers, look up the seed on ``ho_*`` and the
target's configuration on ``tcfg_*``, fetch the channel's segments on the DMA
read port, and finish with the same commit as a START, in state ARMED.

Channel control
---------------

cpg_chan owns the tracking channels' state machines and the command mailbox.
Software starts a channel by writing the channel's initial NCO state into its
staging registers, then a START command naming a block. The unit checks the
block, writes one mailbox entry that the correlator lane reads when it loads
the channel, tells the loop to start, and from then on moves the channel
between pull-in, PLL lock and tracking on the lock indications the loop
reports. A STOP command, a loss of lock reported by the loop or a time break
ends the run. A HANDOVER command starts a channel from a search peak instead of
a staged state, through the handover engine (see Handover). An AIDING command
hands a running channel's code or carrier loop to software from a given block
(see Vector-tracking aiding).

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

   * - ``CMD[2:0]``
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
     - passed to the handover engine if the channel is idle and the engine
       free, otherwise refused (see Handover command)
   * - 4
     - AIDING
     - accepted if the channel runs and the block is at least two ahead,
       otherwise refused (see AIDING command)
   * - 0, 5 to 7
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

* gives the channel a new run number and mailbox sequence number, as the
  Mailbox section describes;
* writes the mailbox entry (kind START, the block, the staged NCO state);
* sends ``loop_cmd`` START with the new run number, the initial mode and the
  channel's staged aiding word on ``loop_cmd_aiding``;
* raises ``chan_enable`` for the channel;
* sets the channel's state from the mode (table below), with reason COMMAND.

A command that changes the channel's state raises CHAN_STATE.

An accepted STOP gives the channel a new sequence number, writes a STOP entry
(the run number unchanged, the state field zero), sends ``loop_cmd`` STOP,
lowers ``chan_enable`` and puts the channel in IDLE with reason COMMAND. A STOP to an
idle channel is carried out in the same way.

A START on a channel that is already running is a restart. The new entry
replaces the old state at its block, and the loop tells the runs apart by the
run number.

While a channel is in HANDOVER, every command to it (kinds 1 to 4) is refused
with BUSY. A time break is the only way to end a handover early.

A refused command changes nothing but ``RESULT`` and the ``REFUSED`` counter,
and raises the CHAN_CMD interrupt.

.. list-table::
   :header-rows: 1

   * - Refusal code
     - Name
     - Cause
   * - 1
     - START_LATE
     - START or AIDING block less than two blocks ahead
   * - 2
     - BUSY
     - a HANDOVER while the handover engine serves another, any command to a
       channel in HANDOVER, or an AIDING with FLUSH while an earlier flush is
       still outstanding
   * - 3
     - BAD_MODE
     - START with ``MODE`` = 0
   * - 4
     - BAD_COMMAND
     - ``CMD[2:0]`` = 0 or 5 to 7
   * - 5
     - TIME_BREAK
     - a time break arrived while the command was being carried out
   * - 6 to 10
     - engine codes
     - a handover refused by the engine (see Handover command)
   * - 11
     - ACTIVE
     - a HANDOVER to a channel not in IDLE, or still running in its lane
   * - 12
     - NOT_RUNNING
     - an AIDING to a channel not in PULL_IN, PLL_LOCK or TRACKING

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

Handover command
~~~~~~~~~~~~~~~~

A HANDOVER starts a channel from a peak of a search result. Software writes the
result number and peak index into the channel's ``HANDOVER`` register and then
``CMD = 3``. The channel's target configuration must describe the same signal
as the search slot's, and the channel's prediction ring must be loaded from the
search's start block on (the engine applies every segment after it). The
staging words, ``BLOCK``, ``MODE`` and NEXT are not used.

The command is checked in this order: a channel in HANDOVER is refused with
BUSY, a handover engine that is serving another handover (or still settling
after a time break) with BUSY, and a channel that is not in IDLE, or whose
``chan_running`` bit is still set, with ACTIVE. Software sends a STOP and waits
for ``chan_running`` to fall before it hands a peak to a channel that ran. The
engine serves one handover at a time, and a second one is refused rather than
queued.

An accepted HANDOVER does the following in one cycle, and the register write is
answered in it:

* puts the channel in HANDOVER (code 1) with reason COMMAND and raises
  CHAN_STATE;
* raises ``chan_enable``, so cpg_pred fetches the channel's prediction ring for
  the engine;
* sets ``RESULT`` to outcome 3 (in progress);
* sends the request to the engine.

No mailbox entry is written and the loop is not told, so the lane does not run
the channel and the loop ignores it. Status words of a channel in HANDOVER are
ignored.

When the engine answers with ``ok = 1``, the unit commits in one cycle, as for
a START:

* gives the channel a new run number and mailbox sequence number, as for a
  START;
* writes the mailbox entry (kind START, block ``ff_done_block``, state
  ``ff_done_state`` unchanged);
* sends ``loop_cmd`` START with the new run number, mode FLL and the value of
  the channel's ``AIDING`` register at this commit;
* puts the channel in PULL_IN with reason COMMAND and raises CHAN_STATE;
* sets ``RESULT`` to outcome accepted, with the engine's code (0, SEG_LATE or
  SEG_WAIT) in the code field, ``LAST_BLOCK`` to the armed block, and counts
  the command in ``ACCEPTED``.

The channel goes to PULL_IN at once, like a START with ``MODE`` = 1, and not
through ARMED. The engine's state is at least two blocks ahead of the band, so
the lane picks up the entry before it loads that block. ``chan_enable`` stays
high from the command on, so the segments the engine left in the queue are
there for the lane.

When the engine answers with ``ok = 0``, the channel returns to IDLE with
reason COMMAND, ``chan_enable`` falls, ``RESULT`` shows outcome refused with
the engine's code, the command is counted in ``REFUSED`` and CHAN_CMD is
raised. The run and sequence numbers and the mailbox are unchanged.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Outcome
     - Cause
   * - 0
     - NONE
     - accepted
     - normal handover
   * - 5
     - TIME_BREAK
     - refused
     - a time break during the handover
   * - 6
     - NOT_HELD
     - refused
     - the result is no longer in the result table, or the number is wrong
   * - 7
     - BAD_BAND
     - refused
     - the result's band or the channel target's band is not the channel's
   * - 9
     - SEG_LATE
     - accepted
     - the engine applied a segment after its switch
   * - 10
     - SEG_WAIT
     - accepted
     - the engine stopped waiting for an absent segment

A time break during a handover puts the channel in IDLE with reason TIME_BREAK
like every other channel. The engine abandons the handover, and when it has
settled ``RESULT`` shows outcome refused with code TIME_BREAK and the command is
counted in ``REFUSED``. A time break before the engine's answer is committed
has the same effect, so a handover never commits after a break.

Example handover
~~~~~~~~~~~~~~~~

Acquisition reported result number ``0x2A61`` with its best peak in index 0,
and software hands that peak to L1 channel 5, which is idle:

.. code-block:: text

   0x42E8 HANDOVER = 0x0000_2A61   (peak 0, result 0x2A61)
   0x4280 CMD      = 3             (HANDOVER)

``RESULT`` (``0x42E0``) then reads ``0xF`` and ``STATUS`` shows state 1 while
the engine runs, about 0.3 ms for a peak found 4 s earlier. Software polls
``STATUS`` or waits for CHAN_STATE. ``RESULT = 0x7`` with state 2 means the
channel was armed at ``LAST_BLOCK`` and is pulling in. ``RESULT = 0x6B`` with
state 0 means the result had already left the result table, and software
searches again.

AIDING command
~~~~~~~~~~~~~~

An AIDING changes the aiding word of a running channel from a given block on
(Vector-tracking aiding, "Aiding word"). Software writes the new word into the
channel's ``AIDING`` register, the block into ``BLOCK`` and then ``CMD = 4``, or
``CMD = 0x14`` for the next possible block ``c + 2``. ``CMD[5]`` (FLUSH) also
clears the way in cpg_pred for software's first steering segment. The run, the
mailbox entry, the sequence number and the channel's state stay as they are,
and CHAN_STATE is not raised.

The command is checked in this order:

.. list-table::
   :header-rows: 1

   * - Check
     - Refusal
   * - channel in HANDOVER
     - BUSY (2)
   * - channel not in PULL_IN, PLL_LOCK or TRACKING
     - NOT_RUNNING (12)
   * - block less than two blocks ahead, by the rule of START (not with NEXT)
     - START_LATE (1)
   * - FLUSH while an earlier flush is still outstanding
     - BUSY (2)

A status word reporting a loss can be judged between the check and the commit,
because the commit waits for a cycle without a status word. We therefore look
at the channel's state again in the commit cycle, and an AIDING whose channel
has left the running states by then is refused with NOT_RUNNING. The loop
never gets an aiding change for a channel that is not running.

An accepted AIDING does the following:

* sends a one-cycle pulse on ``loop_aid_valid`` with the channel, the value of
  its ``AIDING`` register and the block, in the cycle in which the register
  write is answered (without FLUSH);
* with FLUSH, sends a one-cycle pulse on ``flush_valid`` in the same cycle,
  with the channel number as ``flush_target`` and the block;
* sets ``RESULT`` to ``0x104``, ``LAST_BLOCK`` to the block, and counts the
  command in ``ACCEPTED``.

A refused AIDING sets ``RESULT`` with bit 8 set (NOT_RUNNING reads ``0x1C8``),
counts in ``REFUSED`` and raises CHAN_CMD. The loop sees the change only
through ``loop_aid_*``, never through ``loop_cmd``, and the two never pulse in
the same cycle.

With FLUSH the register write is answered in the cycle after ``flush_done``,
so the ring move has been taken before software can write the ring's
``TAIL``. A time break while the unit waits makes cpg_pred answer at once.
The command stays accepted (``RESULT`` ``0x104``) although the break puts the
channel in IDLE. If ``flush_done`` has not come 56 cycles after the request,
the write is answered anyway, to keep the register port within its 64 cycles.
The flush then stays outstanding until its ``flush_done``, and a further AIDING
with FLUSH is refused with BUSY until then.

cpg_pred answers a flush at most 35 cycles after ``flush_valid``, because the
bus takes the ring move within a fixed number of cycles whatever the reader
does (Prediction segments, "Flush for an AIDING command"). A command that
reaches its commit without waiting sends ``flush_valid`` 7 cycles after the
request, so ``flush_done`` comes at most 42 cycles after the request and the
write is answered from it. The 56-cycle answer is kept as a fallback. It can
only come first when the commit itself was held back by more than 15 cycles
(by loss reports or status words ahead of it), and only then can the move
follow the answer, so that a ``TAIL`` written at once loses its entries to the
move.

Example: L1 channel 7 tracks in scalar mode, ``BLOCK_L1`` reads 8990, and
software wants the carrier external with records from block 9000 on, with the
four orbital segments of its queue removed:

.. code-block:: text

   0x43EC AIDING = 0xC          (RECORD, CARRIER 2)
   0x4384 BLOCK  = 9000
   0x4380 CMD    = 0x24         (AIDING with FLUSH)

``RESULT`` (``0x43E0``) then reads ``0x104``. ``0x118`` would mean START_LATE,
and ``0x1C8`` that the channel was not running.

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
     - sequence number, new with every entry written for the channel
   * - 15:8
     - RUN
     - run number of the channel's latest START, never 0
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

The channel's sequence number goes up by one with every entry written, or by
two where one would give the sequence number that the channel's lane last acted
on (``chan_cmd_seq``). Its run number goes up by one with every START, including
the START that commits a HANDOVER, and passes over 0 and the run of the lane's
last applied START (``chan_run``), so it can go up by two or three. Both numbers
are 8 bits wide, wrap, are kept across time breaks and are reset only by
``rst_n``. For example, after ``rst_n`` the lane's sequence number is 0, so when
255 STARTs are written with no lookup between them the 256th entry gets SEQ 1
rather than 0, and a START that would wrap the run to 0 gets run 1, or 2 when
the lane's last applied START had run 1.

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
the channel. Because no entry is written with that number, the latest entry is
acted on however many entries were written since the lane's last lookup. A run
is never 0, so the correction table's zero entry never matches a run, and a new
run never equals the run whose dumps may still reach the loop. A START entry
replaces the channel's whole state at the first sample of BLOCK, as the NCO
rules describe. A STOP entry ends the channel before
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
     - reset, STOP, time break, a handover refused by the engine
   * - 1
     - HANDOVER
     - off
     - accepted HANDOVER, until the engine answers
   * - 2
     - PULL_IN
     - FLL (1)
     - START with ``MODE`` = 1, handover answered with ``ok`` = 1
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
     - the loop's LOST indication without AIDED in PULL_IN, PLL_LOCK or
       TRACKING

Code 6 (ARMED) is reserved and never entered.

The loop sends one ``lstat`` word per channel and integration. Each word of a
channel in PULL_IN, PLL_LOCK or TRACKING is judged as follows, in this order:

1. ``CPG_LSTAT_LOST`` set and ``CPG_LSTAT_AIDED`` clear: the channel goes to
   LOST at once (reason LOST).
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

A word with both ``CPG_LSTAT_LOST`` and ``CPG_LSTAT_AIDED`` set comes from an
integration that software steers, and it is judged by its lock flags in step
2 like any other word. Software decides on such a channel from its records.

A threshold of 0 acts as 1. Each of these changes sends ``loop_cmd`` kind 3
(MODE) with the new state's mode and raises CHAN_STATE. The count also restarts
at 0 on every command and time break. Words for IDLE and LOST channels, and
words for channels beyond the build's, are ignored.

On LOST the unit sends ``loop_cmd`` STOP, lowers ``chan_enable`` and raises
CHAN_STATE in the same cycle. It then writes a STOP mailbox entry with a new
sequence number at block ``c + 2`` as soon as its command engine is free
(within a few cycles, after a command in progress). A START or STOP to the channel before that write replaces it.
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
   * - a time break and an AIDING with FLUSH waiting for ``flush_done``
     - the AIDING stays accepted, and the write is answered after the
       ``flush_done`` that the break brings
   * - an AIDING and a status word that reports a loss
     - the word is judged first, and the AIDING is refused with NOT_RUNNING
   * - a time break and an ``lstat`` word
     - the word is ignored
   * - a time break and the handover engine's answer
     - the handover is refused with TIME_BREAK, nothing is committed
   * - the handover engine's answer and a register command
     - the answer is committed first, then the command is served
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
software writes all of them before a START, and ``HANDOVER`` before a
HANDOVER. ``AIDING`` is reset to 0. Unused high bits of the narrow staging
registers read as 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x00``
     - ``CMD``
     - W (reads 0)
     - bits 2:0 command, bit 4 NEXT, bit 5 FLUSH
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
     - bits 1:0 last command (``CMD[1:0]``), bits 3:2 outcome (0 none,
       1 accepted, 2 refused, 3 handover in progress), bits 7:4 code, bit 8
       the last command was AIDING
   * - ``0x64``
     - ``LAST_BLOCK``
     - R
     - block used by the last accepted command, 0 before the first
   * - ``0x68``
     - ``HANDOVER``
     - RW
     - bits 15:0 result number, bits 18:16 peak index of the next HANDOVER
   * - ``0x6C``
     - ``AIDING``
     - RW
     - bits 3:0 the staged aiding word (``CODE``, ``CARRIER``, ``RECORD``),
       reset 0. A write with ``CARRIER`` = 3 answers SLVERR and changes
       nothing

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
     - commands accepted (a HANDOVER when the engine's answer is committed)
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
     - one-cycle pulse to cpg_loop: kind 1 START (run, initial mode, aiding
       word on ``loop_cmd_aiding``), kind 2 STOP (run, mode 0), kind 3 MODE
       (run, new mode, loop state kept). ``loop_cmd_aiding`` is 0 with STOP
       and MODE
   * - ``loop_aid_valid``, ``loop_aid_channel``, ``loop_aid_word``,
       ``loop_aid_block``
     - out
     - an accepted AIDING to cpg_loop, one-cycle pulse, always taken
   * - ``flush_valid``, ``flush_target``, ``flush_block``
     - out
     - an accepted AIDING with FLUSH to cpg_pred, one-cycle pulse, always
       taken
   * - ``flush_done``
     - in
     - from cpg_pred, one-cycle pulse once the flush's ring move has been
       taken or the flush has been cut short by a time break
   * - ``lstat_*``
     - in
     - loop status words, at most one per cycle
   * - ``chan_enable``
     - out
     - to cpg_pred, high from an accepted START to STOP, LOST or time break
   * - ``chan_running``
     - in
     - the lanes' own view, reported in ``STATUS`` and ``RUNNING_*`` only
   * - ``chan_run``, ``chan_cmd_seq``
     - in
     - from cpg_corr, 8 bits per channel (channel n in bits 8n+7:8n): the run of
       the lane's last applied START and the sequence number of the last entry
       the lane acted on, registered here and used only to choose new numbers
   * - ``ho_*``, ``tcfg_*``
     - out/in
     - the handover engine's seed lookup in the result table and its target
       configuration lookup (client 6)
   * - ``seg_*``
     - out/in
     - the handover engine's segment lookups and pops (cpg_pred client 6)
   * - ``rd_*``
     - out
     - DMA read client, requests held low

Vector-tracking aiding
======================

In vector tracking the navigation filter in flight software closes the loops.
It reads the discriminators of every channel, estimates position, velocity and
clock from all of them at once, and steers each channel from that one estimate,
so that a weak channel is held by the strong ones. The block does not run the
filter. It gives software a discriminator record of every integration, exact to
the sample, and lets software take a channel's code loop, carrier loop or both
away from the loop filter at an exact block. Software steers such a channel with
prediction segments through the channel's prediction ring, as before, because a
segment is already an exactly timed polynomial of ``F``, ``R``, ``J`` and
``G_seg``.

Aiding word
-----------

Every channel has an aiding word of four bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - 0
     - ``CODE``
     - 0 the DLL steers the code, 1 external (software steers it)
   * - 2:1
     - ``CARRIER``
     - 0 scalar, 1 aided, 2 external, 3 not allowed
   * - 3
     - ``RECORD``
     - 1 writes a discriminator record for every integration

Software stages the word in the channel's ``AIDING`` register. START and
HANDOVER set the word in force from the staged word at once and clear any
pending word, because every dump still in the loop belongs to an earlier run. A
HANDOVER takes the staged word when the engine's answer is committed, so
software leaves ``AIDING`` alone while a channel is in HANDOVER.

A running channel changes its word with the AIDING command. It names a block by
the rules of START (``BLOCK``, or ``c + 2`` with NEXT) and must be at least two
blocks ahead. The loop keeps, per channel, the word in force and one pending
word with its block. An integration whose last dump lies in the pending block
or later, that is ``(k - b) mod 2^32 < 2^31`` for the dump's block ``k`` and the
pending block ``b``, uses the pending word, and the pending word then becomes
the word in force. A second AIDING before the first has taken effect replaces
the pending word and block. STOP, LOST and a time break set the word in force
to 0 and clear the pending word.

Example: L1 channel 7 tracks in scalar mode and software wants records from
block 9000 on, with the carrier external and the DLL still closed. With
``BLOCK_L1`` at 8990 it writes ``BLOCK = 9000``, ``AIDING = 0xC`` (RECORD, CARRIER
2) and ``CMD = 0x4``. Every integration whose last dump is in block 9000 or later
then runs without PLL and FLL terms and writes a record.

Gating
------

The terms of the loop filters (Tracking loops, "Loop filters") are gated by the
mode and the aiding word used by the integration together:

.. list-table::
   :header-rows: 1

   * - Term
     - On when
   * - PLL (``pk = phi``)
     - ``CARRIER`` = 1, or ``CARRIER`` = 0 and the mode has PLL terms
   * - FLL (``fk = fe``)
     - ``CARRIER`` = 0 and the mode has FLL terms
   * - DLL (``dk = D``)
     - the mode is not OFF and ``CODE`` = 0

A term that is off has its input set to 0. Everything else goes on as in scalar
tracking. The loop computes every discriminator, lock flag and C/N0 estimate
whatever the gating and writes a correction for every processed integration of
an active channel. A proportional term that is switched off is therefore taken
back in the next update by the usual ``tp_prev`` and ``td_prev`` rule, while what
the integral terms left in the offset part stays there: ``G_dll`` and ``R_o`` keep
their values and ``F_o`` keeps growing by ``R_o >>> 8`` every sample. Software
reads the whole offset part from the records.

While ``CODE`` or ``CARRIER`` of the word used is not 0:

* the loop status word has ``AIDED`` (bit 24) set;
* the channel control unit does not act on ``LOST``. The channel stays in its
  state and still moves between PULL_IN, PLL_LOCK and TRACKING on the lock
  flags;
* the wipe-mismatch detector counts as usual, and when ``mc > MM_THRESH`` it
  sets the sticky ``MISMATCH`` bit, increments ``MISMATCHES``, pulses
  WIPE_MISMATCH and clears ``wc`` and ``mc``, but the channel does not enter
  wipe fallback.

A channel held by the filter at a low C/N0 trips both detectors by chance, so
the block reports and software decides.

AIDING command
--------------

AIDING is ``CMD[2:0]`` = 4 in the channel control registers. ``CMD[4]`` is NEXT
and ``CMD[5]`` is FLUSH, which only AIDING uses. The command is checked in this
order:

.. list-table::
   :header-rows: 1

   * - Check
     - Refusal
   * - channel in HANDOVER
     - BUSY (2)
   * - channel not in PULL_IN, PLL_LOCK or TRACKING
     - NOT_RUNNING (12)
   * - block less than two blocks ahead
     - START_LATE (1)

An accepted AIDING passes the channel, the staged word and the block to the
loop in the cycle of acceptance, sets ``RESULT`` to accepted and ``LAST_BLOCK``
to the block, and counts the command in ``ACCEPTED``. The run, the mailbox and
the channel's state do not change, and CHAN_STATE is not raised. A refused
AIDING changes nothing but ``RESULT`` and ``REFUSED`` and raises CHAN_CMD, as
every refusal does. ``RESULT`` shows the last command in bits 1:0 as before and
sets bit 8 when that command was AIDING, so an accepted AIDING reads ``0x104``.

Flush
~~~~~

In scalar tracking the queue of a target may hold up to four orbital segments
that switch seconds ahead, and software's first steering segment would wait
behind them. An AIDING with FLUSH therefore also empties the way for new
segments. In the cycle after acceptance cpg_pred:

* removes from the target's queue every segment whose switch is in the
  command's block or later, ``((s >> 10) - b) mod 2^32 < 2^31`` for the switch
  tracking index ``s``. Queued segments that switch earlier stay and are
  applied as usual;
* drops the target's requests that the bus has already taken, their entries
  lost, as when the target is disabled;
* asks the bus at once to move the ``HEAD`` of the target's prediction ring to
  its ``TAIL``.

A request of the target that is still waiting for the bus is dropped if the bus
takes it before the move, and kept if the bus takes it after the move, because
it then reads only entries written after the move. A request taken before the
move delivers its entries (the unit drops them) and leaves ``HEAD`` where the
move put it. The bus takes the move within 33 cycles, and the command's register
write is answered in the cycle after, so the move sees the ``TAIL`` of the
moment of the command and every entry that software writes after the answer is
fetched. The segment in force goes on until software's next segment, which must
switch at or after the command's block.

Discriminator records
---------------------

For every processed integration whose aiding word has ``RECORD`` set, the loop
forms one record. Records pass through a FIFO of eight entries to the DMA
writer, which writes each into output ring 132 as one 128-byte entry (8 beats).
The record path never stalls the loop. A record that finds the FIFO full, or
that the ring refuses, is dropped and counted.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Content
   * - 0
     - 5:0
     - ``CHANNEL``
     - channel
   * - 0
     - 15:8
     - ``RUN``
     - run of the integration
   * - 0
     - 23:16
     - ``SEQ``
     - ``SEQ`` of the correction written by this integration
   * - 0
     - 27:24
     - ``AIDING``
     - aiding word used
   * - 0
     - 28, 29, 30
     - ``GATE_PLL``, ``GATE_FLL``, ``GATE_DLL``
     - the terms that were on
   * - 0
     - 31
     - ``FE_VALID``
     - ``fe`` was valid
   * - 1
     - 4:0
     - ``INT_LEN``
     - ``M``
   * - 1
     - 6:5
     - ``MODE``
     - loop mode used
   * - 1
     - 7
     - ``WIPED``
     - every dump of the integration was wiped
   * - 1
     - 31:16
     - ``LOST``
     - records of this channel lost since its last record, saturating at 65535
   * - 2
     - 31:0
     - ``LSTAT``
     - the loop status word of this integration
   * - 3
     - 31:0
     - ``BLOCK``
     - block ``k`` of the integration's last dump
   * - 4, 5
     - 63:0
     - ``COUNT``
     - receiver count of the last dump's code epoch (``2m`` on L1, ``m`` on L5
       for the epoch's tracking index ``m``)
   * - 6
     - 31:0
     - ``PERIOD``
     - ``pe``, period count of the last dump
   * - 7
     - 31:0
     - ``PHI``
     - ``phi`` before gating, sign-extended
   * - 8
     - 31:0
     - ``FE``
     - ``fe`` before gating, sign-extended
   * - 9
     - 31:0
     - ``DISC_CODE``
     - ``D`` before gating, sign-extended
   * - 10, 11
     - 63:0
     - ``PROMPT_I``
     - prompt I sum of the integration after the wipe, sign-extended
   * - 12, 13
     - 63:0
     - ``PROMPT_Q``
     - prompt Q sum, sign-extended
   * - 14, 15
     - 63:0
     - ``NOISE``
     - ``aN`` after this integration's update
   * - 16, 17
     - 63:0
     - ``DFREQ``
     - ``dF`` written
   * - 18, 19
     - 63:0
     - ``DRATE``
     - ``dR`` written, sign-extended
   * - 20
     - 31:0
     - ``DCODE``
     - ``dG`` written
   * - 21
     - 31:0
     - ``CODE_DLL``
     - ``G_dll`` at the last dump's code epoch
   * - 22, 23
     - 63:0
     - ``FREQ_O``
     - ``F_o`` at the last dump's code epoch
   * - 24, 25
     - 63:0
     - ``RATE_O``
     - ``R_o`` at the last dump's code epoch
   * - 26 to 31
     -
     -
     - 0

Word ``w`` sits at bytes ``4w`` to ``4w + 3`` of the entry, and a 64-bit field
has its low word first. The offset part is the lane's state of step 4 at the
epoch sample that closes the dump (NCO rules, "Order of events at one sample"),
the same state a measurement snapshot at that sample reports. A dump carries it
in ``CPG_DUMP_FREQ_O``, ``CPG_DUMP_RATE_O`` and ``CPG_DUMP_CODE_DLL``, so a
record gives the whole offset part and a lost record loses nothing.

Each channel keeps a 16-bit loss count, cleared by reset only. A record copies
the count into ``LOST`` when it is formed and clears it. A record dropped at a
full FIFO adds 1 to the count. A record that does not reach the ring (refused,
or written with an error response) adds 1 plus its own ``LOST``. All additions
saturate at 65535. The sum of ``LOST`` over the records in the ring plus the
count still held is then the number of that channel's records lost, up to the
saturation.

The loop writes ring 132 as write client 2 of the bus. Records leave the FIFO in
order, and each is offered to the bus as soon as the one before has been
answered (refused, or done). The writer serves its clients burst by burst, so a
record never waits behind a whole acquisition map. When a record's done comes
without an error the loop pulses RECORD (interrupt bit 19). With the ring free
a record reaches ``TAIL`` a few microseconds after its correction is written.

Prediction fetches
------------------

Software may give a segment to a channel in vector mode at any time. The rule it
can keep is stated against what it can read: a segment whose switch is at least
three blocks of its band after the band's ``BLOCK_L1`` or ``BLOCK_L5``, read just
before software writes the ring's ``TAIL``, is applied exactly at its switch
sample. This holds when every target is given a segment at the same moment and
every ring was empty. A lane may look a segment up about one turn (some 1,050
cycles) before its block is complete, so the fetch must end within about two
blocks less a turn, 16,900 cycles on L5 at the nominal clocks.

Two changes in cpg_pred keep this. A resting target wakes as soon as software
writes the ``TAIL`` of its prediction ring, without waiting for the retry tick.
The unit keeps up to four requests in flight, for different targets, so every
target is served well within the 16,900 cycles at the testbench memory's longest
latency. A segment that still arrives late is applied at the next block start
with SEG_LATE, as before.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Content
   * - ``0x406C + 128 ch``
     - ``AIDING``
     - RW
     - bits 3:0 the staged aiding word, reset 0. A write with ``CARRIER`` = 3
       answers SLVERR and changes nothing
   * - ``0x603C + 64 ch``
     - ``AIDING``
     - RO
     - bits 3:0 the word in force, bits 7:4 the pending word, bit 8 a word is
       pending
   * - ``0x0444``
     - ``RECORDS``
     - RO
     - records written to the ring (done without error)
   * - ``0x0448``
     - ``RECORDS_LOST``
     - RO
     - records dropped at the FIFO or not written to the ring

The loop's counters are 32 bits, wrap and are cleared by reset. Ring 132 has its
entry in the ring table at ``0x1000 + 32 * 132`` like every ring. Interrupt bit
19 is RECORD.

Ports between the units
-----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - From, to
     - Width
     - Use
   * - ``loop_cmd_aiding``
     - chan, loop
     - 4
     - the word in force of a START, valid with ``loop_cmd_valid``
   * - ``loop_aid_valid``, ``loop_aid_channel``, ``loop_aid_word``,
       ``loop_aid_block``
     - chan, loop
     - 1, 6, 4, 32
     - an accepted AIDING, one-cycle pulse, always taken
   * - ``flush_valid``, ``flush_target``, ``flush_block``
     - chan, pred
     - 1, 6, 32
     - an accepted AIDING with FLUSH, one-cycle pulse, always taken
   * - ``flush_done``
     - pred, chan
     - 1
     - one-cycle pulse once the ring move of the flush has been taken, or the
       flush has been cut short by ``time_break``
   * - ``skip_req_valid``, ``skip_req_ready``, ``skip_req_ring``
     - pred, bus
     - 1, 1, 8
     - move ``HEAD`` to ``TAIL``, held until ready, applied in the ready cycle.
       Never ready in the cycle of an ``rd_req_ready`` of the prediction read
       client, and ready within 33 cycles
   * - ``tail_wake_valid``, ``tail_wake_target``
     - bus, pred
     - 1, 6
     - one-cycle pulse after a register write of ``TAIL`` of prediction ring
       ``target`` was applied
   * - ``wr_*`` client 2
     - loop, bus
     -
     - record writes to ring 132
   * - ``dump_data``
     - corr, loop
     - 752
     - the dump with the offset part in bits 751:592

The bus applies a ring move to an input ring of the build whatever its
``ENABLE`` and ``STOPPED`` bits, and ignores it for any other id. When the ring
is ``BUSY``, the end of the transfer in flight leaves ``HEAD`` where the move
put it. The bus reader accepts up to four requests in flight from one client.
Their dones come back in request order, and no beat of a request comes before
the done of an earlier request of the same client that read nothing.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - an AIDING and an integration of the same channel in the loop
     - the integration's last dump is at least one block before the AIDING's
       block, so it uses the old word
   * - AIDING for block ``b`` and a START or HANDOVER before ``b``
     - the START clears the pending word, and the AIDING never takes effect
   * - two AIDING commands before the first takes effect
     - the second replaces the first
   * - a flush and a lookup or pop of the same target in one cycle
     - the flush goes first
   * - a flush and a request of the target waiting for ``rd_req_ready``
     - the move does not wait for the request. A request taken before
       ``skip_req_ready`` is dropped, and one taken after it is kept and reads
       from the moved ``HEAD``
   * - a flush and a software write of ``TAIL``
     - cannot meet, because the write of ``CMD`` is answered only after the
       move has been taken
   * - a record and a full FIFO or a full ring
     - the record is dropped and counted, the loop goes on
   * - a time break while a flush is carried out
     - every queue is emptied, ``flush_done`` comes at once, and the command
       stays accepted

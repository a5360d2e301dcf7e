Correlator
==========

The correlator keeps the last four blocks of each band's tracking stream in a
sample ring and runs every tracking channel on it, one block at a time. Each
lane owns a fixed set of channels and takes them in turn whenever a block is
complete: it loads the channel's context, runs the 1024 samples of the block at
one sample per cycle, and stores the context back. Dumps go to the loop and
measurement snapshots to the measurement unit. Everything a lane computes per
sample follows the NCO rules bit for bit. This page adds what is seen at the
unit's ports and registers.

.. list-table::
   :header-rows: 1

   * - Lane
     - Band
     - Channels
   * - 0
     - L1
     - 0 to 11
   * - 1
     - L1
     - 12 to 23
   * - 2 (L1/L5 build)
     - L5
     - 24 to 29
   * - 3 (L1/L5 build)
     - L5
     - 30 to 35

Sample rings
------------

The ring writer takes one sample per ``valid`` of the tracking stream and stores
eight samples in a RAM word. A ring starts at the first sample whose index is a
multiple of 1024 after reset, after a time break, or after a sample whose index
is not one more than the previous one. Samples before that are dropped. A block
is complete once its last word is written, and a lane never starts a block
before it is complete.

For each of the last eight blocks the ring keeps the block number, whether every
sample of the block had ``ok`` high (the block is then valid), and the
measurement epoch if one fell in it. An epoch falls in the block holding the
sample whose tracking index equals ``lX_epoch_index`` while ``epoch_enable`` is
high, and the ring keeps that sample's offset in the block and
``lX_epoch_number``. ``lX_epoch_index`` is a tracking index, so an L1 epoch at
receiver count N is given as N >> 1. A block holds at most one epoch.

Turns
-----

A lane runs block k for its channels in channel order and then pulses
``lane_done_valid`` with ``lane_done_block`` = k, also when no channel runs. The
pulse comes after every snapshot of block k has been taken by ``snap_ready``, so
the measurement unit has all of them when it sees the pulse.

For every channel and block the lane asks the command mailbox first. An idle
channel that stays idle costs only this lookup. For a channel that runs in the
block, the lane then looks up the correction table, the channel's next
prediction segment and its target configuration (target = channel), and reads
the code words as the code phase reaches them. These lookups are made while the
previous channel of the lane is running, so they can come up to one channel's
turn before block k is complete. A lookup for block k is never made before the
lane has finished the channel's turn of block k - 1.

A turn starts only when both output FIFOs (two entries each) have room, because
a turn sends at most one dump and one snapshot. The lane waits there, and never
in the middle of a turn, when a FIFO is full.

The lane correlates each sample 31 samples after it has generated its replica,
so that the very early tap can use replicas up to 31 samples ahead. The turn of
block k therefore generates samples 1024k to 1024k + 1023 and correlates samples
1024k - 31 to 1024k + 992. The replica history, the carrier phases of those 31
samples, the accumulators and a dump not yet closed are part of the context, so
the taps and the dumps run on across turns exactly as if the channel were never
switched. A dump whose epoch sample is m is sent in the channel's turn of block
(m + 31) >> 10.

A turn costs 1024 cycles plus about 26 cycles of overhead, most of it the
pipeline drain and the four code words the lane fetches before it starts. With
every channel running and each lookup answered in one to three cycles, a lane took
at most 12,592 cycles for an L1 block (69.9% of 18,018) and 6,305 cycles for an
L5 block (70.0% of 9,009).

When every lookup is accepted at once and answered in the next cycle, the
overhead depends on the lane alone. A block of N turns then takes at most
1047N + 8 cycles in LANE_CYCLES, which is 12,572 for an L1 lane and 6,290 for an
L5 lane with every channel running.

Commands
--------

The lane reads the mailbox entry of each channel once per block. It keeps per
channel the sequence number of the last command it applied, which is 0 after
reset and survives a time break. This number and the run of the last applied
START go to cpg_chan (``chan_cmd_seq``, ``chan_run``), which never writes an
entry with that sequence number. An entry is applied when its ``seq`` differs
from that number, its kind is START or STOP, and its block b has come, meaning
that b - k is zero or negative as a 32-bit signed number for the block k being
prepared. Otherwise the entry is ignored and looked at again for the next block,
and an entry of kind NONE is never recorded. Note that b - k = 2^31 counts as
negative, so an entry seen first with b exactly 2^31 blocks after k is applied
at once as a late entry, while one 2^31 - 1 blocks ahead waits.

START replaces the channel's whole state at the first sample of the block it is
applied in, instead of step 1 of the NCO rules: no jerk and no correction are
added at that sample, but a segment switch still applies and G is computed. If b
has already passed, the state is applied as given at the current block and the
channel's LATE_START status bit is set. START sets the run number, clears the
accumulators and the replica history, and seeds the noise LFSR (a zero seed
becomes 1). The LFSR holds the seed at the start sample. The first dump after a
START is flagged PARTIAL. A START on a running channel drops the old run's dump
that was not yet sent.

STOP takes effect at the first sample of the block it is applied in. Dumps whose
epoch sample is before that sample are still sent, and none after. The replica
of a sample at or after the stop sample is 0, just as the replica of a sample
before a start sample is 0. A STOP for a channel that is not running only records
its sequence number.

``chan_running`` rises when the lane applies a START, during the turn before the
channel's first block runs, and falls when the lane applies a STOP or at a time
break.

Corrections
-----------

The lane reads one correction table entry of a running channel per block, the
channel's entry for due blocks of the block's parity, and never writes the table.
The channel's context keeps, for each parity, whether an entry of that parity
has been applied in the current run, and the ``seq`` and due block of the last
one applied. A START clears them. An entry is applied at the first sample of
block k when all of these hold:

- its ``run`` equals the channel's run number;
- no entry of k's parity has been applied in this run yet, or its ``seq`` or
  its due block differs from those of the last one applied of that parity;
- its due block b has come (b - k zero or negative as a 32-bit signed number,
  the same test as for commands).

The lane needs the due block as well as ``seq`` because ``seq`` counts the
entries of both parities. When 255 corrections of one parity come between two
of the other, the second entry of that parity has the same ``seq`` as the
first. Integrations whose length is within about 1/255 of a block of an even
number of blocks do this. Within a run the due blocks of a channel's entries
never repeat, because at most one code epoch falls in a block.

No correction is applied at a START block. A dump leaves the lane at least 1,000
cycles before the lane looks up the channel's correction for the block after
next. So when the loop writes a correction due at k + 2 within 1,000 cycles of
taking a dump whose epoch is in block k, the lane applies it at the start of
block k + 2, exactly once. This holds when integrations end in consecutive
blocks too, because their corrections are due in blocks of different parity.

A correction the loop writes after the lane's lookup of its due block b is
applied late, at the next block of the same parity whose lookup sees it (b + 2,
b + 4 and so on). An entry due at the START block is therefore applied two
blocks later. A late correction is counted in LATE_CORR_COUNT, signalled on the
LATE_CORR interrupt, and flagged LATE_CORR in the dump that holds the block's
first sample and in the snapshot of that block. If the loop writes the
channel's next correction of the same parity before then, the new entry
replaces it and the late one is never applied. For example, a correction due at
block 10 that the loop writes while the lane prepares block 10 is applied at
block 12, unless a correction due at block 12 is written before the lane looks
up block 12.

A loop START clears both of the channel's entries, which then read as run 0,
and run numbers never take the value 0, so an entry of an earlier run is never
applied.

Segments
--------

The lane looks up the channel's next segment once per block. Its switch sample
is START >> 1 on L1 and START on L5. If it falls in the block, the switch
happens at that sample. If it is earlier than the block's first sample, the
switch happens at the first sample and the lane counts it in SEG_LATE_COUNT,
raises the SEG_LATE interrupt and flags SEG_LATE in the dump holding that sample
and in the snapshot of that block. In both cases the lane pops the segment with
``seg_pop_valid``. A segment for a later block stays, so at most one switch
happens per channel and block.

Dumps
-----

A dump has the format ``CPG_DUMP_*``, 752 bits. PERIOD is the count of the code
period that ended and EPOCH_INDEX its epoch sample m, BLOCK is m >> 10.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 431:0
     - ``ACC``
     - the six complex sums, tap t with I in bits 72t+35:72t and Q in bits
       72t+71:72t+36, after the secondary chip
   * - 437:432
     - ``CHANNEL``
     - channel
   * - 445:438
     - ``RUN``
     - run number
   * - 477:446
     - ``PERIOD``
     - count of the period that ended
   * - 541:478
     - ``EPOCH_INDEX``
     - epoch sample m
   * - 573:542
     - ``BLOCK``
     - m >> 10
   * - 591:574
     - ``FLAGS``
     - the flags below
   * - 655:592
     - ``FREQ_O``
     - ``F_o`` at sample m
   * - 719:656
     - ``RATE_O``
     - ``R_o`` at sample m
   * - 751:720
     - ``CODE_DLL``
     - ``G_dll`` at sample m

The offset part (``FREQ_O``, ``RATE_O``, ``CODE_DLL``) is the state of step 4 at
the epoch sample m, the one a measurement snapshot at m would see. Between block
starts ``F_o`` grows by ``R_o >>> 8`` every sample, so a dump whose epoch is 300
samples into block k reports the ``F_o`` of block k's first sample plus 300 times
``R_o >>> 8``. When m is the first sample of a block, the offset part includes
the correction applied at that block. If a START is applied at that block
instead, the old run's dump is dropped as described under Commands, and the new
run has no epoch on its start sample. A dump whose epoch is in the last 31
samples of block k is sent in the turn of block k + 1, after that block's
correction, and still reports the state at m.

The flags are:

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - INVALID
     - a sample of the dump is in a block that is not valid, or was correlated
       in an overrun turn
   * - PARTIAL
     - the dump is the first after a START
   * - OVERRUN
     - a sample of the dump was correlated in an overrun turn
   * - LATE_CORR
     - the dump holds the first sample of a block where a late correction was
       applied
   * - SEG_LATE
     - the dump holds the first sample of a block where a late segment was
       applied
   * - SEC_CHIP
     - the secondary chip of the period was -1, so the sums are negated
   * - BAND
     - the channel is an L5 channel

Snapshots
---------

A snapshot has the format ``CPG_SNAP_*`` and is sent for a running channel at a
measurement epoch of the block, with the state of the epoch sample given in the
NCO rules. EPOCH is the epoch number kept by the ring. The flags are VALID
(always set), INVALID_BLOCK (the block is not valid, or the turn is an overrun
turn), SEG_LATE and LATE_CORR (a late segment or correction was applied at the
start of this block).

Overrun and time break
----------------------

A channel's turn of block k reads samples of blocks k - 1 and k. When the writer
starts block k + 3 before the lane has finished that turn, the turn is an overrun
turn: its samples may have been overwritten. The lane flags the turn's dumps and
snapshot as described above, counts the turn in OVERRUN_COUNT and raises the
LANE_OVERRUN interrupt. The NCOs still advance through every block, so the
channel keeps its phase. This never happens at the nominal clocks and is caused
only by a FIFO that stays full. A lane more than seven blocks behind also loses
the measurement epochs of the blocks it has not reached.

A ``time_break`` pulse, or a break in a band's stream index, stops every channel
of the lanes concerned, drops their open dumps, and restarts the rings. Lookups
already requested are still completed. The lanes start again at the first block
of the new stream.

Limits
------

A lane handles at most one code epoch, one measurement epoch and one segment
switch per channel and block. Code periods must therefore be longer than 1055
tracking samples.

Due blocks are compared as 32-bit numbers. An entry due exactly a multiple of
2^32 blocks after the last one applied of its parity, with the same ``seq``, is
taken as applied. That needs a channel to run with no correction of one parity
for 2^32 blocks (about 2.5 days on L1 and 1.2 days on L5).

Registers
---------

Unit registers are at ``0x0300``. Counters saturate at 2^32 - 1. A write to any
register but COUNT_CLEAR, and an access to an offset not listed, answers with
SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - 0x00
     - OVERRUN_COUNT
     - RO
     - overrun turns
   * - 0x04
     - LATE_CORR_COUNT
     - RO
     - corrections applied late
   * - 0x08
     - SEG_LATE_COUNT
     - RO
     - segments applied late
   * - 0x0C
     - COUNT_CLEAR
     - WO
     - a 1 in bit 0, 1 or 2 clears OVERRUN_COUNT, LATE_CORR_COUNT or
       SEG_LATE_COUNT, bit 3 clears the lane error bits, reads 0
   * - 0x10
     - LANE_STATUS
     - RO
     - bit l: lane l busy with a turn; bit 8 + l: lane l present; bit 16 + l:
       lane l has seen an internal error (code or sample buffer empty, FIFO
       overflow), which never happens in correct operation; an overrun turn
       sets no error bit
   * - 0x20 + 4l
     - LANE_BLOCK
     - RO
     - the last block lane l finished (low 32 bits); a lane that the build
       lacks answers SLVERR
   * - 0x30 + 4l
     - LANE_CYCLES
     - RO
     - cycles lane l spent on that block, from its first turn to its done
       pulse; a lane that the build lacks answers SLVERR

Per-channel registers are at ``0x7000 + 32 * ch`` for the channels of the build.
Other channel numbers and offsets answer SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - 0x00
     - SPACING
     - RW
     - D1 in bits 4:0, D2 in bits 12:8, in tracking samples; reset 10 and 20 on
       L1 channels, 2 and 4 on L5 channels. A write with D1 = 0 or D2 <= D1
       answers SLVERR and changes nothing. The lane takes the values at the
       start of each turn.
   * - 0x04
     - STATUS
     - RO
     - bit 0 running, bit 1 LATE_START (the last START was applied after its
       block), bits 15:8 run number, bits 23:16 sequence number of the last
       command applied

Interrupts
----------

The unit pulses ``CPG_IRQ_LANE_OVERRUN`` for an overrun turn,
``CPG_IRQ_LATE_CORR`` for a late correction and ``CPG_IRQ_SEG_LATE`` for a late
segment, one cycle after the event. Events of several lanes in one cycle give one
pulse and are all counted.

Verification
------------

The lane testbench drives ``cpg_corr`` alone. It plays the tracking stream,
answers every lookup from its own tables with random ready and one to three
cycles of latency, and compares every dump, snapshot, counter and channel status
with the expected values of a case. It also counts the interrupt pulses and
checks that each counter is known and agrees with them. The cases come from two
independent implementations of these rules and of the NCO rules: the project's
reference model, whose lane cases follow one channel from its START, and a
smaller case writer kept with the testbench, whose cases run several channels of
a lane at once.

Together they cover code epochs on the first and last sample of a block, dumps
across turns, Doppler crossing zero in the block where the code wraps on the last
sample, a segment switch, a code epoch and a measurement epoch on one sample,
corrections applied at k + 2 exactly once, corrections at the edges of their
arithmetic with the NCO state compared at every block start, commands and
corrections seen first 2^31 blocks before their block (and one either side for
commands), a correction of an earlier run ignored after a restart, late starts,
corrections and segments, an invalid block, an overrun from a stalled dump FIFO,
a time break, a reset in mid traffic, both L5 lanes, random commands,
corrections and segments on six channels, and every channel of a lane at the
nominal sample rate, once more with single-cycle lookups for the overhead bound.
Every dump is compared with its offset part. The offset cases run with ``R_o``
not 0, so ``F_o`` moves between epochs, and put a correction on a block whose
first sample is a code epoch, epochs in the last 31 samples of a block with a
correction at the next block, and a START at a block whose first sample is an
epoch of the old run, on both bands.
The bound checker counts the samples of every dump and asserts that they are
exactly the samples of its code period, that its offset part equals the closed
form from the block start of the turn that reached the epoch, and that a
correction answered due, of the channel's run and not yet applied, is applied
before a second block ends.

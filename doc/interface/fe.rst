Front end and sample crossing
=============================

``cpg_fe`` takes the band ports on the front end's own clock ``fe_clk``, gives
every sample a 64-bit receiver count, and carries samples and count together
through a 16-entry clock-crossing FIFO into the core. On the core side it fills
the gaps in the count, passes every count through the mitigation chain of each
band and turns the result into one tracking stream per band, with a gapless
index, so every unit that uses samples knows the exact count of each one. The
unit also owns the FE registers, the mitigation registers, the PPS output stage
and the event input, because these work on the sample count in the ``fe_clk``
domain.

Band ports
----------

Both band ports are sampled on ``fe_clk``. The L5 port exists in the L1/L5
build only and is tied to zero in the L1 build.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``l1_valid``, ``l5_valid``
     - 1
     - the sample on this edge is present
   * - ``l1_i``, ``l1_q``, ``l5_i``, ``l5_q``
     - 4
     - two's-complement code ``c`` standing for the level ``2c + 1`` (-15 to +15)

Capture starts once software sets ``CAPTURE_EN`` in ``FE_CTRL``. The bit is
synchronized into the ``fe_clk`` domain, and from the first ``fe_clk`` edge at
which the synchronized bit is seen, every edge captures one sample of each band
and advances the count by one. The count is 0 for the first sample after an fe
reset. Capture then runs until the next fe reset. Clearing ``CAPTURE_EN`` does
not stop it, so a core reset (which clears the register) never stops the count.

Counted from the first rising edge of ``fe_clk`` at which ``fe_rst_n`` is seen
high, with ``CAPTURE_EN`` already set, the sample driven for edge 3 gets count
0. A cycle with ``valid`` low is a missing sample: it still gets a count, and it
reaches the core flagged as missing.

Clock crossing
--------------

Each FIFO entry holds, for one count, the codes and valid bits of all bands, the
count itself and a restart flag. The entry is written on the edge after the
capture. If the FIFO is full, or either side of it is in reset, the entry is
dropped and counted in ``FE_DROPPED``, and the count still advances. The core
therefore sees the drop as a gap in the count and never loses track of time.

The FIFO resets as one unit. Each side's reset is synchronized into the other,
and both pointers are held at zero until both sides are out of reset and have
seen each other. At 40.92 MHz the hold ends about 16 ``fe_clk`` cycles after
the later release, and "Clocks and resets" in the Cooperstown-GNSS interface
specification gives the bound. The first entry written after an fe reset
carries the restart flag.

Tracking streams
----------------

The core side reads one entry at a time and keeps the count it expects next.

* An entry whose count is the expected one is passed on.
* An entry whose count is higher means entries were dropped. The core first
  emits the missing counts, one per ``clk`` cycle, with zero levels and ``ok``
  low, and then the entry.
* The first entry after a core reset sets the expected count. Because the fe
  side kept counting, time survives a core reset.
* An entry with the restart flag sets the expected count too. If the core
  already had a count, the sample is marked with a one-cycle ``fe_restart``
  pulse, which ``cpg_time`` turns into a time break. Right after a core reset
  the flag is ignored, because nothing in the core still holds the old count.

The counts then go, one at a time and in order, through the mitigation chains
that "Pulse blanking and notch filtering" describes. The chain holds 15 counts
in the blanker's delay line and adds a fixed pipeline after it, so a count
reaches the stream builder when the fifteenth count after it has entered the
chain. The chain takes at most one count per core cycle. When the count it
would push out of the delay line is present on some band, it waits until six
core cycles have passed since the last such count left, and the crossing FIFO
absorbs the difference. With every stage off, which is the reset state, the
chain passes each code through unchanged.

The pace makes catching up after an overflow slower than before. Filling the
gap costs six cycles for each filled count that pushes a present count out of
the delay line, so once more than a few counts were dropped the FIFO usually
overflows a second time while the gap is filled, and the filled counts form
two runs. Every count is still delivered or filled in order, so nothing slips
and the blocks over both runs are flagged as usual.

Each count that leaves the chain becomes one band sample on each band, and the
bands are formed from it as follows.

.. list-table::
   :header-rows: 1

   * - Band
     - Rate
     - Index
     - Samples
     - ``ok``
   * - L1
     - 20.46 Msps
     - ``m = N >> 1``
     - 6-bit I and Q, the sum of the levels of counts ``2m`` and ``2m + 1``
     - both halves present
   * - L5
     - 40.92 Msps
     - ``m = N``
     - 5-bit I and Q, the level of count ``N``
     - the sample present

A sample that the blanker removed enters as level 0 and still counts as present,
so an L5 sample blanked by the chain has ``ok`` high with I = Q = 0, and a
blanked half adds 0 to its L1 pair sum without clearing ``ok``. A stream
sample with ``ok`` low carries I = Q = 0. An L1 sample is emitted when
its odd half arrives. If the even half is not available (the first count after a
core reset or a restart is odd), the sample is still emitted, with ``ok`` low.
An even half that was waiting when a restart arrives is dropped, so the index
restarts together with the count.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``count_valid``, ``count``
     - one pulse per count, gapless, in increasing order except at a restart
   * - ``l5_stream_*``
     - in the same cycle as ``count_valid`` for that count
   * - ``l1_stream_*``
     - one cycle after ``count_valid`` of the odd count
   * - ``fe_restart``
     - together with ``count_valid`` of the restart sample
   * - ``l1_summary_valid``, ``l1_summary``
     - the block summary of the L1 chain, with ``count_valid`` of the last
       count of each L1 block (2,048 counts)
   * - ``l5_summary_valid``, ``l5_summary``
     - the same for L5 (blocks of 1,024 counts), never valid in the L1 build

A count reaches ``count_valid`` 29 core cycles after the cycle in which the
fifteenth count after it enters the chain. At the nominal clocks the chain
therefore adds about 15 counts (0.37 us) and 29 core cycles to the latency
from the band port to the streams.

PPS output
----------

``cpg_time`` hands a target count and a width to the unit through
``pps_req_*``. The request crosses into the ``fe_clk`` domain with a toggle
handshake, and the unit takes no new request until the previous one has
reached the ``fe_clk`` side. There one target is held at a time. ``pps`` rises
on the ``fe_clk`` edge that captures the target sample and stays high for the
given number of cycles. A target that arrives after its sample has been
captured fires at once and is reported late. Every firing is reported back on
``pps_done_valid`` with ``pps_done_late``. A firing while the pin is still high
from the previous one is reported but does not lengthen or repeat the pulse.

Either reset clears the target and the handshake on both sides, so a core reset
alone also cancels a pulse that the fe side was waiting for. Requests that
``cpg_time`` makes between an fe reset and the first sample after it still
refer to the old count, so they are accepted and dropped.

Event input
-----------

``event_in`` passes through a two-stage synchronizer on ``fe_clk``. A rising
edge is tagged with the count of the sample captured on the first edge that
sampled the input high, which is the count two captures before the one at which
the synchronized rise is seen. The input must stay high and low for at least
two ``fe_clk`` cycles each. Rises before capture has started or before count 2
are ignored. Tags cross into the core through a four-entry FIFO and leave as
one-cycle ``event_valid`` pulses with ``event_count``, in order. The FIFO
never fills while both sides run, because the core takes a tag on every core
cycle and a tag comes at most once in four ``fe_clk`` cycles. A tag is lost
only while the FIFO is held by a reset of either side. A core reset also drops
every tag and flag in the core, and an fe reset restarts the count, so no flag
reports such a loss.

Reset rules
-----------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``fe_rst_n`` alone
     - count back to 0, capture waits for the synchronized ``CAPTURE_EN``,
       ``FE_DROPPED`` cleared, FIFO cleared, PPS and event stages cleared. The
       first entry after it carries the restart flag, which drops the
       statistics window in progress. The counts already in the chain's delay
       line leave it ahead of the restart sample, and the flag clears the
       chain's stages and cancels a pending APPLY as "Pulse blanking and notch
       filtering" states.
   * - ``rst_n`` alone
     - registers, counters, statistics and stream state cleared, FIFO cleared, PPS target
       in the ``fe_clk`` domain cleared. The mitigation registers and the
       configuration in force go back to their reset values, and the chains
       and their delay lines are emptied. The fe side keeps counting and drops
       entries until the FIFO is out of reset. The stream resumes from the
       count of the first entry read, which leaves the chain once 15 later
       counts have entered it.

The band ports ignore their inputs while ``fe_rst_n`` is low, and the register
port answers normally from the first cycle after ``rst_n`` is released.

Registers
---------

The FE region starts at ``0x0200``. Reads take one cycle. Writes to a
read-only register and accesses to an unmapped offset answer with an error and
change nothing. The counters wrap at 2^32. The mitigation registers of both
bands (``0x8000`` to ``0x81FF``) are also served by ``cpg_fe``, and "Pulse
blanking and notch filtering" describes them.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x00``
     - ``FE_CTRL``
     - RW
     - bit 0 ``CAPTURE_EN``
   * - ``0x04``
     - ``FE_STATUS``
     - RO
     - bit 0 ``CAPTURING`` (capture has started in the ``fe_clk`` domain),
       bit 1 ``CROSSING_RESET`` (the FIFO is held in reset), bit 2
       ``COUNT_KNOWN`` (a count has reached the streams since the core's reset)
   * - ``0x08``
     - ``FE_MISSING_L1``
     - RO
     - L1 samples that arrived with ``valid`` low, cleared by ``rst_n``
   * - ``0x0C``
     - ``FE_MISSING_L5``
     - RO
     - the same for L5, always 0 in the L1 build
   * - ``0x10``
     - ``FE_GAP``
     - RO
     - counts emitted by the core to fill gaps, cleared by ``rst_n``
   * - ``0x14``
     - ``FE_DROPPED``
     - RO
     - entries dropped in the ``fe_clk`` domain, cleared by ``fe_rst_n``
   * - ``0x18``
     - ``FE_COUNT_LO``
     - RO
     - low word of the count of the latest sample that reached the streams
       (the chain's output); the read latches the high word
   * - ``0x1C``
     - ``FE_COUNT_HI``
     - RO
     - high word latched by the last ``FE_COUNT_LO`` read
   * - ``0x20``
     - ``FE_STATS_CTRL``
     - RW
     - bit 0 ``STATS_EN``, bits 12:8 ``STATS_LOG2`` (window of 2^k band
       samples, k from 12 to 24), bit 16 ``SOURCE_L1`` and bit 17
       ``SOURCE_L5`` (statistics of the chain's output), reset value
       ``0x00000C00``
   * - ``0x24``
     - ``FE_STATS_HELD``
     - RW1C
     - bit b set while the bank of band b holds a window, writing 1 releases
       it (bit 0 L1, bit 1 L5)
   * - ``0x28``
     - ``FE_STATS_LOST_L1``
     - RO
     - L1 windows lost because the bank was held, cleared by ``rst_n``
   * - ``0x2C``
     - ``FE_STATS_LOST_L5``
     - RO
     - the same for L5, always 0 in the L1 build

``FE_DROPPED`` crosses from the ``fe_clk`` domain as a Gray code and lags the
true value by a few cycles.

Interrupt
~~~~~~~~~

``FE_LOSS`` pulses for every count that the core fills for a gap and for every
entry with a missing sample on any band of the build. Both are counted when the
gap fill passes the count to the chain. ``FE_STATS`` pulses once
for every edge at which windows are copied into banks. Both bands of the L1/L5
build complete their windows together, so two copies on one edge give one
pulse.

I/Q statistics and amplitude histogram
--------------------------------------

The gain loop in flight software sets the RF gain from the statistics of the
band samples, and reads DC offset and I/Q imbalance from them. Every band of
the build has its own set. They are formed on the core side from the counts
that leave the mitigation chain, one count per ``clk`` cycle at most, and
nothing on the sample path waits on them. They work on 4-bit codes before any
decimation, with the level ``2c + 1`` of each code ``c``. On every band a
sample here is one count, so an L1 window of 2^k samples spans 2^(k-1)
tracking samples.

The source bit of a band in ``FE_STATS_CTRL`` chooses the codes. At reset it
is 0 and the statistics see the raw port codes, which the chain carries next
to its output, so the gain loop is not disturbed by the mitigation. With the
bit set they see the chain's output codes, and a blanked sample counts as
missing. Either way a count is taken when it leaves the chain, so a window
covers the same counts. In the L1 build bit 17 reads 0 and ignores writes.

Windows
~~~~~~~

A window is 2^k consecutive counts, aligned so that its first count is a
multiple of 2^k, with k set by ``STATS_LOG2``. Software therefore knows exactly
which samples a window covers from its start count. For each band and window
the unit accumulates:

* the number of samples present, and the number missing;
* the sums of I, of Q, of I^2, of Q^2 and of I*Q over the samples present;
* a histogram of the 16 codes of I and of the 16 codes of Q.

A sample is missing on a band when it arrived with ``valid`` low on that band,
when its count was filled by the core for a gap (a FIFO overflow or a dropped
entry), or, with the chain as source, when the blanker removed it. A missing
sample adds to the missing count only, so present + missing is always 2^k for
a completed window.

The statistics take a count on the ``clk`` edge at which the stream's
``count_valid`` for it is high. A register write takes effect on the edge at
which the fe unit takes the forwarded write (its ``reg_req_valid`` pulse).

Accumulation starts when ``STATS_EN`` is set. Every accepted write of
``FE_STATS_CTRL`` restarts it, also one that only changes a source bit. The
window in progress is dropped, the sequence number starts again at 0, and the
first window is the first aligned window whose first count is taken after the
write. A count taken on the edge of the write belongs to no window, so a window
whose first or last count falls on that edge is not used. A write with
``STATS_LOG2`` outside 12 to 24 answers with an error and changes nothing. The
other bits of ``FE_STATS_CTRL`` read 0 and are ignored. Clearing ``STATS_EN``
stops accumulation and drops the window in progress. The banks,
``FE_STATS_HELD`` and the lost counters are left as they are.

A write or a restart only changes what happens to counts taken after it. A
window whose last count was taken before it is still copied or lost on its
ready edge, with the sequence number and settings it was formed with. Right
after a control write, software tells such a window from the new run by its
start count, which lies before the write.

Banks, hold and release
~~~~~~~~~~~~~~~~~~~~~~~

Each band has one read bank. A window completes when its last count is taken.
Every completed window gets the next sequence number, whether it is kept or
lost. The number is 32 bits wide, wraps at 2^32, and starts at 0 for the first
window after ``rst_n`` or a control write. The window's sums are ready on the
second ``clk`` edge after the one that took its last count (the ready edge),
and on that edge the band's bit in ``FE_STATS_HELD`` decides what happens to
it.

* If the bit is clear, the whole window is written into the bank with its
  start count and sequence number, the bit is set and ``FE_STATS`` pulses, all
  on the ready edge.
* If the bit is set, software still holds the bank. The window is dropped,
  never mixed into the bank, and the band's lost counter advances.
* When the write that releases the bank takes effect on the ready edge itself,
  the window is copied and the bit stays set.

Software reads a bank after the interrupt or after seeing its bit set, and
releases it by writing 1 to the bit. The bank never changes while its bit is
set, because a copy sets the bit on the edge that writes the bank. A bank that
is not held can be overwritten at any time, so a read of it can return words
of two windows. In the L1 build bit 1 of ``FE_STATS_HELD`` reads 0 and ignores
writes, and in both builds the bits above the bands read 0 and are ignored.

Resets and gaps
~~~~~~~~~~~~~~~

* ``rst_n`` clears everything: control, banks, ``FE_STATS_HELD``, the lost
  counters, the window in progress and the sequence number.
* ``fe_rst_n`` alone restarts the count, and the core sees the restart flag.
  The window in progress is dropped without a sequence number, and
  accumulation resumes with the first aligned window at or after the restart
  sample. Banks, ``FE_STATS_HELD``, the lost counters and the sequence number
  are kept, so numbering goes on across the restart.
* A FIFO overflow only shows as counts filled for the gap, which are missing
  samples. The window goes on and completes normally.

Bank registers
~~~~~~~~~~~~~~

The bank of L1 is at ``0x0A00`` and the bank of L5 at ``0x0B00``. In the L1
build the L5 bank answers every access with an error. Every bank register is
read-only, and reads answer within four cycles. Sums are two's complement
where signed. The widths hold a full window of 2^24 samples without wrapping.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Contents
   * - ``0x00``
     - ``STATS_SEQ``
     - sequence number of the window
   * - ``0x04``
     - ``STATS_START_LO``
     - count of the window's first sample, bits 31:0
   * - ``0x08``
     - ``STATS_START_HI``
     - bits 63:32 of that count
   * - ``0x0C``
     - ``STATS_PRESENT``
     - samples present
   * - ``0x10``
     - ``STATS_MISSING``
     - samples missing
   * - ``0x14``
     - ``STATS_SUM_I``
     - sum of I levels, signed
   * - ``0x18``
     - ``STATS_SUM_Q``
     - sum of Q levels, signed
   * - ``0x1C``
     - ``STATS_SUM_II``
     - sum of I^2, unsigned
   * - ``0x20``
     - ``STATS_SUM_QQ``
     - sum of Q^2, unsigned
   * - ``0x24``
     - ``STATS_SUM_IQ_LO``
     - sum of I*Q, bits 31:0 of a 64-bit signed value
   * - ``0x28``
     - ``STATS_SUM_IQ_HI``
     - bits 63:32 of that value (sign extension above bit 32)
   * - ``0x40`` + 4j
     - ``STATS_HIST_I`` j
     - samples present whose I code is j - 8 (level 2j - 15), j from 0 to 15
   * - ``0x80`` + 4j
     - ``STATS_HIST_Q`` j
     - the same for Q

Every other offset of a bank answers with an error. For example, with
``STATS_LOG2 = 16`` the window that starts at count 0x30000 ends at 0x3FFFF,
and an I code of -8 (level -15) counts in ``STATS_HIST_I`` 0 at ``0x0A40``.

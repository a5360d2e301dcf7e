Front end and sample crossing
=============================

``cpg_fe`` takes the band ports on the front end's own clock ``fe_clk``, gives
every sample a 64-bit receiver count, and carries samples and count together
through a 16-entry clock-crossing FIFO into the core. On the core side it turns
the FIFO entries into one tracking stream per band, with a gapless index, so
every unit that uses samples knows the exact count of each one. The unit also
owns the FE registers, the PPS output stage and the event input, because these
work on the sample count in the ``fe_clk`` domain.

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
seen each other, which takes a few cycles of the slower clock after the later
release. The first entry written after an fe reset carries the restart flag.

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

Each count then becomes one band sample on each band, and the bands are formed
from it as follows.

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

A stream sample with ``ok`` low carries I = Q = 0. An L1 sample is emitted when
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
one-cycle ``event_valid`` pulses with ``event_count``, in order. A tag that
finds that FIFO full or in reset is lost.

Reset rules
-----------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``fe_rst_n`` alone
     - count back to 0, capture waits for the synchronized ``CAPTURE_EN``,
       ``FE_DROPPED`` cleared, FIFO cleared, PPS and event stages cleared. The
       first entry after it carries the restart flag.
   * - ``rst_n`` alone
     - registers, counters and stream state cleared, FIFO cleared, PPS target
       in the ``fe_clk`` domain cleared. The fe side keeps counting and drops
       entries until the FIFO is out of reset. The stream resumes from the
       count of the first entry read.

The band ports ignore their inputs while ``fe_rst_n`` is low, and the register
port answers normally from the first cycle after ``rst_n`` is released.

Registers
---------

The FE region starts at ``0x0200``. Reads take one cycle. Writes to a read-only
register and accesses to an unmapped offset answer with an error and change
nothing. The counters wrap at 2^32.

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
       ``COUNT_KNOWN`` (the core has read an entry since its reset)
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
     - low word of the count of the latest band sample; the read latches the
       high word
   * - ``0x1C``
     - ``FE_COUNT_HI``
     - RO
     - high word latched by the last ``FE_COUNT_LO`` read
   * - ``0x40`` to ``0x7F``
     - I/Q statistics
     - 
     - reserved, not built (error)
   * - ``0x80`` to ``0xFF``
     - amplitude histogram
     - 
     - reserved, not built (error)

``FE_DROPPED`` crosses from the ``fe_clk`` domain as a Gray code and lags the
true value by a few cycles.

Interrupt
~~~~~~~~~

``FE_LOSS`` pulses for every count that the core fills for a gap and for every
entry with a missing sample on any band of the build.

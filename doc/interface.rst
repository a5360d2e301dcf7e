Cooperstown-GNSS interface specification
========================================

Cooperstown-GNSS is a GNSS acquisition and tracking engine. It takes complex
baseband samples from one band port (L1 build) or two (L1/L5 build), searches
them for satellites, tracks up to 24 L1 and 12 L5 channels, and writes
measurement records and acquisition results to memory. Software drives it
through 32-bit registers and through rings in memory that carry prediction
segments and assistance bits in, and records out.

This document is everything that can be seen at the ports and registers. It is
written so that the reference model and the tests can be built from it alone.

Builds
------

.. list-table::
   :header-rows: 1

   * - Item
     - ``cpg_top_l1``
     - ``cpg_top_l1l5``
   * - band ports
     - L1
     - L1, L5
   * - tracking channels
     - 0 to 23 (L1)
     - 0 to 23 (L1), 24 to 35 (L5)
   * - search slots
     - 2 (L1)
     - 2 (slot 0 L1 or L5, slot 1 L1)
   * - targets (channels, then slots)
     - 26
     - 38

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk``
     - in
     - 1
     -
     - core clock, 360 MHz
   * - ``rst_n``
     - in
     - 1
     - any
     - core reset, active low, asserted asynchronously, released synchronously inside
   * - ``fe_clk``
     - in
     - 1
     -
     - sample clock of both bands, 40.92 MHz
   * - ``fe_rst_n``
     - in
     - 1
     - any
     - front-end reset, active low
   * - ``l1_valid``, ``l1_i``, ``l1_q``
     - in
     - 1, 4, 4
     - ``fe_clk``
     - L1 band port, 4-bit two's complement code ``c`` standing for level ``2c + 1``
   * - ``l5_valid``, ``l5_i``, ``l5_q``
     - in
     - 1, 4, 4
     - ``fe_clk``
     - L5 band port (L1/L5 build only)
   * - ``pps``
     - out
     - 1
     - ``fe_clk``
     - pulse per second
   * - ``event_in``
     - in
     - 1
     - any
     - event input, synchronized in the ``fe_clk`` domain
   * - ``irq``
     - out
     - 1
     - ``clk``
     - interrupt, level, OR of the enabled interrupt status bits
   * - ``s_axil_*``
     - in/out
     - 16-bit address, 32-bit data
     - ``clk``
     - AXI4-Lite register slave (AW, W, B, AR, R channels, ``prot`` ignored)
   * - ``m_axi_*``
     - in/out
     - 40-bit address, 128-bit data, 4-bit ID
     - ``clk``
     - AXI4 memory master (AW, W, B, AR, R channels, ``cache`` and ``prot`` fixed)

Clocks and resets
-----------------

There are two clock domains, ``clk`` and ``fe_clk``. ``clk`` must run at least
6.2 times as fast as ``fe_clk``, the ratio that the lane budget (12,592 cycles
for a 2,048-count L1 block) and the mitigation chain's six cycles per present
count need. Each reset is released
through a reset synchronizer in its own domain and is also synchronized into
the other domain, so the sample FIFO between them always resets as one unit.

A core reset alone (``rst_n``) stops and clears everything on the core side,
including the whole AXI4 and AXI4-Lite interfaces and the PPS target held in
the front end. The front end keeps counting samples and drops them while the
FIFO is held. After the release the core takes the receiver count from the
first FIFO entry it reads, so receiver time survives a core reset.

A front-end reset alone (``fe_rst_n``) restarts the receiver count at 0. The
first entry written after it carries a restart flag, the core raises a time
break (TIME_BREAK status and interrupt), every channel and search stops, and
software must restart them.

No port accepts a transfer while the logic behind it is in reset. The band
ports ignore samples, the AXI4-Lite slave holds its ready outputs low, and the
AXI4 master issues nothing. The sections below count the first cycle in which
a unit accepts a transfer again from the unit's own reset. Each reset pin
reaches the units through a two-stage reset synchronizer, so at the top-level
ports every such edge comes two edges of the same clock later. For example, the
AXI4-Lite slave accepts a transaction offered right after ``rst_n`` rises on
the fourth rising edge of ``clk`` after the first edge at which ``rst_n`` is
sampled high, and never earlier.

Inside ``cpg_fifo_async`` a reset of either side raises a request that the
other side sees through the synchronizer wrapper two to three of its own
cycles later. From then on the other side is held and its pointer is cleared,
so entries written in that window are discarded with the rest of the FIFO's
contents. The side in reset keeps its request up after the release until a
ping bit has made five round trips through the other domain, which proves that
the other side is held. It then clears its own pointer and drops the request,
and the other side leaves its hold two to three of its own cycles later. A
reset that comes while an earlier one is still being handled starts the count
again.

Each side reports itself in reset (``s_reset_active``, ``m_reset_active``)
from its own reset until both of these handshakes are over. Both sides leave
the hold within 28 cycles of the slower clock after the later of the two
releases. For example, at 360 MHz and 40.92 MHz the hold ends up to 16 cycles
of the slower clock (about 135 of the faster) after the release, and with
equal clocks up to 28 cycles of each.

Register map
------------

All registers are 32 bits wide and word aligned. An address outside the regions
below, or an unmapped offset inside one, answers SLVERR.

.. list-table::
   :header-rows: 1

   * - Range
     - Region
     - Section
   * - ``0x0000``-``0x00FF``
     - global control, identification, interrupts
     - Bus and memory interface
   * - ``0x0100``-``0x01FF``
     - time base, epochs, steering, PPS, events
     - Time base
   * - ``0x0200``-``0x02FF``
     - front end, sample counters, statistics
     - Front end
   * - ``0x0300``-``0x03FF``
     - correlator counters and status
     - Correlator
   * - ``0x0400``-``0x04FF``
     - loop global settings
     - Tracking loops
   * - ``0x0500``-``0x05FF``
     - measurement records
     - Measurement records
   * - ``0x0600``-``0x06FF``
     - prediction segments
     - Prediction segments
   * - ``0x0700``-``0x07FF``
     - code memory port and C/A fill
     - Codes and target configuration
   * - ``0x0800``-``0x09FF``
     - search slots, results and result table
     - Acquisition
   * - ``0x0C00``-``0x0FFF``
     - channel control, global
     - Channel control
   * - ``0x1000``-``0x2FFF``
     - ring table, 32 bytes per ring
     - Bus and memory interface
   * - ``0x3000``-``0x3FFF``
     - target configuration, 64 bytes per target
     - Codes and target configuration
   * - ``0x4000``-``0x5FFF``
     - channel control, 128 bytes per channel
     - Channel control
   * - ``0x6000``-``0x6FFF``
     - loop settings and status, 64 bytes per channel
     - Tracking loops
   * - ``0x7000``-``0x7FFF``
     - correlator settings and status, 32 bytes per channel
     - Correlator

Interrupt status bits (register ``IRQ_STATUS``):

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Raised by
   * - 0
     - TIME_BREAK
     - front-end restart seen by the core
   * - 1
     - FE_LOSS
     - a missing or dropped sample
   * - 2
     - LANE_OVERRUN
     - a correlator lane overrun
   * - 3
     - LATE_CORR
     - a loop correction applied after its block
   * - 4
     - SEG_LATE
     - a prediction segment applied after its switch sample
   * - 5
     - ASSIST_UNDERRUN
     - assistance bits missing in tracking or search
   * - 6
     - WIPE_MISMATCH
     - assistance bits disagreeing with the signal
   * - 7
     - RING_ERROR
     - an AXI error response stopped a ring
   * - 8
     - MEAS_RECORD
     - a measurement record was written
   * - 9
     - MEAS_DROP
     - a measurement record was dropped
   * - 10
     - SEARCH_DONE
     - a search result was written
   * - 11
     - SEARCH_ERROR
     - a search was refused or ended with an error
   * - 12
     - CHAN_STATE
     - a channel changed state
   * - 13
     - CHAN_CMD
     - a channel command was refused
   * - 14
     - PPS
     - a PPS pulse was emitted
   * - 15
     - EVENT
     - an event was tagged
   * - 16
     - STEER
     - a steering request was applied or refused
   * - 17
     - ACQ_SAT
     - a search saturated a partial sum or a cell
   * - 18
     - FE_STATS
     - a statistics window was released
   * - 19
     - RECORD
     - a discriminator record was written

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - an AXI4-Lite read and write arrive in one cycle
     - the write is served first, then the read
   * - code memory written while lanes or slots read it
     - each 64-chip word is read either wholly before or wholly after a write,
       and the order is free. Software must not rewrite the code of a running
       target.
   * - a command to a channel whose block is in a lane
     - the lane reads the mailbox only at context load, so the command takes
       effect at its named block and never in the middle of one
   * - a loop correction and a segment switch in one block
     - the correction is added at the block's first sample, the switch loads
       the prediction part at its own sample (see NCO rules)
   * - a segment switch, a code epoch and a measurement epoch on one sample
     - the order of NCO rules, "Order of events at one sample"
   * - a PPS and a steering step
     - see Time base
   * - two DMA clients on one AXI channel
     - round-robin arbitration, each client's own requests in order
   * - an interrupt event and a write clearing the same status bit
     - the event wins and the bit stays set

.. include:: interface/nco.rst
.. include:: interface/bus.rst
.. include:: interface/fe.rst
.. include:: interface/mitigation.rst
.. include:: interface/time.rst
.. include:: interface/gen.rst
.. include:: interface/pred.rst
.. include:: interface/corr.rst
.. include:: interface/loop.rst
.. include:: interface/chan.rst
.. include:: interface/handover.rst
.. include:: interface/aiding.rst
.. include:: interface/meas.rst
.. include:: interface/acq.rst

Cooperstown-GNSS architecture
=============================

Cooperstown-GNSS takes complex baseband samples from one or two bands, searches
them for satellites with a prediction-compensated matched filter, tracks the
satellites on time-multiplexed correlator lanes, and writes measurements exact
to the sample into memory. Flight software gives it prediction segments,
assistance bits and codes, and reads records back. This page explains how the
pieces fit, as we would to a new colleague. What software and the testbench see
is specified in the interface specification.

Block diagram
-------------

.. code-block:: text

   band ports --> cpg_fe --+--> cpg_corr (rings, lanes, NCOs) --dumps--> cpg_loop
    (fe_clk)      counts   |       ^   mailbox, corrections  <---------------+
                           |       |                                         |
                           |    cpg_pred (segments)   cpg_chan (states) <----+
                           |       snapshots --> cpg_meas --records--+
                           +--> cpg_acq (search slots) --results-----+--> cpg_bus --> AXI4 master
   cpg_time: count, epochs, time, PPS, events      registers, irq <--+    AXI4-Lite slave

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Holds
   * - cpg_fe
     - band capture on ``fe_clk``, the clock-crossing FIFO with the receiver
       count, the core-side tracking streams, PPS pin and event tagging
   * - cpg_time
     - epochs, receiver time and steering, PPS targets, event tags, time break
   * - cpg_pred
     - the next prediction segments of every target, fetched from memory
   * - cpg_gen
     - code memory, C/A fill engine, target configuration, and the NCO
       arithmetic modules that lanes, slots and the handover engine instantiate
   * - cpg_corr
     - sample rings, block metadata, lanes, channel contexts
   * - cpg_loop
     - per-channel loop state, discriminators, filters, lock, C/N0, bit sync,
       data wipe, the correction table
   * - cpg_chan
     - channel state machines, commands, the command mailbox, handover
   * - cpg_meas
     - record assembly and the record store
   * - cpg_acq
     - the two search slots, the shared matched filter and the post-processing
   * - cpg_bus
     - AXI4-Lite slave, global registers, interrupts, ring table, DMA reader and
       writer

The build parameter ``L5_EN`` of ``cpg_core`` selects the L1/L5 build. Both top
modules are thin shells around the core.

How the units talk
------------------

We kept the internal interfaces few and uniform, so that units could be built
and tested alone.

* Registers. The bus decodes the AXI4-Lite address by region and forwards one
  request at a time to the unit that owns it. The unit answers with one pulse
  carrying read data and an error flag. A unit owns its registers and tables,
  and nothing else writes them.
* Lookups. A table that another unit reads is served through a lookup port by
  its only writer: segments by cpg_pred, target configuration and code words by
  cpg_gen, loop corrections by cpg_loop, commands by cpg_chan. The reader sends a
  key and gets one answer, in order.
* DMA clients. Units that read rings (segments, assistance) or write them
  (records, results, maps) ask the bus per ring. The bus owns the ring table, so
  head and tail have one writer each: software for the producer side of an input
  ring and the consumer side of an output ring, hardware for the other.
* Interrupts. Each unit pulses its own status bits, and the bus keeps the
  status register.

Clocks and resets
-----------------

``clk`` runs everything but the capture side, which runs on ``fe_clk``. Both
bands come from one front end on one sampling clock, so one FIFO entry carries
the samples of both bands for one receiver count. The crossings are the sample
FIFO, the event-tag FIFO and the PPS handshake, all behind the synchronizer and
FIFO wrappers. Clocks are gated only through the clock-gate wrapper
``cpg_clock_gate``, whose ``gated_clk`` follows ``clk`` while ``enable`` or
``test_enable``, latched while ``clk`` is low, is high. Each reset is synchronized into the other domain as well, so the
FIFO resets as one unit. A core reset keeps receiver time, because the count
lives in the front end. A front-end reset restarts the count and becomes a time
break that stops every channel and search.

The core reset synchronizer has two last stages side by side. One drives the
reset of the whole core. The other drives only the gates that hold the chip's
AXI valids and readies low while the reset is asserted, so those outputs,
which keep 30% of the period, see a small net with a timing of its own.

Samples and blocks
------------------

The core turns each band into a tracking stream with a gapless index. L1 pairs
are summed into 20.46 Msps, L5 stays at 40.92 Msps. A gap in the count (FIFO
overflow or a missing sample) becomes samples of value zero flagged as missing,
so every NCO keeps stepping with the count and the blocks holding them are
marked invalid. A block is 1024 tracking samples aligned to the index, so block
boundaries depend only on the count and never on scheduling.

NCOs
----

Every NCO steps once per tracking sample with the rules of the interface
specification. We chose widths that leave nothing truncated inside a piece
(phase adds the whole frequency fraction, and the rate is shifted once to the
frequency LSB), which makes the closed form exact. That is what lets the
handover engine jump thousands of blocks and land on the same bits a lane
would have reached sample by sample. The carrier frequency is split into a
prediction part, reloaded at segment switches, and an offset part that carries
the handover bin and the loop's corrections across every switch.

The replica is not a hard-limited chip sign. Samples that straddle a chip edge
get a weight in 32nds for the share past the edge, so the early-minus-late
discriminator sees delays finer than a sample even at zero Doppler, where the
code never slides across the sample grid.

Tracking
--------

Lanes are fixed to channels (12 L1 channels each for lanes 0 and 1, 6 L5
channels each for lanes 2 and 3). When a block is complete in the ring, a lane
takes its channels in turn: it reads the command mailbox and the correction
table, loads the context, runs 1024 samples at one per cycle, and stores the
context back. The mailbox and the correction table are read only at context
load and never written by the lane, so a command or correction that arrives
while the channel is in the lane is never lost. Each start takes a new run
number, and the loop and the lane ignore dumps and corrections of an older run.

A correction from a dump in block ``k`` takes effect at the start of block
``k + 2``. With a lane at 72.5% load, one block of latency is spent waiting for
the ring and the lane, and the loop has the next block to compute.

Vector-tracking aiding
----------------------

In vector tracking the navigation filter in flight software closes the loops of
all channels through one estimate of position, velocity and clock, so a weak
channel is held by the strong ones. The filter stays in software. The block
gives it two things: a discriminator record of every integration, exact to the
sample, and a way to take a channel's code loop, carrier loop or both away from
the loop filter at an exact block. Steering then comes through the prediction
rings as segments, which are already exactly timed polynomials of frequency,
rate, jerk and code rate.

Each channel has an aiding word (code external, carrier scalar, aided or
external, records on). START and HANDOVER set it at once from a staged
register. A running channel changes it with the AIDING command, which names a
block like START does. cpg_chan checks the command and hands word and block to
cpg_loop, which keeps the word in force and one pending word per channel and
switches at the first integration whose last dump is in that block. The word
gates the PLL, FLL and DLL terms of the filters. Everything else keeps running,
so the lock flags, C/N0 and the records stay meaningful. A channel steered from
outside is never moved to LOST and never falls back to Costas on a mismatch
count, because at low C/N0 it trips both by chance and software is the one that
knows better.

The record is formed from what the integration already holds, so the loop's
cycle budget does not change. It adds the offset part of the NCO (``F_o``,
``R_o``, ``G_dll``) as the lane held it at the integration's last code epoch,
which the dump now carries. Without it software could not know ``F_o``, which
keeps growing by ``R_o`` after the PLL stops writing. Records go through a FIFO of
eight to a third client of the DMA writer and into their own output ring. A full
FIFO or ring drops the record and counts it, and the next record of the channel
carries the count, so the loop never waits on memory. The writer interleaves its
clients burst by burst, so a record does not queue behind a 128 KB map.

Two changes make steering by segments timely. AIDING may flush the target's
queue from its block on and move the ring's HEAD to its TAIL, so a channel
leaving scalar tracking with four orbital segments queued seconds ahead takes
software's first steering segment at once. And a segment written three blocks
ahead must be fetched within about two blocks less a lane turn (16,900 cycles on
L5). cpg_pred wakes a resting target as soon as software writes its ring's TAIL
and keeps up to four reads in flight, so every target is served in time even
when all of them are given a segment at once.

Pulse blanking and notch filtering
----------------------------------

Pulses (DME and TACAN on L5, radars, the spacecraft's own transmitters) and
narrowband tones reach us through the same sidelobes as the signals. Each band
therefore gets one mitigation chain in cpg_fe: a pulse blanker, two adaptive
notch stages in series and a requantizer back to the 4-bit code. With every
stage off the chain hands each code through unchanged, which is its reset
state, so everything downstream works as before.

The chain sits on the core side between the gap fill and every consumer of the
count, and works at the band rate (40.92 Msps on both bands, before the L1 pair
sums), so a notch can sit anywhere in the band. Samples, counts, gap flags and
the restart flag of an fe reset travel through it together, so a block boundary
is the same count for the chain as for the ring writer, and after an fe reset
nothing of the new count is filtered with old state. The core clock gives 8.8
cycles per sample, and we let the chain take a present sample every six cycles
and a missing count in one, which leaves each notch stage time to close its
recursion over several cycles with shared multipliers.

The blanker detects pulses on the raw levels and holds the samples in a delay
line of 15 counts, so a window can open up to 15 samples before the first
pulse sample. A window that stays open too long is closed by force (overload),
and blanking stays off until the input has been quiet for a while, so a tone
near the threshold cannot blank the band out. A blanked sample reaches the
correlators as zero and keeps its block valid.

Each notch stage is a complex one-pole, one-zero filter whose zero follows the
strongest tone by an LMS update. Its update runs one sample late, which the
specification makes part of the rule, so the model follows the RTL bit for bit.
On a blanked sample a stage coasts, so a locked notch keeps turning in phase
with its tone through a pulse. A stage is applied (its output replaces its
input) only from a block start at which its zero has come close enough to the
unit circle, so the output never switches inside a block. The second stage
adapts on the first stage's output and finds a second tone. The requantizer
scales the result back into the 4-bit code, by a fixed gain or one that steps
at block starts from the magnitude of present, unblanked samples.

Software stages a configuration per band and puts it in force with APPLY at a
named block of the band, so every change is exact. The chain sends a summary of
every block (blanked, each stage applied, overload), and the time base hands
the summaries of the blocks since the previous epoch to the measurement record,
which carries four flags per band in its header.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Resource
     - Need
     - Capacity
     - Load
   * - L1 lanes
     - 24 x 20.46 Msps
     - 2 x 360 M samples/s
     - 68.2%, at most 72.5% with 64 cycles of context overhead per channel-block
   * - L5 lanes
     - 12 x 40.92 Msps
     - 2 x 360 M samples/s
     - 68.2%, at most 72.5%
   * - matched filter
     - 180,048 cycles per ms for an L5 and an L1 search
     - 360,000 cycles per ms
     - 50%
   * - loop
     - up to 36 dumps per block period
     - one dump per 64 cycles
     - under 15%
   * - mitigation chain
     - one present sample per 6 cycles per band
     - 8.8 cycles per sample at 40.92 Msps
     - 68%, the crossing FIFO takes up the rest
   * - discriminator records
     - 36,000 records of 128 bytes per second at 1-ms integrations
     - 5.7 GB/s AXI4 master
     - under 0.1%

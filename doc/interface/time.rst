Time base
=========

``cpg_time`` turns the receiver count from ``cpg_fe`` into measurement epochs
and receiver time. It marks the epochs in both tracking streams, keeps receiver
time ``T(N)`` for every count, applies time sets and steering steps at their
programmed counts, computes the PPS samples and adds ``T`` to event tags.
Everything runs on ``clk``.

Receiver time
-------------

``T`` is kept as whole seconds (32 bits) and a sub-second part in nominal
samples (26 integer and 32 fraction bits, below 40,920,000 samples). It moves
on by the rate word ``r`` at every count, and the sub-second part wraps into the
seconds::

    T(N + 1) = T(N) + r,      r = 1 + RATE * 2^-32 samples per sample

``RATE`` is a signed 32-bit offset. Time is not valid until software sets it,
and it becomes invalid again at a time break.

Time is changed only at a programmed count, by writing the ``CHANGE_*``
registers and then a command to ``CHANGE_CMD``.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect at count ``Nc``
   * - set (1)
     - ``T(Nc) = CHANGE value`` and the rate becomes ``CHANGE_RATE``. Time is
       valid from ``Nc`` on.
   * - steer (2)
     - ``T(Nc) = T(Nc - 1) + r_new + step``, with ``step`` the ``CHANGE``
       value and ``r_new`` from ``CHANGE_RATE``, which then governs every later
       count. Samples are never added or dropped.

The ``CHANGE`` value is whole seconds in ``CHANGE_SEC`` (two's complement for a
step) plus a non-negative sub-second part in ``CHANGE_SAMPLES`` and
``CHANGE_FRAC``. A step of -200 samples, for example, is written as
``CHANGE_SEC = -1`` and ``CHANGE_SAMPLES = 40,919,800``.

A command is refused, with ``REFUSED`` set in ``TIME_STATUS`` and the ``STEER``
interrupt, when

* ``Nc`` is less than 4,096 counts (two L1 blocks) ahead of the live count when
  the command is taken, a few cycles after the write;
* another change is still pending;
* the core has not seen a count since its reset;
* it is a step and time is not valid.

An accepted change stays pending (``PENDING`` in ``TIME_STATUS``) until it has
taken effect, about 64 counts after ``Nc``. While it is pending the ``CHANGE_*``
fields cannot be written (error). The ``STEER`` interrupt pulses when a change
is refused and when it takes effect, not when it is accepted.

Epochs
------

Measurement epochs are at ``N_e = EPOCH_START + e * EPOCH_PERIOD`` for
``e = 0, 1, ...``. Both values must be even and the period at least 40,920
(1 ms), or the write is refused. Setting ``EPOCH_EN`` starts the trackers at
``e = 0``. Clearing it stops them, and setting it again restarts them at
``e = 0``, so new values take effect on the next enable.

Each band has a tracker that shows the index and number of its next epoch to
the correlator (``l1_epoch_index = N_e >> 1``, ``l5_epoch_index = N_e``). A
tracker moves to the next epoch in the cycle after its stream carries that
index. If its stream is already past the epoch, which happens when the start
lies in the past, it moves one period per cycle until it is ahead, and the
epochs passed this way are skipped. ``epoch_enable`` is high while the trackers
run.

When the L1 stream carries the epoch's index, ``epoch_valid`` pulses once with
``epoch_data``:

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``CPG_EPOCH_NUMBER``
     - ``e``
   * - ``CPG_EPOCH_COUNT``
     - ``N_e``
   * - ``CPG_EPOCH_SEC``, ``CPG_EPOCH_SUB``
     - ``T(N_e)``
   * - ``CPG_EPOCH_FLAGS``
     - bit 0 time valid at ``N_e``, bit 1 first epoch since the tracker
       started, bit 2 epochs were skipped since the previous report
   * - ``CPG_EPOCH_MIT``
     - zero, because the mitigation flags follow on reports of their own
       (below)

Mitigation flags
----------------

Every epoch gets four mitigation flags per band, which tell software whether
the samples around the epoch were blanked, notched or overloaded. The front
end sends a summary with the last count of every block of each band
(``BLANKED``, ``NOTCH0``, ``NOTCH1`` and ``OVERLOAD``, as the mitigation
document defines them), and we gather these summaries per epoch. The flags
therefore cover whole blocks of 2,048 counts on L1 and 1,024 counts on L5,
not single samples.

Each summary goes to one epoch at most, the first epoch reported in its block
or after it. The flags of an epoch are the OR of the summaries of every block
after the block of the previous reported epoch, up to and including the block
that holds ``N_e``. With an epoch period of 40,960 counts, for example, an
epoch at count 61,440 (L1 block 30) gathers the L1 blocks 11 to 30 when the
previous epoch was at 20,480 (block 10), and a summary of block 31 goes to the
next epoch.

The gathering starts again whenever the trackers start. Summaries that arrive
while ``EPOCH_EN`` is clear are dropped, except the summary of the block of an
epoch that was reported and still waits for it. The first epoch after
``EPOCH_EN`` is set therefore gathers from the block of the first count that
arrives once the bit is set, and a ``TIME_CTRL`` write takes effect in the
cycle after its request. Epochs skipped by a catch-up are not reported, so
their blocks go to the next reported epoch.

A time break drops every summary gathered so far, together with the flags of
an epoch that still waits for its block (``cpg_meas`` drops that epoch's
record anyway). The first epoch after the break gathers from the block that
holds the restart count. An epoch reported in the cycle of ``time_break`` gets
no flags, because no record is opened for it.

When ``EPOCH_EN`` is set again inside the block of an epoch that still waits,
the first new epoch can lie in that same block. The block then belongs to the
earlier epoch, and the new epoch reports zero flags for that band.

The summary of the block that holds ``N_e`` arrives only when the block ends,
which is after ``epoch_valid`` unless ``N_e`` lies near the end of the block.
We don't hold back ``epoch_valid`` for it, because the L5 lanes can hand over
their snapshots of an epoch long before its L1 block ends. The flags follow
instead on one report per band, which ``cpg_meas`` merges into the epoch's
record before it writes it.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``l1_summary_valid``, ``l1_summary``
     - in
     - L1 block summary, with ``count_valid`` of the block's last count,
       bits as ``CPG_MIT_SUM_*``
   * - ``l5_summary_valid``, ``l5_summary``
     - in
     - the same for L5, not used in the L1 build
   * - ``l1_mit_valid``
     - out
     - one pulse per L1 report
   * - ``l1_mit_number``
     - out
     - number ``e`` of the epoch the report belongs to
   * - ``l1_mit_flags``
     - out
     - the gathered flags, bits as ``CPG_MIT_SUM_*``
   * - ``l5_mit_valid``, ``l5_mit_number``, ``l5_mit_flags``
     - out
     - the same for L5, never pulsed in the L1 build

Every epoch reported with ``epoch_valid`` gets exactly one report per band,
unless a time break comes before its block has ended. A report comes two
cycles after the summary of the epoch's block, or in the cycle after
``epoch_valid`` when that summary has already arrived or the epoch shares the
block of a waiting epoch. So a report never comes before its epoch, and the
reports of one band follow epoch order except in the shared block.

Time break
----------

An ``fe_restart`` from ``cpg_fe`` means the count has started again after an fe
reset. In the next cycle ``time_break`` pulses for one cycle to every unit,
``BREAK`` is set in ``TIME_STATUS`` and the ``TIME_BREAK`` interrupt pulses.
Receiver time becomes invalid, a pending change, any PPS target and the
mitigation flags gathered so far are dropped, and the epoch trackers restart
at ``e = 0`` on the new count. Software must set time again.

PPS
---

The pulse for second ``K`` belongs at the first count ``N`` with
``T(N) >= K`` seconds. A second copy of the time integrator runs ahead of the
live count, never more than 4,080 counts, and finds each such count. Because an
accepted change is always at least 4,096 counts ahead, the look-ahead copy
already knows every change before the pulse. The target is handed to the fe
side (see the front end document), which raises ``pps`` at that sample and
reports back, and the next second is not looked for until then.

The rules for pulses are:

* between sets, seconds fire in increasing order and never twice;
* a set fires nothing, and the next pulse is for the second after the one
  that was set;
* a backward step fires nothing, and seconds already fired are not fired again
  when ``T`` reaches them a second time;
* a forward step that crosses one or more seconds fires once, at the step
  count, for the last second crossed, with the number of seconds skipped.

A pulse is reported in ``PPS_*`` when the fe side has fired it, with its
second, count, residual ``T(N_pps) - K`` (in samples with 32 fraction bits),
the seconds skipped and the late flag, and the ``PPS`` interrupt pulses.
The report registers are not reset, so they hold no defined value until the
first report after a reset, and software reads them only after a ``PPS``
interrupt.
``PPS_EN`` gates the pulses. With it clear no pulse is handed to the fe side,
so none is fired or reported and the ``PPS`` interrupt stays quiet, but
seconds are still tracked. The first pulse after ``PPS_EN`` is set again is
for the next second that ``T`` reaches. The look-ahead may already have found
that second while ``PPS_EN`` was clear. It is then kept and handed to the fe
side when ``PPS_EN`` is set, provided the live count one cycle earlier was
still below the second's count. A set and a restart drop it. When ``PPS_EN``
is set only a few counts before the second, the target can reach the fe side
after its count, and the pulse fires late with the late flag, as for any late
target. A pulse already handed to the fe side when ``PPS_EN`` is cleared still
fires and is reported.

The live count of a cycle is the last count that arrived on ``count`` before
that cycle, and a ``TIME_CTRL`` write takes effect in the cycle after its
request. So a kept second is handed over when the write request that sets
``PPS_EN`` comes in the same cycle as the second's count or earlier. With the
count one cycle ahead of the write request, the second is not fired.

A kept second needs no separate drop once the live count has reached it. The
live count only grows until a restart, so the condition above can't hold for
that second again, and the next second found, a set or a restart replaces it.

Events
------

An event tag from the fe side carries the count of the sample at which the
input was first seen high. A third integrator runs 64 counts behind the live
count, so it reaches every tag's count after the tag has arrived. The tag then
gets ``T`` at its count and becomes visible in ``EVENT_*``, and the ``EVENT``
interrupt pulses. Eight tags are kept. A tag that finds the FIFO full is lost
and sets ``EVENT_OVERFLOW``. A tag from before a time break, or one whose count
is already behind the trailing integrator, is completed with the time-valid
flag clear.

Reset rules
-----------

``rst_n`` clears everything in the unit: time becomes invalid, epochs stop,
pending changes, PPS targets and event tags are dropped. The first count after
the reset is taken as it comes and is not a time break. The register port
answers from the first cycle after the reset.

Registers
---------

The time region starts at ``0x0100``. Reads take one cycle. An unmapped
offset, a write to a read-only register and a write with an invalid value
answer with an error and change nothing. Registers marked with a snapshot are
taken when their low word (``COUNT_LO``, ``EPOCH_NEXT_LO``, ``PPS_COUNT_LO``)
is read, so a low word read first gives a consistent set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x00``
     - ``TIME_CTRL``
     - RW
     - bit 0 ``EPOCH_EN``, bit 1 ``PPS_EN``
   * - ``0x04``
     - ``TIME_STATUS``
     - RW
     - bit 0 ``BREAK`` (W1C), bit 1 ``VALID``, bit 2 ``PENDING``, bit 3
       ``REFUSED`` (W1C), bit 4 ``EVENT_OVERFLOW`` (W1C), bit 5 ``PPS_LATE``
       (W1C)
   * - ``0x08``, ``0x0C``
     - ``EPOCH_START_LO``, ``_HI``
     - RW
     - first epoch count, even
   * - ``0x10``
     - ``EPOCH_PERIOD``
     - RW
     - epoch period in counts, even, at least 40,920 (reset value)
   * - ``0x14``
     - ``EPOCH_NUMBER``
     - RO
     - number of the next L1 epoch
   * - ``0x18``, ``0x1C``
     - ``EPOCH_NEXT_LO``, ``_HI``
     - RO
     - count of the next L1 epoch (high word snapshot)
   * - ``0x20``, ``0x24``
     - ``COUNT_LO``, ``_HI``
     - RO
     - live count (snapshot of the high word and of ``T``)
   * - ``0x28``
     - ``TIME_SEC``
     - RO
     - ``T`` at the snapshot count, seconds
   * - ``0x2C``
     - ``TIME_FRAC``
     - RO
     - ``T``, sample fraction (2^-32)
   * - ``0x30``
     - ``TIME_SAMPLES``
     - RO
     - ``T``, whole samples of the second
   * - ``0x34``
     - ``TIME_RATE``
     - RO
     - current ``RATE``
   * - ``0x40``, ``0x44``
     - ``CHANGE_COUNT_LO``, ``_HI``
     - RW
     - ``Nc``
   * - ``0x48``
     - ``CHANGE_SEC``
     - RW
     - seconds of the set value or step
   * - ``0x4C``
     - ``CHANGE_FRAC``
     - RW
     - sample fraction (2^-32)
   * - ``0x50``
     - ``CHANGE_SAMPLES``
     - RW
     - whole samples, below 40,920,000
   * - ``0x54``
     - ``CHANGE_RATE``
     - RW
     - new ``RATE``
   * - ``0x58``
     - ``CHANGE_CMD``
     - WO
     - 1 set, 2 steer; other values answer SLVERR and change nothing; reads as 0
   * - ``0x60``
     - ``PPS_WIDTH``
     - RW
     - pulse width in ``fe_clk`` cycles, 4,092,000 (100 ms) after reset; 0
       gives no pulse on the pin
   * - ``0x64``
     - ``PPS_SEC``
     - RO
     - second of the last pulse
   * - ``0x68``, ``0x6C``
     - ``PPS_COUNT_LO``, ``_HI``
     - RO
     - its count (high word snapshot)
   * - ``0x70``, ``0x74``
     - ``PPS_FRAC``, ``PPS_SAMPLES``
     - RO
     - its residual ``T(N_pps) - K``
   * - ``0x78``
     - ``PPS_SKIPPED``
     - RO
     - seconds skipped by a forward step
   * - ``0x7C``
     - ``PPS_FLAGS``
     - RO
     - bit 0 the pulse was late
   * - ``0x80``
     - ``EVENT_STATUS``
     - RO
     - bits 3:0 tags ready, bit 8 overflow
   * - ``0x84``, ``0x88``
     - ``EVENT_COUNT_LO``, ``_HI``
     - RO
     - count of the oldest ready tag
   * - ``0x8C``, ``0x90``, ``0x94``
     - ``EVENT_SEC``, ``_FRAC``, ``_SAMPLES``
     - RO
     - ``T`` at that count
   * - ``0x98``
     - ``EVENT_FLAGS``
     - RO
     - bit 0 time valid
   * - ``0x9C``
     - ``EVENT_POP``
     - WO
     - any write removes the oldest ready tag; reads as 0

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Pulses when
   * - ``TIME_BREAK``
     - a time break occurs
   * - ``PPS``
     - a pulse has been fired and reported
   * - ``EVENT``
     - a tag has been completed
   * - ``STEER``
     - a change is refused or takes effect

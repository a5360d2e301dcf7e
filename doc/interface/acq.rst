Acquisition
===========

The block has two search slots. Slot ``s`` is target ``NUM_CH + s`` (24 or 25
in the L1 build, 36 or 37 in the L1/L5 build), so it has its own prediction
ring, assistance ring, code slots and target configuration. Both slots search
L1 in the L1 build. In the L1/L5 build slot 0 can search L1 or L5 and slot 1
searches L1.

A search covers 512 code hypotheses at half-chip spacing, 16 Doppler bins and 4
Doppler-rate hypotheses, a cell for each, over ``M`` non-coherent blocks of
``N`` milliseconds. ``cpg_acqmf`` holds the slot registers, the two front ends
that wipe the predicted Doppler and decimate the tracking stream, the two
replica generators and a 32-lane matched filter shared by both slots, which
forms one complex partial sum per millisecond and hypothesis. ``cpg_acqpost``
turns the partial sums into coherent cells (dechirp and DFT), adds their power
into non-coherent cells, and at the end writes a result record, optionally the
map of all cells, and keeps the last four records of each slot for the
handover engine.

The rules below define every number the block produces, and the bit-exact
reference model follows them. All arithmetic is two's
complement, ``>>>`` is an arithmetic (flooring) right shift, ``>>`` a logical
one, and ``sat16(x)`` clamps ``x`` to -32,768 to 32,767.

Search parameters
-----------------

The parameters come from the slot's registers (see "Registers of cpg_acqmf")
and are copied when the search is started, so software may write the next
search's values while a search runs.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Field
     - Meaning
   * - ``S``
     - ``START_BLOCK``
     - block of the slot's band at which the search starts (``m_S = 1024 S``)
   * - ``N``
     - ``COH_LOG2``
     - coherent block length in ms, ``2^COH_LOG2``, 8 to 128 (field values
       below 3 are taken as 3, above 7 as 7)
   * - ``M``
     - ``NONCOH``
     - number of non-coherent blocks, ``NONCOH + 1``, 1 to 64
   * - ``B``
     - ``BIN_SPACING``
     - unsigned 32 bits, bin spacing in 2^-48 cycle per tracking sample
   * - ``RS``
     - ``RATE_STEP``
     - signed 32 bits, rate hypothesis step in 2^-72 cycle per tracking
       sample squared (the unit of ``R``)
   * - ``F_o``, ``R_o``
     - ``FREQ``, ``RATE``
     - offset part of the carrier NCO at ``S``, in the NCO formats
   * - ``C_S``
     - ``CODE_*``
     - code phase at ``S``: period count, chip index, 40-bit fraction and
       secondary index
   * - ``Ps``, ``phi``
     - ``SYM_LEN``, ``SYM_PHASE``
     - assistance symbol length in code periods (0 is taken as 1) and the
       position of the period at ``S`` in its symbol
   * - ``FS``, ``MS``
     - ``FE_SHIFT``, ``MF_SHIFT``
     - requantization shift of the front end, scaling shift of the matched
       filter

Each band has its own constants. A millisecond is ``Q`` tracking samples,
decimation keeps one sample in ``D``, and a millisecond holds ``L = Q / D``
decimated samples (two per chip at the nominal code rate).

.. list-table::
   :header-rows: 1

   * - Band
     - ``Q``
     - ``D``
     - ``L``
   * - L1
     - 20,460
     - 10
     - 2,046
   * - L5
     - 40,920
     - 2
     - 20,460

Slot NCO
--------

The slot's carrier and code NCOs follow the NCO rules of this document at every
tracking sample ``m >= m_S`` of the slot's band. The state at ``m_S`` is:

* ``P = 0``, ``F_o`` and ``R_o`` from the registers, ``G_dll = 0``;
* ``F_p``, ``R_p``, ``J`` and ``G_seg`` from the first segment of the slot's
  prediction ring, whatever its ``START``. Software must give that segment the
  values that hold at ``m_S``. No block-start step 1 is applied at ``m_S``;
* ``G`` computed as in step 3 of the NCO rules, with ``G_nom`` and ``K_aid``
  from the slot's target configuration;
* ``C`` and the secondary index from the ``CODE_*`` registers, moved back by
  ``floor(G / 2)`` (see "Replica").

Every later segment switches at its own ``START`` (``START >> 1`` on L1). A
segment whose switch lies before the block in which the slot first holds it is
applied at that block's start and sets ``SEG_LATE`` in the slot status. The
code length ``Lc``, the secondary length and BOC come from the target
configuration. The slot's ``BAND`` register chooses the stream and must agree
with the target configuration.

Front end
---------

Decimated sample ``j`` (``j = 0, 1, ...``) is made from the tracking samples
``m = m_S + D j + i``, ``i = 0 .. D - 1``. Each one is wiped with the carrier
table of the NCO rules, with ``k = P(m)[63:58]``, and the wiped values are
summed::

  X_j = sum over i of (I(m) cos_k + Q(m) sin_k)
  Y_j = sum over i of (Q(m) cos_k - I(m) sin_k)

``I`` and ``Q`` are the tracking stream's values (L1 pair sums, L5 levels).
Each sum is requantized to a 4-bit code ``c = clamp(X_j >>> FS, -8, 7)``, which
stands for the odd level ``x = 2c + 1`` (-15 to +15). The complex sample is
``x_j = xI_j + i xQ_j``.

Replica
-------

Replica value ``r_j`` belongs to decimated sample ``j`` and is taken from the
slot's code state at the tracking sample in the middle of its window,
``m = m_S + D j + D / 2``. With period count ``p``, chip index ``ch`` and
fraction ``f`` at that sample::

  r_j = c[ch] * sub * sec * a

``c[ch]`` is +1 for a chip bit 0 and -1 for a 1. ``sub`` is -1 for a BOC target
when ``f >= 2^39`` and +1 otherwise. ``sec`` is the secondary chip of the
period, with the index kept as in the NCO rules (+1 when the secondary length
is 0). ``a`` is the assistance sign when ``ASSIST_EN`` is set and +1 otherwise.
``r_j = 0`` for ``j < 0``.

The slot's code NCO starts half a code step early, at ``C_S - floor(G / 2)``,
so that ``r_j`` is the code at the centre of its window. A window of ``D``
samples is centred half a sample before its middle sample, and without the
offset the hypotheses of an L5 search would sit an eighth of a chip away from
their nominal delay ``h D``. When the subtraction borrows from chip 0, the start
lies in the previous code period: the period count and the secondary index
are one lower, and the first step crosses the code epoch into ``C_S``. The
first replica value is taken at or after ``C_S``, so no replica value ever
comes from the earlier period. The result record still reports ``C_S``.

Assistance uses the word format of the tracking loop's assistance (128 symbols
per 128-bit word, symbol ``i`` of a word at bit ``i``, 1 for a sign of -1),
read from ring ``CPG_RING_ASSIST_BASE + NUM_CH + s`` from its head. Symbol ``q``
covers the periods with ``e`` code epochs since ``m_S`` (``e = p - C_S.period``)
where ``q = (phi + e) div Ps``. The ring must hold the stream from symbol 0 when
the search is started. Because the sign changes at the replica's own code
epochs, every hypothesis sees the data transitions at its own delay.

Matched filter
--------------

Partial sum ``g`` (``g = 0 .. M N - 1``) covers decimated samples ``gL`` to
``gL + L - 1``, which is one millisecond. For hypothesis ``h`` (0 to 511) the
matched filter forms::

  A_g[h] = sum for j = gL .. gL + L - 1 of x_j * r_(j - h)

so hypothesis ``h`` is the replica delayed by ``h`` decimated samples
(``h D`` tracking samples, close to ``h`` half chips). Real and imaginary
parts are scaled and saturated separately::

  PS_g[h] = sat16((A + 2^(MS - 1)) >>> MS)     for MS > 0
  PS_g[h] = sat16(A)                          for MS = 0

Each part that is clamped counts one matched-filter saturation.

Dechirp and DFT
---------------

The bin and rate steps are turned into per-millisecond units once per search::

  u   = B * Q                       2^-48 cycle per ms
  rho = (RS * Q^2) >>> 24           2^-48 cycle per ms squared

Partial sum ``g = b N + k`` (block ``b``, position ``k``) is rotated for rate
hypothesis ``r`` (0 to 3) and bin ``d`` (0 to 15) by the phase::

  phase = ((d - 8) * u * k + (r - 2) * rho * g (g + 1) / 2) mod 2^48

in 2^-48 cycle, so the bin frequencies are ``(d - 8) B`` and the rates
``(r - 2) RS`` in NCO units, and the dechirp time counts from ``m_S`` across
all blocks. The twiddle index is ``t = ((phase + 2^37) >> 38) mod 1024`` and
the table holds::

  c_t = round(16384 cos(2 pi t / 1024)),  s_t = round(16384 sin(2 pi t / 1024))

with halves rounded away from zero. The rotated partial sum is::

  V_I = (PS_I c_t + PS_Q s_t + 2^13) >>> 14
  V_Q = (PS_Q c_t - PS_I s_t + 2^13) >>> 14

Coherent and non-coherent cells
-------------------------------

Cell ``(h, r, d)`` has a coherent value ``Z`` (16-bit I and Q) and a
non-coherent value ``U`` (32 bits, unsigned). For ``k = 0`` a cell takes
``Z = sat16(V)``, and for ``k > 0`` it takes ``Z = sat16(Z + V)``, part by
part. Every clamped part counts one cell saturation.

At ``k = N - 1`` the power of each cell is ``p = (Z_I^2 + Z_Q^2) >> 6``. The
non-coherent cell ``h`` collects the power of coherent cell ``h - delta`` of
the same rate and bin, where ``delta(r, d, b)`` is the code drift since ``m_S``
implied by the bin and rate at the middle of block ``b``, in hypotheses::

  Df  = (u * K_aid) >>> 53               2^-32 hypothesis per ms
  Dr  = (rho * K_aid) >>> 53             2^-32 hypothesis per ms squared
  t_b = b N + N / 2                      ms
  delta = ((d - 8) * Df * t_b + (r - 2) * Dr * t_b^2 / 2 + 2^31) >>> 32

The products are in 2^-86 chip (2^-48 cycle times ``K_aid`` in 2^-38 chip per
cycle), and a hypothesis counts as half a chip, so the shift of 53 leaves
2^-32 hypothesis. ``Df`` and ``Dr`` keep the low 32 bits of the shifted
product as a signed value.

A positive residual frequency makes the signal's code run ahead of the replica,
so its peak moves to lower ``h`` and ``delta`` is positive. A cell whose source
``h - delta`` lies outside 0 to 511 gets no power from that block. At
``b = 0`` each non-coherent cell is set to its power (or 0), and afterwards
``U = min(U + p, 2^32 - 1)``, which counts one cell saturation when it clamps.
A non-coherent cell therefore stays on one hypothesis at ``S`` across all
blocks.

Noise floor and peaks
---------------------

After block ``M - 1`` the cells are scanned once in map order (below). The
noise floor is the mean of all 32,768 cells, ``(sum of U) >> 15``. The peak
list holds the eight largest cells in decreasing power. It starts with eight
entries of power 0 and index 0, and a cell enters only when its power is
strictly above the eighth entry's, below every entry of equal or higher power,
so of two equal cells the one scanned first ranks higher. The acquisition
statistic of a search is the first peak's power over the noise floor.

Map layout
----------

The map is the array of non-coherent cells, four cells per 16-byte beat.
Beat ``a = (16 r + d) * 128 + (h >> 2)`` holds cells ``h`` to ``h + 3`` (with
``h`` a multiple of 4) of rate ``r`` and bin ``d``, cell ``h + i`` in bytes
``4i`` to ``4i + 3``. The whole map is 8,192 beats (128 KiB), and the scan of
"Noise floor and peaks" goes through beats in increasing ``a`` and cells in
increasing ``i``.

Timing and buffers
------------------

The front end takes the slot's band stream from the sample at ``m_S``. It
accepts a tracking sample in any cycle. The slot's NCO runs up to 128 samples
ahead of the stream and halts for about 47 cycles at every block start and
segment switch, so it keeps up with seven samples in eight cycles. That is far
above the stream's rate in the core (one L1 sample in 17.6 cycles, one L5
sample in 8.8 cycles). Decimated samples are kept for two milliseconds, and
replica values for two milliseconds and 512 more, so that hypotheses can reach
back into the previous millisecond.

The matched filter runs one pass at a time. A pass takes one millisecond of one
slot and broadcasts two decimated samples per cycle to all 32 lanes. Lane
``l`` of pass ``n`` forms hypothesis ``32 n + l``, so 16 passes of ``L / 2``
cycles each make all 512 partial sums of a millisecond. Passes follow each
other without a gap and go round-robin between slots with work. An L5 and an
L1 search together need 16 (10,230 + 1,023) = 180,048 cycles per millisecond,
half the 360,000 cycles of a millisecond at 360 MHz.

``cpg_acqpost`` keeps four cells in each 128-bit word of the coherent and
non-coherent RAMs of a slot (8,192 words each) and needs one read and one
write per word and partial sum, 16,384 cycles per millisecond of a slot
(4.6 %). The matched filter starts a millisecond only when ``cpg_acqpost`` has
a free partial-sum buffer for it. When the first sample of a millisecond finds
its buffer still in use by the matched filter, or the stream outruns the slot's
NCO, the search ends with DATA_LOST and ``OVERRUN`` is set in the slot status.
At the nominal rates this never happens.

Searches
--------

Writing ``START`` to an idle slot's ``CTRL`` starts a search. The slot raises
its ``slot_enable`` so that ``cpg_pred`` fetches its segments, and it fetches
its target configuration, the first segment, the first code words and, with
``ASSIST_EN``, the first assistance words (arming). The search runs from the
first sample of block ``S``. It is refused, with status REFUSED_LATE (4) and the
SEARCH_ERROR interrupt, when the slot's band stream has already reached
``m_S`` at the command or reaches it before arming is done. A refused search
writes no record. ``START`` to a busy slot is ignored.

After ``M N`` milliseconds of samples the slot stops sampling, and when the
last partial sum has been processed ``cpg_acqpost`` scans the cells, writes the
map to ring ``CPG_RING_ACQ_MAP0 + s`` if ``MAP_EN`` is set, then writes the
result record to ring ``CPG_RING_ACQ_RESULT`` and frees the slot. A full or
disabled map ring drops the map (``MAP`` flag clear in the record). A full or
disabled result ring makes the record wait, and the slot stays busy until the
ring takes it. SEARCH_DONE pulses when the record has been written, and
ACQ_SAT pulses at the first saturation of a search in each of the two units.

A search ends early, with a record holding the status code and no peaks (and
no map), when

.. list-table::
   :header-rows: 1

   * - Case
     - Status
   * - a sample of the slot's band is flagged missing, or the stream skips an
       index, while the search takes samples
     - DATA_LOST (1)
   * - the assistance word of a period the replica needs has not arrived
     - ASSIST_UNDERRUN (2)
   * - a buffer overrun (see above)
     - DATA_LOST (1)
   * - a time break
     - TIME_BREAK (5)

and SEARCH_ERROR pulses. When a time break and a missing or skipped sample come
together, the status is TIME_BREAK. Writing ``ABORT`` to a busy slot ends its search
with status ABORTED (3) and no SEARCH_ERROR. An aborted search writes nothing.
Its front end stops at once, a matched-filter pass of the slot in flight runs
out and is dropped, and the slot is free only when nothing of the search is
left in either unit. Once the last partial sum has been processed, an abort or
an error no longer ends the search, which goes on to its record. The status
codes are OK (0), DATA_LOST (1), ASSIST_UNDERRUN (2), ABORTED (3),
REFUSED_LATE (4) and TIME_BREAK (5), and aborts, errors and refusals show in
the slot's ``STATUS``.

Floating-point detector
-----------------------

The acquisition target is measured against a floating-point detector that runs
on the band samples the block takes (4-bit codes at 40.92 Msps). It wipes every
band sample with the exact phase of the slot's carrier NCO (``P`` with all 64
bits, an L1 pair's samples at ``P - F/4`` and ``P + F/4``), sums the same
windows of two samples per chip, and correlates with the code at each window's
centre. Dechirp, DFT and non-coherent sums use exact phases and the same
hypotheses, bins, rates, ``N``, ``M`` and code drift, in double precision
without scaling or saturation. Its statistic is the largest non-coherent cell
over the mean of all cells. The block's statistic, the first peak's power
over the noise floor, must stay within 1.0 dB of it.

Result record
-------------

The record is 128 bytes (8 beats). Word ``w`` is bytes ``4w`` to ``4w + 3`` and
words 0 to 19 are the seed head.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - result number [15:0], status [19:16], slot [20], band [21], ``MAP``
       (map written) [22], ``SEG_LATE`` [23], ``COH_LOG2`` [26:24], as used (3 to 7),
       ``ASSIST_EN`` [27]
   * - 1
     - ``S``
   * - 2
     - ``NONCOH`` [5:0], ``MF_SHIFT`` [11:8], ``FE_SHIFT`` [15:12], secondary
       index at ``S`` [26:16]
   * - 3
     - noise floor
   * - 4, 5
     - ``B``, ``RS``
   * - 6
     - matched-filter saturations [15:0], cell saturations [31:16], each
       clamped at 65,535
   * - 7, 8
     - ``F_o`` at ``S`` (low, high word)
   * - 9, 10
     - ``R_o`` at ``S``
   * - 11, 12
     - ``F_p`` at ``S``
   * - 13, 14
     - ``R_p`` at ``S``
   * - 15, 16
     - ``J`` and ``G_seg`` at ``S``
   * - 17
     - code fraction at ``S`` [31:0]
   * - 18
     - code fraction [39:32] in [7:0], chip index in [21:8]
   * - 19
     - code period count at ``S``
   * - 20 to 27
     - power of peaks 0 to 7
   * - 28 to 31
     - peak index fields, peak ``2i`` in bits 15:0 and ``2i + 1`` in bits
       31:16 of word ``28 + i``. A field holds hypothesis [8:0], bin [12:9]
       and rate [14:13].

Result numbers count every record of either slot from 0 after reset, modulo
2^16. A record of an early end has its status code, a noise floor of 0 and
eight zero peaks.

Result table and handover
-------------------------

``cpg_acqpost`` keeps the last four records of each slot. A new record of a
slot replaces its oldest, whatever its status. The handover engine asks for a
result number and a peak index on ``ho_req_*``, and gets ``ho_rsp_ok`` and the
1024-bit seed on ``ho_rsp_*``. ``ho_rsp_ok`` is 1 when the table holds a record
of that number with status OK, and then the seed is:

.. list-table::
   :header-rows: 1

   * - Seed bits
     - Contents
   * - 639:0
     - words 0 to 19 of the record
   * - 671:640
     - power of the peak
   * - 703:672
     - index field of the peak in bits 15:0 and the peak index (0 to 7) in
       bits 18:16
   * - 1023:704
     - 0

Otherwise ``ho_rsp_ok`` is 0 and the seed is 0. Requests are taken one at a
time and answered about ten cycles later.

For peak ``(h, d, r)`` the channel state at ``S`` is the slot's state with the
replica delayed by ``h D`` tracking samples, ``F_o + ((d - 8) B << 16)`` and
``R_o + (r - 2) RS`` in the offset part.

Registers of cpg_acqmf
----------------------

Slot ``s`` has 16 words at ``0x0800 + 0x40 s``. Writes to the configuration
words take effect at the next ``START``. Offsets not listed, and writes to
read-only words, answer SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x00``
     - ``CTRL``
     - W
     - ``START`` [0], ``ABORT`` [1] (reads 0)
   * - ``0x04``
     - ``STATUS``
     - RO
     - state [2:0], last status code [7:4], ``REFUSED`` [8], ``OVERRUN`` [9],
       ``SEG_LATE`` [10], partial sums done in the current search [31:16]
   * - ``0x08``
     - ``CONFIG``
     - RW
     - ``BAND`` [0], ``ASSIST_EN`` [1], ``MAP_EN`` [2], ``COH_LOG2`` [6:4],
       ``NONCOH`` [13:8], ``MF_SHIFT`` [19:16], ``FE_SHIFT`` [27:24]
   * - ``0x0C``
     - ``START_BLOCK``
     - RW
     - ``S``
   * - ``0x10``
     - ``BIN_SPACING``
     - RW
     - ``B``
   * - ``0x14``
     - ``RATE_STEP``
     - RW
     - ``RS``
   * - ``0x18``, ``0x1C``
     - ``FREQ_LO``, ``FREQ_HI``
     - RW
     - ``F_o``
   * - ``0x20``, ``0x24``
     - ``RATE_LO``, ``RATE_HI``
     - RW
     - ``R_o``
   * - ``0x28``
     - ``CODE_FRAC``
     - RW
     - code fraction [31:0]
   * - ``0x2C``
     - ``CODE_CHIP``
     - RW
     - fraction [39:32] in [7:0], chip index in [29:16]
   * - ``0x30``
     - ``CODE_PERIOD``
     - RW
     - period count
   * - ``0x34``
     - ``CODE_SEC``
     - RW
     - secondary index [10:0], ``SYM_LEN`` [20:16], ``SYM_PHASE`` [28:24]
   * - ``0x38``
     - ``SAT_MF``
     - RO
     - matched-filter saturations of the current or last search
   * - ``0x3C``
     - ``SAT_CELL``
     - RO
     - cell saturations of the current or last search

``BAND`` reads 0 and is taken as L1 on slot 1 and in the L1 build. The states
are idle (0), arming (1), waiting for ``S`` (2), sampling (3), finishing (4)
and stopping (5). The shared words follow the slots:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x80``
     - ``MF_BUSY``
     - RO
     - cycles in which the matched filter ran a pass, wrapping
   * - ``0x84``
     - ``MF_PASSES``
     - RO
     - passes run, wrapping

Registers of cpg_acqpost
------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - ``0x900``
     - ``RESULT_NEXT``
     - RO
     - number of the next record [15:0]
   * - ``0x904``, ``0x908``
     - ``LAST0``, ``LAST1``
     - RO
     - last record of slot 0 or 1: number [15:0], status [19:16], written
       [31]
   * - ``0x90C``, ``0x910``
     - ``FLOOR0``, ``FLOOR1``
     - RO
     - noise floor of that record
   * - ``0x920`` to ``0x93C``
     - ``TABLE0`` to ``TABLE7``
     - RO
     - table entry ``e`` (slot ``e >> 2``): number [15:0], status [19:16],
       held [31]
   * - ``0x940``
     - ``VIEW``
     - RW
     - table entry shown in the view words [2:0]
   * - ``0x980`` to ``0x9FC``
     - ``VIEW0`` to ``VIEW31``
     - RO
     - record words 0 to 31 of that entry

The peak list of a record is read back through the view words 20 to 31.
Offsets not listed, and writes to read-only words, answer SLVERR.

Pulse blanking and notch filtering
==================================

Each band has one mitigation chain in ``cpg_fe``: a pulse blanker, two
adaptive notch stages in series and a requantizer back to the 4-bit code. The
chain sits on the core side after the gap fill, so it sees every count of the
band in order, each with its flags, and every consumer of the count (the
tracking streams, the statistics, the count, block marks and restart that
``cpg_time`` and ``cpg_corr`` take) takes it at the chain's output. It works at
the band rate, 40.92 Msps on both bands, before the L1 pair sums. With every
stage off the chain passes each code through unchanged, and that is its reset
state.

Everything here runs on ``clk`` and is reset by ``rst_n``. Configuration and
status live in the core domain, and no crossing is added.

Sample flow
-----------

The gap fill hands the chain one count at a time. A count is *present* on a
band when its sample arrived with ``valid`` high, and *missing* otherwise (a
sample sent with ``valid`` low, or a count filled for a gap). The chain needs
at most six core cycles for a count that is present on some band and one cycle
for a count missing on every band. The crossing FIFO absorbs the difference,
and at the nominal clocks it never fills. The pace does not depend on the
configuration, so the latency is the same with every stage off.

The chain keeps every count once, in order, with its restart flag and its gap
and missing flags. The blanker holds the band samples in a delay line of
exactly 15 counts: a count leaves the blanker when the fifteenth count after
it enters, so the output count is the input count less 15. The notch stages and
the requantizer then add a fixed number of core cycles. Samples still in the
delay line wait for later counts, which always come while capture runs.

Every stage works on levels. A code ``c`` stands for the level ``2c + 1``. A
*blanked* sample leaves the chain with a ``BLANKED`` flag and no code. The
stream builder takes it as level 0 into the L5 sample and into the L1 pair
sum, so it is correlated as zero, keeps its count and leaves its block valid.
A blanked half still counts as present for the L1 ``ok`` bit.

The chain's block is the band's tracking block: 2,048 counts on L1 (1,024
tracking samples of two counts each) and 1,024 counts on L5, aligned to the
count. A count ``N`` is a *block start* of L1 when ``N mod 2048 = 0`` and of L5
when ``N mod 1024 = 0``, and the block number is ``N >> 11`` (L1) or
``N >> 10`` (L5), taken modulo 2^32. Block starts depend on the count alone,
present or not.

Arithmetic
----------

All arithmetic is two's complement integer arithmetic, exact as written. The
rounding shift used throughout is

    ``rnd(v, s) = floor((v + 2^(s-1)) / 2^s)`` for ``s >= 1``, and
    ``rnd(v, 0) = v``

``sat(v, W)`` clamps ``v`` to the range of a ``W``-bit signed value. A
complex value ``a`` has parts ``a.re`` and ``a.im``, and every operation on it
is done part by part unless a product is written.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width and scale
   * - stage input and output ``x``, ``y``
     - 16-bit signed parts, 8 fraction bits (LSB 2^-8 of a level)
   * - internal value ``d``
     - 24-bit signed parts, 8 fraction bits
   * - zero ``z``
     - 24-bit signed parts, 22 fraction bits (``z = 1`` is 2^22)
   * - programmed ``z`` (initial or fixed)
     - 16-bit signed parts, 14 fraction bits, taken as ``z = zp * 2^8``
   * - ``|z|^2``
     - ``z.re^2 + z.im^2``, 2^-44 units, at most 2^44
   * - requantizer gain ``g``
     - 12-bit unsigned, 8 fraction bits (unity is 256)

Pulse blanker
-------------

The blanker detects on the raw levels. A present sample with
``I^2 + Q^2 >= THRESHOLD`` (levels, so 2 to 450) is a *pulse sample*. While
the blanker is enabled it keeps a window state (closed, open or hold) and the
counters ``post``, ``run`` and ``release``. Every present sample that enters is
handled once, in order, by the first rule that applies:

1. Hold: the sample is not blanked. ``release`` becomes 0 if the sample is a
   pulse sample and grows by one otherwise. When it is then at least ``RELEASE`` the
   state becomes closed.
2. Open with ``run`` at least ``MAX_RUN``: the window is closed by force. The sample is not
   blanked, it carries the overload mark, the state becomes hold with
   ``release = 0``, the overload counter grows and the overload interrupt
   pulses. The sample is a barrier (below).
3. Open and a pulse sample: the sample is blanked, ``post = POST``, ``run``
   grows by one.
4. Open, not a pulse sample, ``post > 0``: the sample is blanked, ``post``
   drops by one, ``run`` grows by one.
5. Open, not a pulse sample, ``post = 0``: the window closes and the sample is
   not blanked.
6. Closed and a pulse sample: the window opens. The sample is blanked,
   ``post = POST``, ``run = 1``, the pulse counter grows, and the window reaches
   back over the ``PRE`` counts before the sample (below).
7. Closed, not a pulse sample: nothing happens.

``RELEASE = 0`` ends a hold on its first sample, and ``MAX_RUN = 0`` closes
every window by force on the sample after it opens. Missing counts leave the
window state and the counters unchanged.

The reach-back marks the ``PRE`` counts that entered just before the sample
that opens the window, including the one that this sample pushes out of the
delay line, and every present one of them leaves blanked. It never reaches back past a *barrier*: the sample at
which a window was closed by force, the count that carries the restart flag, and the
first count of a configuration that an APPLY put in force. A barrier count can
itself be reached, the count before it cannot. Missing counts take a place in
the reach-back, so ``PRE`` counts of it may hold fewer present samples. The
reach-back does not count in ``run``.

A sample that leaves the delay line blanked is counted in ``BLANKED``. With the
blanker disabled no sample is blanked and its state is closed.

Notch stage
-----------

Each stage is a one-pole, one-zero complex notch with zero ``z`` and pole
``k z``, where ``k = 1 - 2^-K``. The width of the notch is about
``2^-K * 13`` MHz at the band rate. Stage 0 takes the level of the blanker's
output, ``x = (2c + 1) * 2^8``, and stage 1 takes the output of stage 0. A
stage keeps ``d`` and two zeros, ``z`` (the one in use) and ``zn`` (the next
one), which make the update's delay of one sample part of the rule.

On a present sample that is not blanked, in ADAPT mode:

::

    p   = rnd(z * d, 22)                   complex product, parts 25-bit
    z   = zn
    t   = rnd(p, K)
    d'  = sat(x + p - t, 24)
    y   = sat(x - t, 16)
    e   = y * conj(d)                      d before this sample
    zc  = z + rnd(e, M - 6)
    zn  = zc   if |zc|^2 <= 2^44, otherwise zn = z and the update is refused
    d   = d'

So the zero used at a sample holds the updates of every earlier sample but the
last one. Near a tone of amplitude ``A`` levels the update settles with a time
constant of about ``2^(M - K) / A^2`` samples, so ``M`` suits one loading of
the quantizer. The reset value ``M = 22`` applies a 20-dB tone within about
1 ms at the loading the model's figures use. The product ``e`` has 16 fraction bits and the zero 22, so the step
size is ``2^-M`` in the terms of the plan (``z <- z + 2^-M y conj(d)``) and
``M`` runs from 6 to 40. A refused update is counted. Each of the ``sat``
operations that clamps a part counts one saturation of the stage, on every
present sample and also while the stage is not applied.

In FIXED mode the steps up to ``y`` run with the programmed zero. No update is
formed, so ``z = zn = zp * 2^8`` always and no update is refused.

On a blanked sample the stage coasts: ``p = rnd(z * d, 22)``, ``z = zn``,
``d = sat(p, 24)``, and no update is formed (``zn`` stays). The sample leaves
blanked. A missing count leaves the stage unchanged.

The stage's output replaces its input only while the stage is *applied*:

* FIXED: always applied;
* ADAPT: at every block start, before the sample, the stage is applied when
  ``|z|^2 >= DETECT_ON * 2^28`` and it was not, and removed when
  ``|z|^2 < DETECT_OFF * 2^28`` and it was. The output therefore never switches
  inside a block;
* OFF: never applied, and ``z``, ``zn`` and ``d`` are zero.

When the stage is not applied, or the count is missing or blanked, its output
is its input, exactly. The stage still
runs in ADAPT mode, so it can find a tone before it is applied. The applied
state of every stage is readable, and a change of it pulses the ``MIT_NOTCH``
interrupt.

Requantizer
-----------

The requantizer maps the output of stage 1 back to a code with the gain
``g``:

::

    v = y * g                              16 fraction bits, part by part
    c = clamp(floor(v / 2^17), -8, 7)      the nearest level 2c + 1

A missing or blanked count is mapped like any other, but only present samples
that are not blanked count saturations and enter the sums below. A clamped part
counts one saturation. Unity gain with both stages off and the
blanker off gives back every input code, so the chain is the identity.

In FIXED mode ``g = GAIN``. In AUTO mode the gain changes only at block starts.
Over each block the requantizer sums ``S = |2c_I + 1| + |2c_Q + 1|`` of its
output and counts ``n``, both over present samples that are not blanked. At the
next block start, with ``n >= MIN``, it compares ``8 S`` with ``TARGET * n``.
If ``8 S`` is larger, ``g`` drops by ``max(g >> 5, 1)``, and if smaller it grows
by the same step, within 1 to 4,095. Otherwise ``g`` stays. The sums then
start again. A block with ``n < MIN`` leaves ``g`` as it is, so missing
samples, gaps and blanking never drive the gain. At the first count of an
applied configuration the sums are dropped before the block-start step, so
the block before an APPLY never steps the gain. The sums of a block cut short
by a restart or an APPLY are dropped.

Order at one count
------------------

At the count that enters a stage, the stage does the following in this order:

1. a restart clears it to its starting values (below);
2. at the first count of an applied configuration, it takes the new
   configuration (below);
3. at a block start, the requantizer steps its AUTO gain and the notch stages
   decide their applied state;
4. it handles the sample.

Configuration and APPLY
-----------------------

Software writes a staged configuration for a band and puts it in force with an
APPLY that names a block ``b`` of that band. The chain takes it at ``b``'s first
count: the blanker when that count enters the chain, the notch stages and the
requantizer when it reaches them. An APPLY is accepted when
``(b - c - 1) mod 2^32 < 2^31``, where ``c`` is the block of the latest count
the chain has taken up to and including the cycle of the write, so ``b`` is
later than any block already begun. Until the chain has taken a count after
``rst_n``, ``c`` is 0. Otherwise the APPLY is refused: the write still answers
without an error, ``REFUSED`` is set in ``MIT_APPLY_STATUS`` and nothing
changes. One APPLY can be pending, and an accepted APPLY replaces a pending
one. The chain takes the staged configuration as it stands at ``b``'s first
count, so a staged word written while the APPLY is pending goes into force with
it. The configuration in force and the block it was put in force at can be
read.

An APPLY written in the cycle in which a restart enters is checked against that
count's block and is not cancelled by it. An APPLY accepted in the cycle of a
switch becomes pending after it, and an APPLY accepted in the cycle of a cancel
clears ``CANCELLED``.

Taking a new configuration:

* blanker: the window state and counters are cleared and the count is a
  barrier;
* notch, OFF: cleared, not applied;
* notch, OFF or FIXED to ADAPT: ``z = zn = zp * 2^8``, ``d = 0``, not applied;
* notch, ADAPT to ADAPT: ``z``, ``zn`` and the applied state are kept, and a
  change of ``K`` shifts ``d`` by the change: ``d = sat(d * 2^(K' - K), 24)``
  when ``K'`` is larger and ``d = rnd(d, K - K')`` when it is smaller, so the
  tone estimate ``2^-K p`` goes on without a step. A part that the shift clamps
  counts one saturation, with the count that puts the configuration in force;
* notch, to FIXED: ``z = zn = zp * 2^8``, applied, and ``d`` is kept with the
  same shift for a change of ``K``;
* requantizer, FIXED: ``g = GAIN``; AUTO from FIXED: ``g = GAIN``; AUTO to
  AUTO: ``g`` kept. The block sums start again.

A time break, signalled by the restart flag of an fe reset, clears at the
flagged count every notch stage to ``z = zn`` of its starting value (the
programmed zero in ADAPT and FIXED, zero in OFF) with ``d = 0`` and not applied
(applied in FIXED), the blanker to closed with the count a barrier, and the
requantizer's gain to ``GAIN`` with its sums dropped. The configuration in
force is kept. When a restart and a switch fall on one count, the restart
clears with the old configuration and the switch then applies its own rules. A pending APPLY is cancelled when the flagged count enters the
chain, because its block was named in the old count, and ``CANCELLED`` is set.
A core reset puts every register and the configuration in force back to reset
values.

Block summary
-------------

With the last count of each block the chain sends the block's summary, in the
same cycle as that count leaves it: ``BLANKED`` (a sample of the block was
blanked), ``NOTCH0`` and ``NOTCH1`` (the stage was applied in the block) and
``OVERLOAD`` (a sample of the block carries the overload mark). A restart drops
what its block had gathered, so the summary at the next block end covers the
counts from the restart on, and a block whose last count never arrives sends no
summary. The time base gathers the summaries into
the measurement records (see the time base and measurement documents), so the
records report mitigation per block, not per sample.

Statistics source
-----------------

Bits 16 (L1) and 17 (L5) of ``FE_STATS_CTRL`` choose the statistics' source:
0, at reset, the raw codes, which the front end's gain loop needs; 1 the
chain's output codes. With the mitigated source a blanked sample counts as
missing. Either way the statistics take each count at the chain's output, so a
window covers the same counts.

Registers
---------

The mitigation registers of L1 start at ``0x8000`` and those of L5 at
``0x8100``. In the L1 build the L5 block answers every access with an error.
Writes that break a field's range or rule answer with an error and change
nothing. Bits outside a word's fields read 0 and are ignored. Reads take one cycle. Counters wrap at 2^32 and are cleared by
``rst_n`` only.

The staged configuration is at ``0x00`` to ``0x34``, and the same words at
``0x40`` to ``0x74`` read back the configuration in force (read-only).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
     - Reset
   * - ``0x00``
     - ``MIT_BLANK_CTRL``
     - RW
     - bit 0 ``EN``, bits 11:8 ``PRE`` (0 to 15), bits 25:16 ``POST`` (0 to
       1,023)
     - ``0x00000000``
   * - ``0x04``
     - ``MIT_BLANK_THRESHOLD``
     - RW
     - bits 8:0 ``THRESHOLD`` in level squared, 2 to 450
     - 200
   * - ``0x08``
     - ``MIT_BLANK_RUN``
     - RW
     - bits 15:0 ``MAX_RUN``, bits 31:16 ``RELEASE``, in samples
     - ``0x01001000`` (MAX_RUN 4,096, RELEASE 256)
   * - ``0x10``, ``0x20``
     - ``MIT_NOTCH_CTRL`` 0, 1
     - RW
     - bits 1:0 ``MODE`` (0 OFF, 1 ADAPT, 2 FIXED, 3 refused), bits 7:4 ``K``
       (2 to 8), bits 13:8 ``M`` (6 to 40)
     - ``0x00001660`` (OFF, K = 6, M = 22)
   * - ``0x14``, ``0x24``
     - ``MIT_NOTCH_Z`` 0, 1
     - RW
     - initial or fixed zero ``zp``, bits 15:0 real, bits 31:16 imaginary,
       refused when ``re^2 + im^2 > 2^28``
     - 0
   * - ``0x18``, ``0x28``
     - ``MIT_NOTCH_DETECT`` 0, 1
     - RW
     - bits 15:0 ``DETECT_ON``, bits 31:16 ``DETECT_OFF``, 2^-16 units of
       ``|z|^2``, refused unless ``DETECT_OFF < DETECT_ON``
     - ``0x40008000`` (on 0.5, off 0.25)
   * - ``0x30``
     - ``MIT_REQUANT_CTRL``
     - RW
     - bit 0 ``AUTO``, bits 15:4 ``GAIN`` (1 to 4,095, 2^-8)
     - ``0x00001000`` (FIXED, unity)
   * - ``0x34``
     - ``MIT_REQUANT_AUTO``
     - RW
     - bits 7:0 ``TARGET`` (mean ``|I| + |Q|`` in levels, 2^-3), bits 27:16
       ``MIN`` (0 to 2,048 samples)
     - ``0x02000040`` (TARGET 8.0, MIN 512)
   * - ``0x38``
     - ``MIT_APPLY``
     - RW
     - a write is an APPLY at block ``b`` (all 32 bits); reads the block of the
       last accepted APPLY
     - 0
   * - ``0x3C``
     - ``MIT_APPLY_STATUS``
     - RO
     - bit 0 ``PENDING``, bit 1 ``REFUSED`` (the last APPLY written was
       refused), bit 2 ``CANCELLED`` (a pending APPLY was cancelled by a time
       break since the last accepted one), bit 3 ``FORCED`` (a configuration
       has been put in force since reset)
     - 0
   * - ``0x40`` to ``0x74``
     - in force
     - RO
     - the configuration in force, laid out as ``0x00`` to ``0x34``
     - reset values
   * - ``0x78``
     - ``MIT_FORCE_BLOCK``
     - RO
     - the block at which the configuration in force was taken
     - 0
   * - ``0x80``
     - ``MIT_BLANKED``
     - RO
     - samples that left the chain blanked
     - 0
   * - ``0x84``
     - ``MIT_PULSES``
     - RO
     - windows opened
     - 0
   * - ``0x88``
     - ``MIT_OVERLOADS``
     - RO
     - windows closed by force
     - 0
   * - ``0x8C``
     - ``MIT_STATUS``
     - RO
     - bit 0 stage 0 applied, bit 1 stage 1 applied, bit 2 blanker window
       open, bit 3 blanker in hold
     - 0
   * - ``0x90``, ``0xA0``
     - ``MIT_NOTCH_STATE_Z`` 0, 1
     - RO
     - ``z`` in use, ``rnd(z, 8)`` clamped to 16 bits, bits 15:0 real, bits
       31:16 imaginary (2^-14)
     - 0
   * - ``0x94``, ``0xA4``
     - ``MIT_NOTCH_ZMAG`` 0, 1
     - RO
     - ``|z|^2 >> 14`` of ``z`` in use (2^-30)
     - 0
   * - ``0x98``, ``0xA8``
     - ``MIT_NOTCH_REFUSED`` 0, 1
     - RO
     - updates refused
     - 0
   * - ``0x9C``, ``0xAC``
     - ``MIT_NOTCH_SAT`` 0, 1
     - RO
     - saturations
     - 0
   * - ``0xB0``
     - ``MIT_GAIN``
     - RO
     - bits 11:0 the gain ``g`` in use
     - 256
   * - ``0xB4``
     - ``MIT_REQUANT_SAT``
     - RO
     - saturations of the requantizer
     - 0

Every other offset answers with an error. Status words change with the sample
that caused them reaching its stage, so a read is a snapshot and the words of
one read sequence can belong to different samples.

Interrupts
----------

``MIT_OVERLOAD`` (bit 20) pulses when a window of either band is closed by
force, and ``MIT_NOTCH`` (bit 21) when the applied state of any stage of either
band changes. Both are event pulses into ``IRQ_STATUS`` like every other source.

Example
-------

A CW at 0.4 MHz on L1 with the blanker off: software writes
``MIT_NOTCH_CTRL`` 0 with ADAPT, K = 6 and M = 22, reads ``BLOCK`` of the L1
band as ``c`` and writes ``c + 2`` to ``MIT_APPLY``. From the first count of
block ``c + 2`` stage 0 adapts from ``zp = 0``. Once ``|z|^2`` has reached 0.5,
the stage is applied from the next block start, ``MIT_NOTCH`` pulses and
``MIT_STATUS`` bit 0 is set. ``MIT_NOTCH_STATE_Z`` 0 then reads about
``e^(j 2 pi 0.4 / 40.92)``, so ``arg z`` gives the tone's frequency.

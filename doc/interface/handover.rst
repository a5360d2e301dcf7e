Handover
--------

The handover engine (``cpg_chan_ff``) turns a search peak into the START state
of a tracking channel. It looks up the result's seed in the acquisition result
table and the channel's target configuration, builds the channel's NCO state at
the search's start block ``S``, and steps that state block by block in closed
form through the channel's own prediction segments until it reaches a block
``A`` at least two blocks ahead of the band. It then answers with the state at
the first sample of ``A``, which channel control writes into the mailbox as a
START at block ``A``.

The engine belongs to channel control and serves one handover at a time. All
arithmetic follows the NCO rules of this document, and the reference model
reaches the same bits with its closed-form channel.

Channel state at S
~~~~~~~~~~~~~~~~~~

The seed carries words 0 to 19 of the result record and the peak's index field
(see "Result table and handover"). For peak ``(h, d, r)`` the state at
``m_S = 1024 S`` is built as follows. ``D`` is the decimation of the band (10
on L1, 2 on L5), ``B`` the bin spacing and ``RS`` the rate step of the record.
``G_nom``, ``K_aid``, ``L`` and the secondary length come from the channel's
target configuration, so the channel's target must describe the same signal as
the slot's.

.. list-table::
   :header-rows: 1

   * - Field
     - Value at ``S``
   * - ``P``
     - 0
   * - ``F_p``, ``R_p``, ``J``, ``G_seg``
     - the record's values at ``S``
   * - ``F_o``
     - ``F_o + (((d - 8) * B) << 16)``, with the record's ``F_o``
   * - ``R_o``
     - ``R_o + (r - 2) * RS``, with the record's ``R_o``
   * - ``G_dll``
     - 0
   * - ``C``
     - the record's code phase delayed by ``h D`` samples (below)
   * - secondary index
     - the record's index, one less when the delay borrows a period
   * - noise seed
     - 0 (the lane replaces it by 1)

The delay uses the slot's code rate at ``S``::

  G_S = (G_nom + (((F_p + F_o) * K_aid) >>> 62) + G_seg) mod 2^40
  x   = chip * 2^40 + frac - h * D * G_S
  if x < 0:  x = x + L * 2^40,  period = period - 1,
             index = index - 1 (mod the secondary length, 0 when it is 0)

with ``F_p``, ``F_o`` and ``G_seg`` the record's, before the bin is added. The
engine borrows at most once, which is enough whenever ``h D G_S`` is below one
code period (codes of 256 chips or more at two samples per chip).

Then every segment at the head of the channel's queue whose switch is at or
before ``m_S`` is applied at ``S`` in queue order, as step 2 of the NCO rules.
No block-start step is applied at ``S``, as for the slot itself.

Stepping
~~~~~~~~

From block ``k`` to ``k + 1`` the engine applies the NCO rules over the 1024
samples of ``k`` and then the block-start step of ``k + 1``. A handover has no
loop corrections, so the block start only adds ``J`` to ``R_p``. ``G`` is
recomputed at every block start and at a switch, and the code phase wraps at
most once per block. A block without a switch is one piece::

  r_p = R_p >>> 8,  r_o = R_o >>> 8,  r = r_p + r_o
  P   = P + (F << 10) + (r << 19) - (r << 9)
  F_p = F_p + (r_p << 10)
  F_o = F_o + (r_o << 10)
  chip.frac = chip.frac + (G << 10), wrapping at L
  R_p = R_p + J

A switch at sample ``1024 k + n1`` with ``0 < n1 < 1024`` splits the block into
``n1`` samples on the old segment and ``1024 - n1`` on the new one, with the
closed form of the NCO rules on each piece. A switch at ``n1 = 0`` is applied
at the block start. The offset part runs on across the switch, so the bin's
frequency and the rate hypothesis are kept.

Before it steps block ``k`` the engine compares ``k`` with ``c + 2``, where
``c`` is the latest tracking index of the channel's band shifted right by 10.
The first block with ``(k - c - 2) mod 2^32 < 2^31`` is ``A``, and the answer
carries the state at its first sample after its block-start step (before any
switch at that sample, which the lane applies). Because the engine is about
12,000 times faster than the L1 stream, ``A`` is ``c + 2`` for ``c`` at the
moment the engine arrives, unless ``S`` is already that far ahead.

Segments
~~~~~~~~

The engine is a lookup client of cpg_pred. It looks up the head of the
channel's queue, keeps a copy, and pops it when it has applied it. The next
lookup goes out in the same cycle as the pop. A head whose switch is at
``1024 A`` or later is left in the queue for the lane, and so is any head not
yet applied when the handover ends. Channel control must keep ``chan_enable``
high during the handover so that cpg_pred fetches the ring.

Lateness is judged against the engine's own block. A head whose switch lies
before the block being stepped (for example a second switch within one block)
is applied at that block's start, and the answer then carries reason SEG_LATE.
After a late head is applied at a block's start, the next head still switches
at its own sample in that block.

cpg_pred cannot tell an empty ring from a fetch still in flight, so the engine
waits for an absent head and looks it up again after a pause of 16 cycles. After 4,096
cycles without one it steps on with the current segment and does not wait
again in that handover, and the answer carries reason SEG_WAIT. A segment that
arrives later is applied late. Software should keep the ring at least two
segments beyond the current block, so that this never happens.

Answer
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``ff_done_ok``
     - 1 when the state is valid
   * - ``ff_done_reason``
     - code from the table below
   * - ``ff_done_block``
     - ``A`` (0 when refused)
   * - ``ff_done_state``
     - state at the first sample of ``A`` in the ``CPG_NCO_*`` layout, with
       ``G_dll``, the noise seed and the spare bits 0 (all 0 when refused)
   * - ``ff_done_cycles``
     - cycles from the request's acceptance to the answer, both counted

The codes follow the refusal codes of channel control, so ``RESULT`` can show
them unchanged.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - ``ok``
     - Cause
   * - 0
     - NONE
     - 1
     - normal handover
   * - 5
     - TIME_BREAK
     - 0
     - a time break from the request's cycle to the answer
   * - 6
     - NOT_HELD
     - 0
     - the result table answered with ``ho_rsp_ok`` = 0
   * - 7
     - BAD_BAND
     - 0
     - the record's band or the target's band is not the channel's
   * - 8
     - BAD_CHANNEL
     - 0
     - channel beyond the build (no lookup is made)
   * - 9
     - SEG_LATE
     - 1
     - a segment was applied after its switch
   * - 10
     - SEG_WAIT
     - 1
     - the engine stopped waiting for an absent segment

Timing
~~~~~~

The carrier recurrence steps one block per cycle, and a block with a switch
takes two. Every applied segment costs a lookup of about 5 to 12 cycles before
the next block, depending on the lookup port's load. The code rate, the phase
advance and the code advance of each piece follow the recurrence in a pipeline,
and ``ff_done_valid`` rises 16 cycles after the engine reaches block ``A``. The
seed lookup adds about 15 cycles at the start.

In the unit test ``handover_4s_l1`` (``make test TESTS_ONLY=handover_4s_l1``),
a peak found 4 s earlier (80,008 L1 blocks, with 1-ms segments) was handed over
in 117,308 cycles, 1.47 cycles per block or 0.33 ms at 360 MHz. cpg_pred's fetch
rate then sets the pace, because the engine consumes a 1-ms segment about every
30 cycles and cpg_pred holds four per channel.

The engine takes a new request when it is idle. ``ff_req_ready`` stays low from
the acceptance until the cycle after the answer, and also while lookups of an
abandoned handover are still answered.

Time break
~~~~~~~~~~

A time break ends the handover at once with TIME_BREAK. The engine then waits
until every lookup it has made has been answered and its pipelines are empty,
and only then takes a new request. A request accepted in a cycle with
``time_break`` high is refused in the same way.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``ff_req_*``
     - in
     - channel, result number and peak index, taken when ``ff_req_ready``
   * - ``ff_done_*``
     - out
     - one-cycle answer, see above
   * - ``l1_stream_*``, ``l5_stream_*``
     - in
     - tracking stream indexes of the bands (L5 only in the L1/L5 build)
   * - ``ho_req_*``, ``ho_rsp_*``
     - out/in
     - seed lookup in the result table, one at a time
   * - ``tcfg_req_*``, ``tcfg_rsp_*``
     - out/in
     - configuration of the channel's target (client 6)
   * - ``seg_req_*``, ``seg_rsp_*``, ``seg_pop_*``
     - out/in
     - head of the channel's segment queue, one lookup at a time

Example
~~~~~~~

A search on L1 starts at block ``S = 2,000,000`` and its first peak has
``h = 311``, ``d = 11``, ``r = 3``. Four seconds later the L1 stream is in
block 2,080,000 and software hands the peak to channel 5. With
``G_S = 0.05`` chip per sample the replica is delayed by ``311 * 10 * 0.05``,
about 155.5 chips, ``F_o`` gains three bin spacings and ``R_o`` one rate step.
The engine steps through about 80,000 blocks and 4,000 segment switches and
answers about 0.33 ms later. By then the stream has moved about 7 blocks on, so
``A`` is about 2,080,009.

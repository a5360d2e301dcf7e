Tracking loops
==============

The loop unit (``cpg_loop``) closes the carrier and code loops of every tracking
channel. It takes the lanes' dumps, wipes the data bits where software supplies
them, sums dumps into coherent integrations aligned to the bit edges, and at the
end of each integration runs the discriminators, the loop filters, the lock
detectors and the C/N0 estimator. The result of an integration is a correction
written into the channel's entry of the correction table, which the lane adds to
the channel's NCO at the start of the due block (NCO rules, "Order of events at
one sample"), and a status word sent to the channel control and measurement
units. For vector tracking each channel also has an aiding word, which can take
the code loop, the carrier loop or both away from the filters and asks for a
discriminator record of every integration (Vector-tracking aiding).

All arithmetic below is two's complement on integers. ``>>>`` is an arithmetic
(flooring) right shift, ``>>`` a logical one, and a result "modulo 2^n" keeps
the low ``n`` bits. Nothing is rounded unless the text says so. A model that
follows this section reproduces every correction, status word and register
bit for bit.

Structure
---------

A dump passes through two stages. The intake stage takes one dump at a time from
the four lane inputs (round-robin), checks it, applies the data wipe, updates the
bit-sync histogram and adds the dump to the channel's integration. When the dump
closes an integration, the intake stage hands the integration to the
integration stage, which holds the discriminators, filters, lock detectors and
C/N0 estimator and writes the correction. Each stage keeps its own per-channel
state in RAM. Beside the integration stage sit the aiding words of the channels
(``cpg_loop_aiding``) and the record path (``cpg_loop_record``), a FIFO that
writes the discriminator records to the bus.

The intake stage does not accept a dump of a channel while an integration of
that channel is waiting for or in the integration stage. Every dump of a channel
therefore sees the results of all earlier integrations of that channel, and the
order of events per channel is exactly the order of its dumps. Dumps of other
channels flow past.

The intake stage takes a good dump in 22 to 27 cycles (27 when the dump is wiped
and closes an integration) and any other dump in 2 cycles. It looks up the
interlock of every offered dump a cycle ahead, so a dump is taken at the
earliest in the cycle after it is first offered. A dump offered while the stage
is busy has been looked up by the time the stage is free, so only a dump offered
to an idle stage waits that cycle. The integration stage takes 48 cycles per
integration, and a queue of two integrations sits between the stages. The unit
therefore sustains one dump per 64 cycles from any mix of channels and
integration lengths. Dumps of one channel are a code period apart, far longer
than the 77 cycles a dump needs from its offer to pass both stages. The aiding
word and the record add no cycle to either stage. The word is asked for in the
integration's second cycle and answered in its third, long before the filters
need it, and the record leaves in the cycle of the status word. The record FIFO
takes a record in any cycle, so the record path never holds up the integration
stage.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``dump_valid``, ``dump_ready``, ``dump_data``
     - in, out, in
     - 4, 4, 4 x ``CPG_DUMP_W``
     - dumps from the lane FIFOs, one handshake per lane
   * - ``ctab_req_valid``, ``ctab_req_ready``, ``ctab_req_channel``,
       ``ctab_req_parity``
     - in, out, in, in
     - 4, 4, 4 x 6, 4
     - correction lookups, one port per lane. ``ctab_req_parity`` is bit 0 of
       the block the lane prepares
   * - ``ctab_rsp_valid``, ``ctab_rsp_data``
     - out
     - 4, 4 x ``CPG_CORR_W``
     - correction entries, in request order per port
   * - ``loop_cmd_valid``, ``loop_cmd_channel``, ``loop_cmd_run``,
       ``loop_cmd_kind``, ``loop_cmd_mode``, ``loop_cmd_aiding``
     - in
     - 1, 6, 8, 2, 2, 4
     - channel commands from cpg_chan, one per cycle at most, always taken.
       ``loop_cmd_aiding`` is the word in force of a START
   * - ``loop_aid_valid``, ``loop_aid_channel``, ``loop_aid_word``,
       ``loop_aid_block``
     - in
     - 1, 6, 4, 32
     - accepted AIDING commands from cpg_chan, one-cycle pulse, always taken
   * - ``lstat_valid``, ``lstat_channel``, ``lstat_data``
     - out
     - 1, 6, ``CPG_LSTAT_W``
     - loop status after each integration
   * - ``rd_req_*``, ``rd_data*``, ``rd_done_*``
     - out/in
     -
     - DMA read client for the assistance rings
   * - ``wr_req_valid``, ``wr_req_ready``, ``wr_req_accept``,
       ``wr_req_ring``, ``wr_req_beats``, ``wr_data_valid``,
       ``wr_data_ready``, ``wr_data``, ``wr_done_valid``, ``wr_done_error``
     - out/in
     -
     - DMA write client 2 for the discriminator records (ring 132)
   * - ``reg_req_*``, ``reg_rsp_*``
     - in/out
     -
     - register port, regions ``0x0400`` and ``0x6000``
   * - ``irq_event``
     - out
     - ``CPG_IRQ_W``
     - one-cycle pulses on ASSIST_UNDERRUN, WIPE_MISMATCH and RECORD (bit
       ``CPG_IRQ_DISC_RECORD``, 19)
   * - ``time_break``
     - in
     - 1
     - stops every channel, as a STOP command to each

The unit accepts no dump, lookup or register request while ``rst_n`` is low,
and it issues no assistance request. The reset clears all counters and makes
every channel inactive with its state at the start values, and a request in the
first cycle after the reset is served. After the reset the lookup returns an
all-zero entry for every channel until the loop writes the channel's entry.

Commands and runs
-----------------

The loop keeps for each channel an active flag, a run number and a mode.
``loop_cmd_kind`` selects the command:

.. list-table::
   :header-rows: 1

   * - Kind
     - Effect
   * - ``CPG_CMD_START`` (1)
     - The channel becomes active with run ``loop_cmd_run``, mode
       ``loop_cmd_mode`` and aiding word ``loop_cmd_aiding`` in force. All
       intake and integration state of the channel returns to its start
       values, the assistance buffer is emptied, the pending aiding word is
       cleared, and the channel's sticky status bits and wipe fallback are
       cleared.
   * - ``CPG_CMD_STOP`` (2)
     - The channel becomes inactive, and its aiding word in force and pending
       word are cleared. Its correction entry stays in the table.
   * - 0 or 3
     - Mode change. If the channel is active, its mode becomes
       ``loop_cmd_mode``. The run number is not checked.

A command takes effect in the cycle after ``loop_cmd_valid``, and a command for
a channel at or above the build's channel count is ignored. A dump or
integration of the channel that is inside the loop at that moment is dropped if
the command is a START or STOP, and it uses either mode if the command is a mode
change. The channel control unit gives every start a new run number, and the
loop relies on this to drop integrations of an earlier run.

The start values are 0 for every accumulator, count, flag, bin, average, lock
count, previous angle and previous term, and "none held" for the previous sign
and the previous integration. The first integration of a run loads the averages
from its own values, and the first correction of a run has ``SEQ`` 1.

.. list-table::
   :header-rows: 1

   * - Mode
     - PLL terms
     - FLL terms
     - DLL terms
     - Correction written
   * - ``CPG_MODE_OFF`` (0)
     - no
     - no
     - no
     - no
   * - ``CPG_MODE_FLL`` (1)
     - no
     - yes
     - yes
     - yes
   * - ``CPG_MODE_FLL_PLL`` (2)
     - yes
     - yes
     - yes
     - yes
   * - ``CPG_MODE_PLL`` (3)
     - yes
     - no
     - yes
     - yes

Dump intake
-----------

A dump carries six complex 36-bit sums (tap ``t`` has I at
``acc[72t +: 36]`` and Q at ``acc[72t + 36 +: 36]``), the channel, the run, the
ended period count ``p``, the epoch's tracking index, the block ``k`` of the
epoch sample, flags and the lane's offset part at the epoch sample. The loop uses
the early, prompt, late and noise taps. The very-early and very-late taps are
not used, and the epoch index and the offset part only go into records.

Each dump goes through these checks in order, and the first that applies ends
its processing:

1. The channel number is not below the build's channel count, the channel is
   not active, or the run differs from the channel's run. The dump is stale
   (counter ``STALE``).
2. The partial flag is set. The dump is counted in ``PARTIAL``.
3. The invalid or the overrun flag is set. The dump is counted in ``INVALID``.

A dump that passes is good. Only good dumps change loop state, in this order:
timing, data wipe, integration, bit sync.

Timing
------

Two per-channel lengths set the timing: the integration length ``M`` (field
``INT_LEN``) and the symbol length ``Ps`` (field ``SYM_LEN``), both in code
periods. A written value of 0 is taken as 1 and a value above 20 as 20.
``INT_LEN`` and ``SYM_LEN`` read back as written.

A good dump is assisted when ``ASSIST_EN`` is set and ``p >= S`` (unsigned
32-bit compare, ``S`` from ``ASSIST_START``). Its reference count is:

.. list-table::
   :header-rows: 1

   * - Case
     - Reference count ``d`` (33 bits, unsigned)
   * - assisted
     - ``p - S``
   * - not assisted, bit sync declared with edge ``b``
     - ``p + 20 - b``
   * - otherwise
     - ``p``

The dump's position in its integration is ``r = d mod M``. An assisted dump
also belongs to symbol ``q = (p - S) div Ps`` of the stream. Integrations are
therefore aligned to the assistance symbols, or to the bit edge found by bit
sync, and start at period counts where ``r = 0``. Software should choose ``M``
as a divisor of the bit length for channels that are not wiped, and keep
``M = 1`` until bit sync or assistance gives the edge.

Assistance and data wipe
------------------------

Assistance for channel ``c`` comes from ring ``CPG_RING_ASSIST_BASE + c``. Each
entry is one 128-bit word holding 128 symbols, symbol ``i`` of the word at bit
``i``. Word ``n`` of the stream holds symbols ``128n`` to ``128n + 127``, and a
bit value of 1 means the symbol's sign is -1. Symbol 0 starts at period count
``S``, and each symbol lasts ``Ps`` periods. The stream restarts at word 0 at
every START and whenever ``ASSIST_EN`` is written from 0 to 1. Software must
have the ring hold the stream from word 0 at that moment.

The loop keeps up to two consecutive words of each channel in a buffer, with
the index of the oldest. For an assisted good dump with word index
``w = q >> 7``:

1. Buffered words with an index below ``w`` are dropped.
2. If the oldest remaining word has index ``w``, the dump's sign is bit
   ``q mod 128`` of it. Otherwise the word is missing (underrun).

The intake stage makes this lookup and has its answer three cycles later. The
buffer serves lookups in the order they are made, at most one per cycle, and
each lookup sees the drops of all earlier lookups and the words of every
request completed up to the cycle it was made in. The answer is therefore the
same whether lookups come in consecutive cycles or not, and for one channel or
several.

When the channel is not in wipe fallback (see "Wipe-mismatch detector") and the
sign is known, the dump is wiped. A sign of -1 negates the early, prompt and
late sums of the dump. The noise tap is never wiped. A dump that is not
assisted, that finds its word missing, or that arrives in wipe fallback is used
as it is. An underrun of a channel not in wipe fallback is counted in
``UNDERRUNS``, sets the sticky ``UNDERRUN`` status bit, and marks the
integration. The first underrun after a dump that was wiped, after a START, or
after ``ASSIST_EN`` was set, also pulses ``CPG_IRQ_ASSIST_UNDERRUN``.

The loop fetches ahead on its own. Whenever an active channel with
``ASSIST_EN`` set holds fewer than two words, and no request is outstanding, the
loop asks the bus for as many entries as there is room for (one or two),
taking channels in round-robin order. Words arrive in ring order and take the
next indices. A request that returns fewer entries than asked keeps the channel
from asking again until its next good dump is processed. A request that ends
with ``rd_done_error`` delivers nothing, is counted in ``FETCH_ERRORS`` and
holds the channel back the same way. The words of a request that was
outstanding during the channel's START, or during a write that set
``ASSIST_EN``, are dropped.

Whether a word is present when its dump arrives depends on bus timing. Tests
that check corrections bit for bit keep the rings ahead of the loop, so that no
underrun occurs.

Integration
-----------

Each channel sums the early ``E``, prompt ``P``, late ``L`` and noise ``N`` tap
of its good dumps into 41-bit complex accumulators (modulo 2^41), counts the
dumps summed in a 5-bit ``n`` (modulo 32) and keeps two flags: ``wiped`` (every dump summed was wiped) and
``underrun`` (some dump summed found its word missing).

* A good dump with ``r = 0`` restarts the sums with its own values, sets
  ``n = 1``, and sets the flags from itself.
* Any other good dump adds its values, increments ``n``, ANDs its wipe into
  ``wiped`` and ORs its underrun into ``underrun``.
* A good dump with ``r = M - 1`` then ends the integration. If ``n = M`` the
  integration is complete and goes to the integration stage with the sums,
  ``M``, the flags, the end period ``pe = p``, the block ``k`` and the due
  block ``k + 2`` (modulo 2^32). The closing dump's epoch count and offset part
  go with it for the record (see "Discriminator records"). Otherwise it is
  counted in ``DISCARDED``. Either way ``n`` is set to 0.

A dump that is stale, partial or invalid changes nothing, so the integration it
falls into ends with ``n < M`` and is discarded. The loop then holds the last
correction, and resumes at the next integration that is complete. An
integration whose closing dump is not good has no good dump with
``r = M - 1``, so it is not counted in ``DISCARDED``, and the next dump with
``r = 0`` starts afresh.

Bit sync
--------

Bit sync finds the data bit edge when there is no assistance. It runs on good
dumps until it succeeds and is then frozen until the next START. It is the last
step of a dump, so a newly declared edge applies from the next dump on. Let ``s`` be 1
when the dump's prompt I is negative and 0 otherwise. The channel keeps the
previous ``s`` and the period count of the dump it came from.

If a previous sign is held, its period count is ``p - 1`` (modulo 2^32), and it
differs from ``s``, bin ``j = p mod 20`` of the histogram is incremented. The
histogram has 20 bins of 8 bits. When bin ``j`` reaches ``BS_THRESH`` (0 is
taken as 1), the loop looks at the other 19 bins. If every one of them is at
most ``BS_THRESH >> 1``, bit sync is declared with edge ``b = j``. Otherwise all
20 bins are cleared and the count starts again. In both cases ``s`` and ``p``
are then stored as the previous sign.

A bin that holds a transition at ``p`` means a bit starts with period ``p``.
Transitions are counted on the raw prompt, before any wipe.

Discriminators
--------------

The integration stage checks the channel again. An integration whose channel is
no longer active, or whose run is no longer the channel's run, is dropped
without a trace.

Normalization
~~~~~~~~~~~~~

The discriminators work on vectors scaled to a fixed size. For a set of 41-bit
values, let ``e`` be the position of the highest set bit of the OR of their
absolute values (``e = -1`` if all are 0). Each value ``v`` becomes
``v >>> (e - 20)`` if ``e > 20`` and ``v << (20 - e)`` otherwise, so the largest
magnitude lies in ``[2^20, 2^21]``. The prompt is scaled on its own
(``I_P``, ``Q_P``). The early and late sums share one scale, taken over all four
of their values.

CORDIC
~~~~~~

Vectoring uses 24-bit signed ``x``, ``y`` and a 24-bit angle ``z`` in units of
2^-24 cycle, taken modulo 2^24 (so 0.5 cycle and -0.5 cycle are the same
value, ``-2^23``). The start from a scaled vector ``(x0, y0)`` is

.. code-block:: text

  if x0 < 0:  x = -x0,  y = -y0,  z = 2^23
  else:       x =  x0,  y =  y0,  z = 0

and iterations ``i = 0`` to ``15`` follow, all from the values before the
iteration:

.. code-block:: text

  if y >= 0:  x = x + (y >>> i),  y = y - (x >>> i),  z = z + A[i]
  else:       x = x - (y >>> i),  y = y + (x >>> i),  z = z - A[i]

``A[i] = round(atan(2^-i) / (2 pi) * 2^24)``:

.. code-block:: text

  A = 2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
      10430, 5215, 2608, 1304, 652, 326, 163, 81

The final ``z`` is the angle ``theta`` of the vector, and the final ``x`` is its
magnitude times the CORDIC gain (about 1.6468). The gain is never removed,
because it only enters the ratio of two magnitudes with the same gain.

Carrier phase
~~~~~~~~~~~~~

``theta`` is the angle of the scaled prompt, signed in ``[-2^23, 2^23)``. The
PLL error ``phi`` (24 bits, 2^-24 cycle) is

* ``theta`` folded into half a cycle when the integration is not wiped
  (Costas): ``phi = ((theta + 2^22) mod 2^23) - 2^22``, which lies in
  ``[-2^22, 2^22)``,
* the linear error below when the integration is wiped, the phase-lock flag is
  set and the in-phase amplitude ``aS`` is above 0 (both as left by the previous
  integration),
* ``theta`` otherwise (four-quadrant).

The four-quadrant atan2 pulls in from any phase, but near the tracking threshold
its output is noisy. At 18 dB-Hz and 20 ms (a coherent SNR near 1) its variance
is about 1.7 times that of the linear error, which is enough to put a 3 Hz PLL
well outside the thermal-noise jitter and to slip a cycle now and then. Once the
loop is locked we therefore divide the quadrature sum by the averaged in-phase
amplitude instead of by the current in-phase sum. The linear error is

.. code-block:: text

  (yq, an) = the scaled pair (Q_P, aS)        (one shared scale, as above)
  u = (an * 205887) >> 15                      (2 pi an, 205887 = round(2 pi 2^15))
  phi = 0,  y = yq
  for i = 2 to 24:
    if y >= 0:  y = y - (u >>> i),  phi = phi + 2^(24 - i)
    else:       y = y + (u >>> i),  phi = phi - 2^(24 - i)

so ``phi`` approximates ``Q_P / (2 pi aS)`` cycles and saturates just inside
half a cycle. A wiped channel sitting half a cycle off drives ``aS`` below 0,
which returns it to the four-quadrant form until it has pulled in.

Carrier frequency
~~~~~~~~~~~~~~~~~

The FLL discriminator is the angle between consecutive prompts,
``atan2(cross, dot)`` with ``cross = I1 Q2 - Q1 I2`` and ``dot = I1 I2 + Q1 Q2``.
We take it as the difference of the two prompt angles, which is the same angle
and needs no multiplier. The channel keeps the previous integration's
``theta``, its ``wiped`` flag and its ``pe``. The error ``fe`` (24 bits, 2^-24
cycle per integration) is valid when a previous integration is held and
``pe - pe_prev = M`` (modulo 2^32). Then:

* if both integrations are wiped, ``fe = (theta - theta_prev)`` modulo 2^24,
  signed (four-quadrant),
* otherwise ``fe = ((theta - theta_prev + 2^22) mod 2^23) - 2^22``, so that a
  data bit change does not count.

When ``fe`` is not valid it is 0. After the filters the current ``theta``,
``wiped`` and ``pe`` replace the previous ones.

Code
~~~~

With ``xE`` and ``xL`` the final CORDIC ``x`` of the scaled early and late
vectors (both 0 or more), the normalized early-minus-late error is
``D = (xE - xL) / (xE + xL)``, formed by a CORDIC division in linear mode. ``D``
is 18 bits signed, in units of 2^-16, and no intermediate value wraps:

.. code-block:: text

  if xE + xL = 0:  D = 0
  else:
    u = xE + xL,  y = xE - xL,  D = 0
    for i = 1 to 16:
      if y >= 0:  y = y - (u >> i),  D = D + 2^(16 - i)
      else:       y = y + (u >> i),  D = D - 2^(16 - i)

``D`` is positive when the early tap is stronger, that is when the replica lags
the signal.

Loop filters
------------

The filters turn the errors into increments of the channel's offset part. The
carrier loop is a third-order PLL assisted by a second-order FLL. The Doppler
rate of the prediction is already in the NCO, so the filter only tracks what
the prediction missed, and its rate integrator is the NCO's own ``R_o``. The
code loop is a carrier-aided DLL of first or second order.

The mode and the aiding word used by the integration (see "Aiding word")
select the inputs of one update, with ``CODE`` and ``CARRIER`` the fields of the
word:

.. code-block:: text

  pk = phi  if CARRIER = 1, or CARRIER = 0 and the mode has PLL terms, else 0
  fk = fe   if CARRIER = 0 and the mode has FLL terms,                 else 0
  dk = D    if the mode is not OFF and CODE = 0,                       else 0

With the word 0 this is the plain mode gating of scalar tracking. A term that is
switched off still has its proportional part taken back by the ``tp_prev`` and
``td_prev`` rule below, and what the integral terms left in the offset part
stays there.

Each term multiplies a 32-bit signed coefficient ``K`` by its input exactly and
rounds the product to the coefficient's own shift ``s`` (0 to 63):

.. code-block:: text

  T(K, s, v) = K * v                           if s = 0
             = (K * v + 2^(s - 1)) >>> s       otherwise

  tp = T(K_PP, S_PP, pk),   td = T(K_DP, S_DP, dk)
  dF = tp - tp_prev + T(K_PI, S_PI, pk) + T(K_FF, S_FF, fk)
  dR = T(K_PR, S_PR, pk) + T(K_FR, S_FR, fk)
  dG = td - td_prev + T(K_DI, S_DI, dk)

``dF`` is taken modulo 2^64, ``dR`` modulo 2^48 and ``dG`` modulo 2^32, all
signed. Then ``tp_prev = tp`` and ``td_prev = td modulo 2^32`` (both 0 after
START). The NCO keeps the frequency and the code rate, so a proportional term
added in one update must be taken back in the next. We take back the rounded
term itself rather than a term of the difference of the inputs, so that the
offset part always holds exactly the current proportional term and no rounding
error builds up.

The units follow from the inputs (``phi`` and ``fe`` in 2^-24 cycle, ``D`` in
2^-16) and the outputs (``dF`` in 2^-64 cycle per sample, ``dR`` in 2^-72 cycle
per sample squared, ``dG`` in 2^-40 chip per sample). For a loop of design
bandwidth ``B`` with ``w0 = B / 0.7845``, update interval ``T`` and ``fs``
tracking samples per second, the standard third-order design
(``b3 = 2.4``, ``a3 = 1.1``) gives the carrier coefficients, before the
``2^s`` factor:

.. code-block:: text

  K_PP = 2.4 w0 * 2^40 / fs
  K_PI = 1.1 w0^2 T * 2^40 / fs
  K_PR = w0^3 T * 2^48 / fs^2

A second-order FLL of bandwidth ``Bf`` (``wf = Bf / 0.53``) adds
``K_FF = 1.414 wf * 2^40 / fs`` and ``K_FR = wf^2 * 2^48 / fs^2``. A
first-order DLL of bandwidth ``Bd`` with early-late spacing ``Delta`` chips uses
``K_DP = 4 Bd (1 - Delta / 2) * 2^40 / fs * 2^-16`` and ``K_DI = 0``.

These formulas are the continuous-time ones. The loop updates once per
integration, and at ``B T = 0.06`` the discrete loop comes out about 14% wider
than ``B``. For a 3.0 Hz noise bandwidth at 20 ms we therefore enter
``B = 2.677`` Hz, the value at which the sum of the squared closed-loop impulse
response, divided by ``2 T``, is 3.0 Hz. The example below is such a 3 Hz PLL at
20 ms on L1 C/A (``fs = 20.46e6``), with a 1 Hz FLL and a 0.1 Hz DLL at one chip
early-late spacing:

.. list-table::
   :header-rows: 1

   * - Coefficient
     - Value
     - Shift
     - Real value
   * - ``K_PP``
     - 1802689006
     - 12
     - 440110
   * - ``K_PI``
     - 1804420078
     - 17
     - 13767
   * - ``K_PR``
     - 1147505205
     - 31
     - 0.5343
   * - ``K_FF``
     - 1174512601
     - 13
     - 143373
   * - ``K_FR``
     - 1285128835
     - 29
     - 2.394
   * - ``K_DP``
     - 1408750617
     - 33
     - 0.1640
   * - ``K_DI``
     - 0
     - 0
     - 0

Aiding word
-----------

The loop keeps, per channel, the aiding word in force and one pending word with
its block. A START puts ``loop_cmd_aiding`` in force and clears the pending
word. STOP and a time break clear both. An accepted AIDING command
(``loop_aid_valid``) makes ``loop_aid_word`` the pending word with block
``loop_aid_block``, and replaces a pending word that has not yet taken effect.

Once an integration has passed the integration stage's check of its channel,
the loop asks for its word with the block ``k`` of the integration's last dump.
If a word is pending and ``(k - b) mod 2^32 < 2^31`` for its block ``b``, the
integration uses the pending word, which then becomes the word in force.
Otherwise it uses the word in force. The word is asked for exactly once per
integration, in the integration stage's second cycle, and the answer comes a
cycle later.

The word used decides the gating of the filter inputs (see "Loop filters"), the
``AIDED`` status bit, whether a wipe-mismatch detection enters the wipe fallback
(see "Wipe-mismatch detector") and whether the integration writes a record.
Every discriminator, lock flag and C/N0 estimate is computed whatever the word,
and a correction is written for every processed integration as before. For
example, a channel in mode FLL_PLL with the word ``0xC`` (``RECORD``, ``CARRIER``
2) updates with ``pk = fk = 0`` and ``dk = D``. Its corrections then have ``dR``
of 0, its status words have ``AIDED`` set, and its records show ``GATE_DLL``
alone.

Discriminator records
---------------------

Every processed integration whose word has ``RECORD`` set forms one record in
the cycle of its ``lstat_valid`` pulse. The fields and their layout are those of
the record table (Vector-tracking aiding, "Discriminator records"). Their
sources in the loop are these:

* ``PHI``, ``FE`` and ``DISC_CODE`` are ``phi``, ``fe`` and ``D`` before the
  gating. ``PROMPT_I`` and ``PROMPT_Q`` are the 41-bit prompt sums after the
  wipe, and ``NOISE`` is ``aN`` after this integration's update.
* ``DFREQ``, ``DRATE`` and ``DCODE`` are ``dF``, ``dR`` and ``dG`` of this
  update, and ``SEQ`` is the ``SEQ`` of its correction. In mode OFF no
  correction is written, so these fields hold what the update computed and
  ``SEQ`` holds the last correction's count.
* ``GATE_PLL``, ``GATE_FLL`` and ``GATE_DLL`` are set when ``pk``, ``fk`` and
  ``dk`` were taken from the errors, ``FE_VALID`` is the validity of ``fe``,
  and ``LSTAT`` is this integration's ``lstat_data``.
* ``BLOCK``, ``PERIOD``, ``COUNT``, ``CODE_DLL``, ``FREQ_O`` and ``RATE_O``
  come from the closing dump. ``COUNT`` is twice the epoch's tracking index on
  L1 and the index itself on L5, chosen by the dump's band flag
  (``CPG_DFLAG_BAND``).
* ``LOST`` is filled in by the record path, which keeps the loss counts.

The record path holds eight records and writes each to ring 132 as one entry of
8 beats, as write client 2 of the bus. A record that finds the FIFO full is
dropped, and one the ring refuses or answers with an error is lost, both counted
in the channel's loss count and in ``RECORDS_LOST``. A record written without an
error is counted in ``RECORDS`` and pulses RECORD.

Corrections
-----------

The correction table holds two entries per channel, one for due blocks with
bit 0 clear and one for due blocks with bit 0 set. When the mode is not OFF,
every processed integration writes the entry of its due block's parity
(``CPG_CORR_*``):

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``SEQ``
     - the channel's correction count, 1 for the first entry of a run, then
       incremented by one (modulo 256) for each entry
   * - ``RUN``
     - the channel's run
   * - ``BLOCK``
     - the due block, ``k + 2`` of the integration's last dump
   * - ``DFREQ``
     - ``dF``, added by the lane to ``F_o``
   * - ``DRATE``
     - ``dR``, sign-extended by the lane and added to ``R_o``
   * - ``DCODE``
     - ``dG``, added by the lane to ``G_dll``

The entry is written in the cycle of the integration's ``lstat_valid`` pulse. A
lookup returns the channel's entry of the parity given by ``ctab_req_parity``,
and one accepted after that pulse returns the new entry. The four ports share
one read of the table per cycle and are served round-robin, so a request waits
at most three cycles for ``ctab_req_ready``, and each accepted request is
answered exactly two cycles later. A lookup accepted in the cycle of the write
returns the old entry, and the lane sees the new one at its next lookup of that
parity.

Two entries per channel are enough. Code periods are longer than 1055 tracking
samples (see the correlator's limits), so a channel has at most one code epoch
per block and its integrations end in different blocks. Consecutive corrections
therefore have different due blocks, and one due at k + 2 is never replaced by
the next, due at k + 3 or later, before the lane looks it up in block k + 2.

A START command (``loop_cmd_kind`` START) clears both entries of its channel,
so they read as zero (run 0) until the loop writes them again. A write of the
channel in the same cycle is of the run the START ends and is cleared too. An
entry not written since reset also reads as zero.

Wipe-mismatch detector
----------------------

A stream that is off by one symbol or more turns the wipe into a random sign,
so consecutive wiped prompts often point half a cycle apart. The detector counts
these jumps. An integration is checked when the mode is not OFF, ``fe`` is
valid, and both it and the previous integration are wiped. For each check the
window count ``wc`` is incremented, and the mismatch count ``mc`` is
incremented if ``|fe| >= 2^22`` (a quarter cycle or more). Then:

* if ``mc > MM_THRESH`` the sticky ``MISMATCH`` status bit is set,
  ``MISMATCHES`` is incremented, ``CPG_IRQ_WIPE_MISMATCH`` is pulsed, and
  ``wc`` and ``mc`` are cleared. The channel also enters wipe fallback, unless
  ``CODE`` or ``CARRIER`` of the integration's aiding word is not 0;
* otherwise, if ``wc`` reaches ``MM_WINDOW`` (0 is taken as 1), ``wc`` and
  ``mc`` are cleared.

A channel that software holds through the aiding word trips the detector by
chance at low C/N0, so for such a channel the loop only reports, and software
decides. A fallback entered before the word changed stays until it is ended as
below.

In wipe fallback the intake stage stops wiping, so the PLL runs as a Costas loop
and the FLL as a two-quadrant one. The fallback lasts until the next START,
until software writes 1 to the ``MISMATCH`` status bit, or until ``ASSIST_EN``
is written from 0 to 1. Each of these also clears the ``MISMATCH`` bit. With the reset values (window 128, threshold 44) a
correct stream at 18 dB-Hz with 20-ms integrations and 20-ms symbols gives about
20 counts per window (a false detection about once in 2 x 10^7 windows), and a
stream off by one symbol about 64, so it is found within one or two windows.

Lock detectors and C/N0
-----------------------

These use the prompt and noise sums of the integration reduced to 29 bits:
``PI = P_I >>> 12``, ``PQ = P_Q >>> 12``, ``NI = N_I >>> 12``,
``NQ = N_Q >>> 12`` (prompt after the wipe).

C/N0
~~~~

The estimator compares the prompt power with the noise-tap power, which holds
noise only and has the same noise level:

.. code-block:: text

  Pp = PI^2 + PQ^2,   Np = NI^2 + NQ^2
  first integration of a run:  aP = Pp,  aN = Np
  later:  aP = aP + ((Pp - aP) >>> CN0_AVG),  aN = aN + ((Np - aN) >>> CN0_AVG)

``aP`` and ``aN`` are unsigned 64-bit and the differences are taken signed
before the shift. The estimate in 2^-8 dB-Hz is

.. code-block:: text

  if aP > aN and aN > 0:
    cn0 = Lg(aP - aN) - Lg(aN) - Lg(M) + CN0_OFFSET,  limited to 0 .. 65535
  else:
    cn0 = 0

``(aP - aN) / aN`` estimates C/N0 times the integration time, so ``CN0_OFFSET``
is ``10 log10(1 / Tc)`` for a code period of ``Tc`` seconds, 7680 for 1 ms.

The log table gives ``Lg(x) = 10 log10(x)`` in 2^-8 dB for an unsigned
``x > 0``. With ``e`` the position of the highest set bit of ``x`` and ``f`` the
6 bits below it (zeros fill in below bit 0 when ``e < 6``):

.. code-block:: text

  Lg(x) = ((e * 197283) >> 8) + LT[f],   LT[f] = round(256 * 10 log10(1 + f / 64))

  LT =   0,  17,  34,  51,  67,  84, 100, 115, 131, 146, 161, 176, 191, 206, 220, 234,
       248, 262, 276, 289, 302, 315, 328, 341, 354, 367, 379, 391, 403, 415, 427, 439,
       451, 462, 474, 485, 496, 507, 518, 529, 540, 550, 561, 571, 582, 592, 602, 612,
       622, 632, 642, 652, 661, 671, 680, 690, 699, 708, 717, 726, 735, 744, 753, 762

For example ``Lg(20) = 3082 + 248 = 3330`` (13.008 dB).

Phase lock and amplitude
~~~~~~~~~~~~~~~~~~~~~~~~

The phase-lock detector compares the narrow-band averages ``aI`` of ``|PI|``
and ``aQ`` of ``|PQ|``. They start from the first integration's values and then
follow ``a = a + ((|v| - a) >>> LOCK_AVG)``, 29 bits unsigned. The test passes
when ``16 * aI > PL_RATIO * aQ``. With ``PL_RATIO = 24`` the in-phase part must
be 1.5 times the quadrature part.

The in-phase amplitude ``aS`` for the linear phase error is kept on the full
41-bit prompt. Its input ``v`` is ``P_I`` for a wiped integration and ``|P_I|``
otherwise, it starts from the first integration's ``v``, and then follows
``aS = aS + ((v - aS) >>> AMP_AVG)``, signed.

Frequency and code lock
~~~~~~~~~~~~~~~~~~~~~~~

The frequency test passes when ``fe`` is valid and ``|fe| <= FL_THRESH``. The
code test passes when ``cn0 >= CL_THRESH``.

Each of the three detectors has a flag and an 8-bit count, both 0 after START.
While the flag is clear, a pass increments the count and a fail clears it, and
the flag is set (and the count cleared) when the count reaches ``LOCK_IN``.
While the flag is set, a fail increments the count and a pass clears it, and
the flag is cleared (and the count cleared) when the count reaches
``LOCK_OUT``. ``LOCK_IN`` and ``LOCK_OUT`` of 0 are taken as 1.

The channel is lost once code lock has been set in the run and is now clear.

Order in the integration stage
------------------------------

For one integration: discriminators (``theta``, ``phi``, ``fe``, ``D``),
filters and correction, wipe-mismatch check, previous-prompt update, averages
(``aP``, ``aN``, ``aI``, ``aQ``, ``aS``), C/N0, lock detectors, status. The
linear phase error uses the phase-lock flag and ``aS`` from before this
integration. The phase test uses the averages after this integration's update,
and the code test uses this integration's ``cn0``.

Loop status
-----------

After every processed integration, the loop pulses ``lstat_valid`` for one cycle
with the channel and ``lstat_data``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``CN0``
     - ``cn0``
   * - 16
     - ``PHASE_LOCK``
     - phase-lock flag
   * - 17
     - ``FREQ_LOCK``
     - frequency-lock flag
   * - 18
     - ``CODE_LOCK``
     - code-lock flag
   * - 19
     - ``BIT_SYNC``
     - bit sync declared, as left by the integration's last dump
   * - 20
     - ``LOST``
     - code lock was set in this run and is now clear
   * - 21
     - ``WIPE_MISMATCH``
     - the channel is in wipe fallback, after this integration's check
   * - 22
     - ``ASSIST_UNDERRUN``
     - some dump of the integration found its word missing
   * - 23
     - ``COSTAS``
     - the integration was not wiped
   * - 24
     - ``AIDED``
     - ``CODE`` or ``CARRIER`` of the integration's aiding word is not 0
   * - 31:25
     -
     - 0

Registers
---------

Global registers lie at ``0x0400``. Counters are 32 bits, wrap, are cleared by
reset and are read-only. A write to a read-only register or an access to an
offset not listed answers SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - ``0x00``
     - ``AVG_CTRL``
     - RW
     - ``CN0_AVG`` [3:0] (5), ``AMP_AVG`` [7:4] (5), ``LOCK_AVG`` [11:8] (3)
   * - ``0x04``
     - ``LOCK_CTRL``
     - RW
     - ``PL_RATIO`` [7:0] (24), ``LOCK_IN`` [15:8] (8), ``LOCK_OUT`` [23:16] (16)
   * - ``0x08``
     - ``FL_THRESH``
     - RW
     - [23:0] in 2^-24 cycle (838861, 0.05 cycle)
   * - ``0x0C``
     - ``CL_THRESH``
     - RW
     - [15:0] in 2^-8 dB-Hz (6400, 25 dB-Hz)
   * - ``0x10``
     - ``BS_THRESH``
     - RW
     - [7:0] (16)
   * - ``0x14``
     - ``MM_CTRL``
     - RW
     - ``MM_WINDOW`` [7:0] (128), ``MM_THRESH`` [15:8] (44)
   * - ``0x20``
     - ``DUMPS``
     - RO
     - dumps accepted: every dump taken from the lanes, stale, partial and
       invalid ones included
   * - ``0x24``
     - ``INVALID``
     - RO
     - invalid dumps
   * - ``0x28``
     - ``STALE``
     - RO
     - stale dumps
   * - ``0x2C``
     - ``PARTIAL``
     - RO
     - partial dumps
   * - ``0x30``
     - ``INTEGRATIONS``
     - RO
     - integrations processed
   * - ``0x34``
     - ``DISCARDED``
     - RO
     - incomplete integrations
   * - ``0x38``
     - ``UNDERRUNS``
     - RO
     - dumps that found their word missing
   * - ``0x3C``
     - ``MISMATCHES``
     - RO
     - wipe-mismatch detections
   * - ``0x40``
     - ``FETCH_ERRORS``
     - RO
     - assistance requests ended with an error
   * - ``0x44``
     - ``RECORDS``
     - RO
     - records written to ring 132 without an error
   * - ``0x48``
     - ``RECORDS_LOST``
     - RO
     - records dropped at the FIFO, refused by the ring or answered with an
       error

Channel ``c`` has 64 bytes at ``0x6000 + 64c``. Offset ``0x0C`` is unmapped,
and every offset of a channel at or above the build's channel count answers
SLVERR. ``CTRL`` and ``ASSIST_START`` are reset. The coefficient
registers and ``CN0_OFFSET`` are held in RAM and are not reset, so software must
write them before it starts the channel. Unused bits read as 0, and a write to
``STATUS`` changes only the two W1C bits.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - ``0x00``
     - ``CTRL``
     - RW
     - ``INT_LEN`` [4:0] (1), ``SYM_LEN`` [12:8] (20), ``ASSIST_EN`` [16] (0)
   * - ``0x04``
     - ``ASSIST_START``
     - RW
     - ``S``, period count at which symbol 0 starts (0)
   * - ``0x08``
     - ``CN0_OFFSET``
     - RW
     - [15:0], signed, 2^-8 dB
   * - ``0x10`` to ``0x28``
     - ``K_PP``, ``K_PI``, ``K_PR``, ``K_FF``, ``K_FR``, ``K_DP``, ``K_DI``
     - RW
     - signed 32-bit coefficients
   * - ``0x2C``
     - ``SHIFT_P``
     - RW
     - ``S_PP`` [5:0], ``S_PI`` [13:8], ``S_PR`` [21:16]
   * - ``0x30``
     - ``SHIFT_FD``
     - RW
     - ``S_FF`` [5:0], ``S_FR`` [13:8], ``S_DP`` [21:16], ``S_DI`` [29:24]
   * - ``0x34``
     - ``STATUS``
     - RO, W1C
     - ``ACTIVE`` [0], ``MODE`` [2:1], ``RUN`` [15:8], ``BIT_SYNC`` [16],
       ``EDGE`` [21:17], ``UNDERRUN`` [24] (W1C), ``MISMATCH`` [25] (W1C)
   * - ``0x38``
     - ``LSTAT``
     - RO
     - the channel's last ``lstat_data`` of the run, 0 after START
   * - ``0x3C``
     - ``AIDING``
     - RO
     - the word in force [3:0], the pending word [7:4], a word is pending [8]

Writing ``CTRL`` with ``ASSIST_EN`` set while it was clear restarts the stream at
word 0 and clears the channel's ``UNDERRUN`` bit, its underrun state and its
wipe fallback. Writing 0 to
it stops the fetches. Software should change ``ASSIST_START`` and ``SYM_LEN``
only while ``ASSIST_EN`` is clear. Writing 1 to ``MISMATCH`` in ``STATUS`` ends
the wipe fallback as well as clearing the bit.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a command and a dump or integration of the same channel inside the loop
     - START and STOP drop it. A mode change applies to it or not, and the order
       is free.
   * - a register write and an integration in the integration stage
     - the integration uses the old or the new value, and the order is free.
       Software changes coefficients between integrations.
   * - a register write and a dump in the intake stage
     - the same, for ``CTRL`` and ``ASSIST_START``
   * - an interrupt event and a W1C write of the same sticky bit
     - the event wins and the bit stays set
   * - a correction write and a lookup of the same entry
     - the lookup returns the old entry
   * - an assistance word arriving and a dump needing it
     - the dump sees the word only if the request's ``rd_done_valid`` came
       first
   * - an AIDING command and an integration of the same channel inside the
       loop
     - the integration asks for its word once it has passed the integration
       stage's check. A command before that is seen, a later one is not.
       Because the command's block lies ahead of the integration's last dump,
       only a replaced pending word can make a difference.
   * - a use of the aiding word and a START, STOP or time break in one cycle
     - the use sees the words of the cycle before, and the command then sets
       them
   * - a record and a full record FIFO or a refusing ring
     - the record is dropped and counted, and the loop goes on

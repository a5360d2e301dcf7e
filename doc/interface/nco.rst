NCO rules
---------

Every carrier and code NCO in the block (correlator lanes, search slots and the
handover engine) follows the rules below bit for bit, and so does the reference
model. All arithmetic is two's complement with wrap-around at the stated width,
and ``>>>`` is an arithmetic (flooring) right shift.

Tracking samples and blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~

NCOs count tracking samples of their band. The tracking index ``m`` of a band
sample with receiver count ``N`` is ``N >> 1`` on L1 (tracking sample ``m`` is
the sum of band samples ``2m`` and ``2m + 1``) and ``N`` on L5. Block ``k`` holds
tracking samples ``1024k`` to ``1024k + 1023``. Every switch sample, start block
and epoch given to the block in receiver count is converted to a tracking index
the same way, which is why segment starts and epochs must be even.

State and formats
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - LSB
     - Meaning
   * - ``P``
     - 96, signed
     - 2^-64 cycle
     - carrier phase, 32 integer and 64 fraction bits
   * - ``F_p``, ``F_o``
     - 64, signed
     - 2^-64 cycle per sample
     - prediction and offset parts of the carrier frequency
   * - ``R_p``, ``R_o``
     - 64, signed
     - 2^-72 cycle per sample squared
     - prediction and offset parts of the carrier rate
   * - ``J``
     - 32, signed
     - 2^-72 cycle per sample squared, per block
     - jerk term of the prediction
   * - ``C``
     - 32 + 14 + 40
     - 2^-40 chip
     - code phase as period count (unsigned), chip index below ``L``, fraction
   * - ``G``
     - 40, unsigned
     - 2^-40 chip per sample
     - code rate, constant between recomputations
   * - ``G_seg``, ``G_dll``
     - 32, signed
     - 2^-40 chip per sample
     - prediction and loop parts of the code rate
   * - ``G_nom``
     - 40, unsigned
     - 2^-40 chip per sample
     - nominal code rate of the target
   * - ``K_aid``
     - 32, unsigned
     - 2^-38 chip per carrier cycle
     - carrier aiding ratio (1/1540 for L1 C/A, 1/115 for L5)
   * - ``L``
     - 14
     - chip
     - primary code length, 1 to 10,230

The carrier frequency is ``F = F_p + F_o`` (64 bits, wrapping). The prediction
part ``F_p``, ``R_p``, ``J`` and ``G_seg`` comes from the segments. The offset
part ``F_o``, ``R_o`` and ``G_dll`` holds the handover bin and rate and the
loop's corrections, and is never touched by a segment switch.

Order of events at one sample
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At tracking sample ``m`` the following happens, in this order, before the sample
is used:

1. Block start (``m mod 1024 = 0``): ``R_p = R_p + J``. Then the loop correction
   due at this block, if any, is added to the offset part:
   ``F_o = F_o + dF``, ``R_o = R_o + dR``, ``G_dll = G_dll + dG``.
2. Segment switch (``m`` equals the switch sample of the next segment):
   ``F_p``, ``R_p``, ``J`` and ``G_seg`` are loaded from the segment. ``P``,
   ``C`` and the offset part continue.
3. If step 1 or step 2 happened, ``G`` is recomputed:
   ``G = (G_nom + ((F * K_aid) >>> 62) + G_seg + G_dll) mod 2^40``, with ``F``
   the frequency after steps 1 and 2 and the product taken exact (signed 64 by
   unsigned 32 bits) before the shift.
4. Sample ``m`` is used. Its carrier phase is ``P(m)`` and its code phase is
   ``C(m)``. A measurement snapshot at ``m`` reports this state.
5. Step to ``m + 1``::

     P   = P + F                       (F sign-extended to 96 bits)
     F_p = F_p + (R_p >>> 8)
     F_o = F_o + (R_o >>> 8)
     x   = chip * 2^40 + frac + G
     if x >= L * 2^40:  x = x - L * 2^40,  period = period + 1
     chip = x >> 40,  frac = x mod 2^40

   Sample ``m + 1`` is a code epoch when the period count was incremented.

Note that ``P`` adds the whole 64-bit fraction of ``F``, and ``F`` adds the rate
shifted to its own LSB. Nothing is truncated inside a piece, so the closed form
below is exact and the handover engine reaches the same bits as the lanes.

A segment whose switch sample is already earlier than the first sample of the
block in which a lane or slot first holds it is late. It is applied at that
block's start, as step 2 of the block's first sample, and the SEG_LATE flag and
interrupt are raised.

A START command replaces the whole state at the first sample of its block
instead of step 1. Step 2 still applies at that sample if a switch falls on it.

At most one block start, one segment switch, one code epoch and one measurement
epoch can fall on a sample, because code periods are longer than 1055 tracking
samples (correlator, "Limits") and epoch periods and segment lengths are at
least 1 ms.

Closed form
~~~~~~~~~~~

Over ``n`` steps of one piece (no event in between), with ``r_p = R_p >>> 8``
and ``r_o = R_o >>> 8``::

  P   = P + n*F + n*(n-1)/2 * (r_p + r_o)
  F_p = F_p + n*r_p
  F_o = F_o + n*r_o
  chip.frac = chip.frac + n*G, with at most one wrap at L per block

Replica
~~~~~~~

Code value ``c[i]`` is +1 for a chip bit 0 and -1 for a chip bit 1. The replica
``r(m)`` of sample ``m`` averages the code over a window of one sample centred
on ``C(m)``, with the share of the window past a chip (or BOC half-chip) edge
weighted in 32nds. This gives the code discriminator sub-sample resolution at
any Doppler, including zero.

Let ``h = C(m) + (G >> 1)``, with chip index ``ch`` (taken modulo ``L`` after
the addition) and fraction ``f`` (40 bits).

* BPSK: ``f1 = f``, ``a = c[(ch - 1) mod L]``, ``b = c[ch]``.
* BOC(1,1), sine phased: if ``f >= 2^39`` then ``f1 = f - 2^39``,
  ``a = c[ch]``, ``b = -c[ch]``. Otherwise ``f1 = f``,
  ``a = -c[(ch - 1) mod L]``, ``b = c[ch]``.

If ``f1 < G`` and ``a != b`` the window holds an edge, and with
``w = min(32, (f1 * W + 2^39) >> 40)`` the replica is
``r = a * (32 - w) + b * w``. Otherwise ``r = 32 * b``. ``W`` is 640 on L1 (20
samples per chip) and 128 on L5 (4 samples per chip). ``r`` lies in -32 to +32.

The weight is rounded to the nearest 32nd. Truncating it would move a replica
edge late by up to one weight step (1/32 sample), half a step on average, and
at zero Doppler, where the edges keep their place in the sample grid, the DLL
would settle off the truth by that much (up to 0.008 chip on L5). A weight of
32 gives the same value as a window without an edge.

Correlator taps
~~~~~~~~~~~~~~~

The taps are the replica stream offset by whole samples: very early
``r(m + D2)``, early ``r(m + D1)``, prompt ``r(m)``, late ``r(m - D1)`` and very
late ``r(m - D2)``, with ``1 <= D1 < D2 <= 31`` samples programmed per channel.
The replica of a sample before the channel's start sample is 0. The noise tap is
``32 * (1 - 2 * s[22])`` from a 23-bit Fibonacci LFSR per channel
(``x^23 + x^18 + 1``: the new bit ``s[22] ^ s[17]`` is shifted in at bit 0 each
sample), seeded by the START command (a zero seed is replaced by 1).

Carrier wipe-off uses the top six fraction bits ``k = P[63:58]`` and the table
``cos_k = round(31 * cos(2*pi*(k + 0.5)/64))``,
``sin_k = round(31 * sin(2*pi*(k + 0.5)/64))``:

.. code-block:: text

  I_w = I * cos_k + Q * sin_k
  Q_w = Q * cos_k - I * sin_k

The samples ``I``, ``Q`` are the tracking stream's (L1 pair sums of levels
``2c + 1``, -30 to +30; L5 levels, -15 to +15; a missing sample is 0). Each of
the six taps accumulates ``I_w * tap`` and ``Q_w * tap`` in 36-bit signed sums.

Dumps
~~~~~

A dump closes at every code epoch of the prompt. It holds the six complex sums
of the samples from the previous epoch (or the start sample) up to the sample
before the epoch, each multiplied by the secondary chip of the period that
ended, together with that period's count, the epoch's tracking index and the
block ``k = m >> 10`` of the epoch sample. The secondary chip is
``c_sec[index]`` with the index counting periods modulo the secondary length
(+1 when the length is 0). The first dump after a start is flagged partial, and
a dump with any sample in an invalid block is flagged invalid.

Measurement snapshots
~~~~~~~~~~~~~~~~~~~~~

A measurement epoch at receiver count ``N_e`` falls on tracking sample
``m_e = N_e`` (L5) or ``N_e >> 1`` (L1). The snapshot reports the state of
step 4 at ``m_e``:

.. list-table::
   :header-rows: 1

   * - Field
     - L5
     - L1
   * - code phase
     - ``C(m_e)``, fraction truncated to 32 bits
     - ``C(m_e) - G/4``, computed exactly in 2^-42 chip (borrowing from the chip
       index and period count), fraction truncated to 32 bits
   * - carrier phase
     - ``P(m_e) >> 32`` (32 integer and 32 fraction bits)
     - ``(4 * P(m_e) - F) >> 34``, in the same format
   * - Doppler
     - ``F >>> 32``
     - ``F >>> 32``
   * - code rate
     - ``G >> 8``
     - ``G >> 8``

The L1 correction is there because an L1 tracking sample is centred half a band
sample after band sample ``2m``, so the state at ``m_e`` belongs to a point a
quarter of a tracking sample later than ``N_e``.

Codes and target configuration
==============================

``cpg_gen`` keeps what every target needs to generate its replica: a small
configuration record and two code slots. The lanes, the search slots and the
handover engine read them through lookup ports, and software writes them
through registers. A C/A fill engine writes GPS and SBAS C/A codes into a slot
on command, so only codes of other signals have to be loaded by software. The
unit also provides the NCO arithmetic modules that the lanes, the search slots
and the handover engine instantiate. The closed-form jump used by the handover
engine and the search slots is described at the end of this page.

Targets
-------

A target is a tracking channel or a search slot. Channels come first and the
two search slots follow them.

.. list-table::
   :header-rows: 1

   * - Build
     - Channels
     - Slot 0
     - Slot 1
   * - L1
     - 0 to 23, L1
     - target 24, L1
     - target 25, L1
   * - L1/L5
     - 0 to 23 L1, 24 to 35 L5
     - target 36, L1 or L5
     - target 37, L1

Target configuration
--------------------

Each target has the registers below at ``0x3000 + 64 * t``. An offset not in
the table, a target beyond the build and a write to a read-only register answer
SLVERR. Values outside a field's range are clamped when written, so a read
returns what the lanes will use. ``CODE_LEN`` and ``SEC_LEN`` clamp the whole
written word, and the other fields ignore the bits above them.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Access
     - Meaning
   * - ``0x00``
     - ``CODE_LEN``
     - 13:0
     - RW
     - primary code length ``L`` in chips, 1 to 10,230 (0 is taken as 1)
   * - ``0x04``
     - ``SEC_LEN``
     - 11:0
     - RW
     - secondary code length, 0 to 2,048 (0 means no secondary code)
   * - ``0x08``
     - ``BOC``
     - 0
     - RW
     - 1 = BOC(1,1) subcarrier
   * - ``0x0C``
     - ``BAND``
     - 0
     - RO, RW on slot 0 of the L1/L5 build
     - 0 = L1, 1 = L5
   * - ``0x10``
     - ``KAID``
     - 31:0
     - RW
     - ``K_aid``, 2^-38 chip per carrier cycle
   * - ``0x14``
     - ``CODE_NOM_LO``
     - 31:0
     - RW
     - ``G_nom`` bits 31:0, 2^-40 chip per sample
   * - ``0x18``
     - ``CODE_NOM_HI``
     - 7:0
     - RW
     - ``G_nom`` bits 39:32

The reset values depend on the band of the target.

.. list-table::
   :header-rows: 1

   * - Field
     - L1 targets
     - L5 channels
   * - ``CODE_LEN``
     - 1,023
     - 10,230
   * - ``SEC_LEN``, ``BOC``
     - 0
     - 0
   * - ``KAID``
     - 178,492,147 (2^38 / 1540)
     - 2,390,242,669 (2^38 / 115)
   * - ``G_nom``
     - 54,975,581,389 (0.05 chip per sample)
     - 2^38 (0.25 chip per sample)


Slot 0 of the L1/L5 build resets to L1. Its band, like the rest of a target's
configuration, should only be changed while the target is idle. A lookup that
meets a register write sees the old or the new value of each field.

Configuration lookups
~~~~~~~~~~~~~~~~~~~~~

Seven clients read the configuration through the ``tcfg`` port: the lanes
(clients 0 to 3), the search slots (4 and 5) and the handover engine (6). The
answer is the ``CPG_TCFG`` word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 13:0
     - ``CODE_LEN``
   * - 25:14
     - ``SEC_LEN``
   * - 26
     - ``BOC``
   * - 27
     - ``BAND``
   * - 63:32
     - ``KAID``
   * - 103:64
     - ``G_nom``
   * - other
     - 0

The clients and register reads share one table read, granted round-robin. A
request is accepted within 8 cycles and answered exactly 2 cycles after the
cycle in which it was accepted, so answers come back in order. A target beyond
the build reads as all zeros. A lookup accepted after a register write has been
answered sees that write.

Code memory
-----------

Every target owns a primary slot of up to 10,230 chips and a secondary slot of
up to 2,048 chips. Chip ``i`` of a slot is bit ``i mod 64`` of word ``i / 64``
of the slot, and a chip bit of 0 stands for +1 and 1 for -1. All slots sit in
one single-port RAM of 64-bit words:

.. list-table::
   :header-rows: 1

   * - Slot
     - Words
     - RAM address of word ``w``
   * - primary
     - 0 to 159
     - ``192 * t + w``
   * - secondary
     - 0 to 31
     - ``192 * t + 160 + w``

The memory is not initialized. Software loads every code it uses, and a
channel or search that runs on a slot nobody wrote correlates against whatever
the RAM holds.

Code lookups
~~~~~~~~~~~~

Six clients read words through the ``code`` port: the lanes (clients 0 to 3) and
the search slots (4 and 5). A request names the target, the slot
(``code_req_secondary``) and the word within the slot. A target beyond the build,
a primary word above 159 or a secondary word above 31 is answered with a word
of zeros.

The RAM port serves one access per cycle. A round-robin arbiter shares it among
the six clients, the register window and the fill engine, so a request is
accepted within 8 cycles of being raised, whatever the other seven do. A read
is answered exactly 3 cycles after the cycle in which it was accepted, which
puts every answer at most 11 cycles after the request was first raised.

Register window
~~~~~~~~~~~~~~~

Software reaches the code memory through the registers of the unit's region.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Bits
     - Access
     - Meaning
   * - ``0x0700``
     - ``CODE_TARGET``
     - 5:0
     - RW
     - target of the window and of the fill command
   * - ``0x0704``
     - ``CODE_SELECT``
     - 0
     - RW
     - 0 = primary slot, 1 = secondary slot
   * - ``0x0708``
     - ``CODE_INDEX``
     - 13:5
     - RW
     - chip index of the window, a multiple of 32 (bits 4:0 read as 0)
   * - ``0x070C``
     - ``CODE_DATA``
     - 31:0
     - RW
     - chips ``CODE_INDEX`` to ``CODE_INDEX + 31``, bit ``j`` holding chip
       ``CODE_INDEX + j``
   * - ``0x0710``
     - ``FILL_CMD``
     - 7:0
     - RW
     - PRN to fill; a write starts the fill, a read returns the last PRN written
   * - ``0x0714``
     - ``FILL_STATUS``
     - 2:0
     - RO
     - bit 0 busy, bit 1 done, bit 2 refused

Every read or write of ``CODE_DATA`` moves ``CODE_INDEX`` on by 32 chips, and
past the end of the slot (chip 10,240 of a primary slot, 2,048 of a secondary
one) it wraps to 0. The window covers the whole 64-bit word, so a primary slot
can be read and written up to chip 10,239. An access with ``CODE_TARGET``
beyond the build, or with ``CODE_INDEX`` outside the selected slot, answers
SLVERR and leaves the index where it was.

A write of ``CODE_DATA`` reads the 64-bit word, replaces the addressed half and
writes the word back. The fill engine is held off from the read until the
write, so a fill word can't land in between. A read of ``CODE_DATA`` is answered
within 13 cycles and a write within 21, well inside the register port's limit.
A lane or search slot reading a word that software is rewriting gets the old or
the new word, so codes should be loaded while their target is idle.

Loading a random code
~~~~~~~~~~~~~~~~~~~~~

A 4,092-chip code for target 30 (``code[i]``, 0 or 1 per chip) with a
25-chip secondary code takes these writes:

.. code-block:: text

  CODE_TARGET = 30
  CODE_SELECT = 0
  CODE_INDEX  = 0
  for k in 0 .. 127:                      # 128 * 32 = 4,096 chips
      CODE_DATA = sum(code[32k + j] << j for j in 0 .. 31, 32k + j < 4092)
  CODE_SELECT = 1
  CODE_INDEX  = 0
  CODE_DATA   = sum(secondary[j] << j for j in 0 .. 24)
  0x3000 + 64 * 30 + 0x00 (CODE_LEN) = 4092
  0x3000 + 64 * 30 + 0x04 (SEC_LEN)  = 25
  0x3000 + 64 * 30 + 0x08 (BOC)      = 1      # for a BOC(1,1) signal

Chips beyond ``CODE_LEN`` are never used, so they can be left as they are.
Reading the slot back works the same way with reads of ``CODE_DATA``.

C/A fill
--------

Writing a PRN to ``FILL_CMD`` fills the primary slot of ``CODE_TARGET`` with the
1,023 chips of that PRN's C/A code. The engine runs the G1 register
(``1 + x^3 + x^10``) and the G2 register (``1 + x^2 + x^3 + x^6 + x^8 + x^9 +
x^10``) from all ones at one chip per cycle, and writes each 64-chip word as it
completes (chip 1,023 of word 15 is written as 0). GPS PRNs 1 to 32 take the G2
output through their two phase-selector taps and SBAS PRNs 120 to 158 take it
delayed by their G2 delay, as IS-GPS-200 (Navstar GPS Space Segment/Navigation
User Segment Interfaces) assigns them in section 3.2.1.3, Table 3-Ia, and
section 6.3.7.1, Table 6-I. The fill leaves ``CODE_LEN`` alone, so it must be
1,023 for the target to use the code (the L1 reset value).

.. list-table::
   :header-rows: 1

   * - ``FILL_STATUS`` after a ``FILL_CMD`` write
     - busy
     - done
     - refused
   * - accepted, running
     - 1
     - 0
     - 0
   * - accepted, finished
     - 0
     - 1
     - 0
   * - PRN not in 1 to 32 or 120 to 158, or ``CODE_TARGET`` beyond the build
     - 0
     - 0
     - 1
   * - written while a fill runs: refused, and the running fill goes on
     - 1, then 0
     - 0, then 1
     - 1

A GPS fill takes about 1,050 cycles and an SBAS fill up to 2,200, a little more
when the code memory is busy. While the fill runs, a lane or slot reading the
target's primary slot gets each word either as it was before or as the fill
writes it, so a channel or search should be started on the target only after
done is set. Register accesses to the window work during a fill, but a write
to a word that the fill has not yet reached is overwritten by it.

Reset
-----

A core reset returns every target's configuration to its reset value, clears
the window registers and the fill status, and stops a running fill. The code
memory keeps its contents, apart from the slot a fill was writing, which is
left part filled. No lookup is accepted while the unit is in reset, and a
request in flight at the reset is never answered.

Closed-form NCO jump
--------------------

``cpg_gen_nco_jump`` advances a full NCO state over ``n`` samples in one step.
It takes one jump per cycle and gives the result 6 cycles later, and the result
equals ``n`` per-sample steps of the NCO rules (step 5 of Order of events at one
sample) bit for bit. The low words of ``F_p + F_o`` and of the two rate steps
are added before the first register, so ``in_state`` should come straight from
the user's registers.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``in_valid``
     - 1
     - a jump enters
   * - ``in_state``
     - 590
     - NCO state at sample ``m`` in the ``CPG_NCO`` layout
   * - ``in_code_rate``
     - 40
     - ``G`` of the piece
   * - ``in_code_len``
     - 14
     - ``L``, 1 to 10,230
   * - ``in_steps``
     - 11
     - ``n``, 0 to 1,024
   * - ``in_tag``
     - ``TAG_W``
     - carried along for the user
   * - ``out_valid``, ``out_tag``
     - 1, ``TAG_W``
     - the jump entered 6 cycles before
   * - ``out_state``
     - 590
     - state at ``m + n``
   * - ``out_wrap``
     - 1
     - the code wrapped at ``L`` (a code epoch lies in the jump)

The jump moves ``P``, ``F_p``, ``F_o`` and the code phase, with the period count
raised by one on a wrap. Every other field, the rates, the jerk, the code rate
parts, the secondary index and the noise LFSR, passes through unchanged, so the
user advances the secondary index on ``out_wrap``. The result is exact when the
three conditions below hold. The bound checker asserts the limits on ``n`` and
``L``, a chip below ``L`` and the single wrap.

* ``n`` is at most 1,024 and no block start or segment switch falls inside the
  jump;
* the code wraps at most once, so ``chip.frac + n * G`` stays below ``2 * L``
  chips, which any code period allowed by the correlator's "Limits" (longer
  than 1055 tracking samples) gives;
* ``F = F_p + F_o`` stays inside the signed 64-bit range at every step, which
  holds for any frequency under half the sample rate.

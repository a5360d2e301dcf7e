Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later on the same basis. Each row
is a failing case they showed, its severity, what we changed, and the test or
run that covers it. A row whose test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A segment switch reloaded the whole frequency and rate, so it threw away
       the loop's correction (a 5 Hz step on a 3 Hz PLL slips a cycle) and a
       handover's bin and rate (a 4-s handover across a switch armed 219 Hz
       off).
     - critical
     - The carrier NCO has a prediction part, reloaded at switches, and an
       offset part for handover and loop, which no switch touches (NCO rules).
     - TBD
   * - The lane stored back the whole context it had loaded, so a correction or
       command written while the channel was in the lane was lost.
     - critical
     - One writer per field: a correction table written only by the loop and a
       command mailbox written only by channel control, both read by the lane at
       context load. The lane keeps the last applied sequence numbers.
     - TBD
   * - A reset of one side of the sample FIFO left the other side's pointer, so
       samples were duplicated or stale, and the PPS target survived a core
       reset.
     - critical
     - The FIFO resets as one unit, the front-end restart travels in-band, a core
       reset clears the PPS target, and an assertion checks that counts rise.
     - TBD
   * - A forward steering step just after a PPS made the next second due too soon
       to hand over, and an equality compare on a passed target stopped PPS for
       good.
     - major
     - Time kept as seconds and sub-second samples, targets computed one to two
       blocks ahead, fire at or past the target with a late flag, one pulse for a
       step over several seconds.
     - TBD
   * - A core reset in the middle of an AXI burst left the memory side owed beats
       and responses.
     - major
     - ``rst_n`` resets the whole AXI interface, memory side and interconnect
       included.
     - TBD
   * - An L1 measurement reported the NCO state of a pair-sum sample centred half
       a band sample late, a 0.0125-chip bias.
     - major
     - L1 snapshots report ``C - G/4`` and ``P - F/4``, exact with two more
       fraction bits.
     - TBD
   * - A handover read the slot's live replica state, so a slot reused before the
       handover gave the wrong start.
     - major
     - Every result carries a self-contained seed, and a result table keeps the
       last four per slot. A handover of an evicted result is refused.
     - not built yet
   * - The top level costs 360,000 core cycles per simulated millisecond, so a
       200-ms run in both builds does not fit CI.
     - major
     - Truth-state starts, idle search slots, parallel builds, short epoch and
       PPS runs at the top level, long figures at unit level.
     - TBD
   * - The precision row asked for more than a bit-exact ``P += F`` can give, and
       the rate target needs a wide per-sample add.
     - minor
     - ``P`` adds the whole 64-bit fraction of ``F``, the rate is shifted to the
       frequency LSB once per sample, and wide adds are split into registered
       pieces.
     - TBD
   * - The handover engine fetched one segment at a time and judged lateness
       against the live count.
     - minor
     - Segments reach the engine through a FIFO filled by burst fetches, and
       lateness is judged against the engine's own block.
     - not built yet

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With a hard-limited replica and whole-sample taps, the code discriminator
       cannot see delays inside one sample at zero Doppler, so the bias reaches
       0.125 chip on L5 and 0.025 chip on L1.
     - major
     - The replica weights the share of each sample past a chip or BOC edge in
       32nds (NCO rules, "Replica").
     - TBD
   * - A rate resolution of 2^-56 cycle per sample squared rounds a 6 Hz/s^2 jerk
       to zero, a one-cycle error after 1 s that a model with the same widths
       does not see.
     - major
     - ``R_p``, ``R_o`` and ``J`` are held to 2^-72, and one rule (``R >>> 8``)
       takes the rate to the frequency LSB for the lanes, the slots, the
       handover engine and the model alike.
     - TBD
   * - The dechirp restarted every coherent block and non-coherent cells ignored
       code drift, so a long search smeared its peak across bins and
       hypotheses.
     - major
     - The dechirp time counts from the search start across blocks, and the
       non-coherent address is offset by the code drift implied by the cell's
       bin and rate.
     - not built yet
   * - A correction written after a channel stopped was applied to the next
       satellite started on that channel.
     - major
     - Every start takes a new run number, carried in dumps and corrections. The
       loop and the lane ignore anything from another run.
     - TBD
   * - Coherent cells and non-coherent sums could wrap silently, so a strong
       peak vanished from the list.
     - major
     - Powers are shifted right by six bits before non-coherent accumulation,
       coherent cells saturate, and saturations are counted and reported in the
       result record.
     - not built yet

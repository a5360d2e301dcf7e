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
     - ``corr_late`` and the random correlator cases (an offset part carried bit for bit across segment switches), ``loop_switch`` (a prediction step at a switch on a 3 Hz loop, no slip), ``handover_switch_error`` (bin and rate kept across a switch). At the top level, ``top_segment_*`` tracks through four segments with 6 Hz and -3 Hz prediction errors, records bit for bit with the model.
   * - The lane stored back the whole context it had loaded, so a correction or
       command written while the channel was in the lane was lost.
     - critical
     - One writer per field: a correction table written only by the loop and a
       command mailbox written only by channel control, both read by the lane at
       context load. The lane keeps the last applied sequence numbers.
     - ``corr_corr_k2`` and ``corr_model_correction_k2`` (a correction applied at block k + 2 exactly once), ``chan_race`` (commands while lanes read the mailbox).
   * - A reset of one side of the sample FIFO left the other side's pointer, so
       samples were duplicated or stale, and the PPS target survived a core
       reset.
     - critical
     - The FIFO resets as one unit, the front-end restart travels in-band, a core
       reset clears the PPS target, and an assertion checks that counts rise.
     - ``lib_fifo_async_reset*``, ``fe_fe_reset*`` and ``fe_core_reset*`` (each reset alone in mid-traffic, counts and samples checked, a sample on the first cycle after release). At the top level, ``top_resets_*`` resets each domain alone in mid-traffic and accesses a register in the first cycle the port allows after each release.
   * - A forward steering step just after a PPS made the next second due too soon
       to hand over, and an equality compare on a passed target stopped PPS for
       good.
     - major
     - Time kept as seconds and sub-second samples, targets computed one to two
       blocks ahead, fire at or past the target with a late flag, one pulse for a
       step over several seconds.
     - ``time_pps*`` (steps at N_pps - 1, N_pps and N_pps + 1, forward and backward, residual against an independent time model) and ``fe_pps*``.
   * - A core reset in the middle of an AXI burst left the memory side owed beats
       and responses.
     - major
     - ``rst_n`` resets the whole AXI interface, memory side and interconnect
       included.
     - ``bus_reset`` (a core reset with bursts outstanding both ways and an access right after). At the top level, ``top_reset_dma_*`` and ``top_reset_read_*`` reset the core with writes and segment reads in flight.
   * - An L1 measurement reported the NCO state of a pair-sum sample centred half
       a band sample late, a 0.0125-chip bias.
     - major
     - L1 snapshots report ``C - G/4`` and ``P - F/4``, exact with two more
       fraction bits.
     - The correlator lane cases of the reference model (``corr_model_*``), whose L1 snapshots carry the correction bit for bit. ``make test-bias`` runs 200 ms at 40 dB-Hz in both builds: bias +0.00015 chip (L1 build), -0.00003 chip (L1) and -0.00065 chip (L5) in the L1/L5 build.
   * - A handover read the slot's live replica state, so a slot reused before the
       handover gave the wrong start.
     - major
     - Every result carries a self-contained seed, and a result table keeps the
       last four per slot. A handover of an evicted result is refused.
     - ``acq_evict`` (five searches on one slot, the first result refused at
       handover, the other four seeds equal to their records) and
       ``handover_refused``. ``top_handover_l1`` hands a search's peak over at the
       top level.
   * - The top level costs 360,000 core cycles per simulated millisecond, so a
       200-ms run in both builds does not fit CI.
     - major
     - Truth-state starts, idle search slots, parallel builds, short epoch and
       PPS runs at the top level, long figures at unit level.
     - The simulator rate measured at the top level and the split of jobs are recorded in the test plan.
   * - The precision row asked for more than a bit-exact ``P += F`` can give, and
       the rate target needs a wide per-sample add.
     - minor
     - ``P`` adds the whole 64-bit fraction of ``F``, the rate is shifted to the
       frequency LSB once per sample, and wide adds are split into registered
       pieces.
     - ``nco_precision`` (open-loop integration over 1 s against the exact polynomial, worst 0.0011 cycle on L5). Synthesis of the correlator at 2.78 ns showed no negative slack (see the synthesis notes).
   * - The handover engine fetched one segment at a time and judged lateness
       against the live count.
     - minor
     - Segments reach the engine through a FIFO filled by burst fetches, and
       lateness is judged against the engine's own block.
     - ``handover_4s_l1`` (80,008 L1 blocks with 1-ms segments in 117,308
       cycles, 1.47 cycles per block, state bit for bit with the model).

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
       32nds, rounded to the nearest (NCO rules, "Replica").
     - The correlator lane cases check the weighted replica bit for bit (``corr_doppler_zero`` and ``corr_model_doppler_zero_wrap`` at zero Doppler). ``bias_zero_doppler`` settles the discriminator of the bit-exact correlator model at zero and 2 Hz Doppler over 16 sub-sample delays: worst 0.0018 chip (L1) and 0.0050 chip (L5), where a hard-limited replica gives 0.022 and 0.110 chip. ``make test-bias-lane`` runs the same sweep through the RTL lanes, every dump and crossing equal to the model. ``top_bias_pull_*`` (``make test-bias``) pull in from 0.1 chip at zero Doppler and settle within 0.00055 chip.
   * - A rate resolution of 2^-56 cycle per sample squared rounds a 6 Hz/s^2 jerk
       to zero, a one-cycle error after 1 s that a model with the same widths
       does not see.
     - major
     - ``R_p``, ``R_o`` and ``J`` are held to 2^-72, and one rule (``R >>> 8``)
       takes the rate to the frequency LSB for the lanes, the slots, the
       handover engine and the model alike.
     - ``nco_precision`` (a 6 Hz/s^2 jerk integrated over 1 s, worst 0.0011 cycle).
   * - The dechirp restarted every coherent block and non-coherent cells ignored
       code drift, so a long search smeared its peak across bins and
       hypotheses.
     - major
     - The dechirp time counts from the search start across blocks, and the
       non-coherent address is offset by the code drift implied by the cell's
       bin and rate.
     - The rule is in the acquisition section of the interface specification
       and in the bit-exact search model. ``acq_l1_rate`` and ``acq_l5_rate``
       (a residual rate, records bit for bit) exercise it. ``acq_drift_l5``
       runs the review's case on ``cpg_acqpost`` (64 blocks of N = 8, a bin at
       400 Hz, four hypotheses of drift, -0.136 dB from the floating-point
       detector), and ``make acq-drift-long`` the L1 case (64 blocks of 128 ms
       at 30 Hz/s, -0.151 dB). ``acq_drift_l5`` found that the partial sums of
       a block other than its last also took the drift-shifted words, so the
       cells at the edge of the hypothesis range took stale sums. That was
       fixed in the RTL.
   * - A correction written after a channel stopped was applied to the next
       satellite started on that channel.
     - major
     - Every start takes a new run number, carried in dumps and corrections. The
       loop and the lane ignore anything from another run.
     - ``corr_stale_corr`` and ``corr_model_stale_correction`` (a correction of an earlier run ignored after a restart), ``loop_stale`` (dumps of an earlier run ignored).
   * - Coherent cells and non-coherent sums could wrap silently, so a strong
       peak vanished from the list.
     - major
     - Powers are shifted right by six bits before non-coherent accumulation,
       coherent cells saturate, and saturations are counted and reported in the
       result record.
     - ``acq_saturate`` (a strong signal: partial-sum and cell saturations
       counted exactly as the model counts them and reported in the record).

Front-end statistics
--------------------

The I/Q statistics and histogram were added to the front end later, so their
specification had its own review on the same basis, with only the
requirements and the front-end section of the interface specification. Every
fix below is in the statistics section of that specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A release on the edge a window completes kept the bit set, but the copy
       could land up to 8 cycles later, so a polling driver read the first
       words of the old window and the rest of the new one.
     - critical
     - The bank write, the setting of the hold bit and the ``FE_STATS`` pulse
       fall on one edge, the ready edge, and the hold decision is taken there.
     - ``fe_stats_release_edges`` (release one edge before, on and after the
       ready edge, bank, lost count and pulses checked), ``fe_stats_held_read``
       (every word of a held bank read on the ready edge of a lost window).
   * - The hold decision point was not tied to any signal, so a verifier could
       not tell whether a release a few cycles after the last count saved the
       window or lost it.
     - major
     - The ready edge is the second edge after the one that took the window's
       last count, and a register write acts on the edge the unit takes it.
     - ``fe_stats_release_edges``, and the testbench model checks the pulse
       edge of every copy in every statistics test.
   * - A control write or a restart between a window's last count and its copy
       left open whether the window was copied, and with which sequence number.
     - major
     - A write or restart changes only later counts. The finished window is
       copied or lost with its old number, and software tells it from the new
       run by its start count.
     - ``fe_stats_ctrl_edges`` (writes one and two edges after the last count,
       same and new k, bank free and held), ``fe_stats_restart_ready``.
   * - The sequence number across an fe reset alone, its width and wrap, the
       L1 build's L5 hold bit and the reserved bits were not given.
     - minor
     - The number is 32 bits, wraps, restarts only on ``rst_n`` or a control
       write and goes on across an fe restart. The L5 hold bit of the L1 build
       and every reserved bit read 0 and are ignored.
     - ``fe_stats_restart_ready``, ``fe_stats_release_edges``,
       ``fe_stats_ctrl_edges``. The wrap at 2^32 is not tested.
   * - Two windows copied on one edge in the L1/L5 build could not give two
       pulses of one interrupt bit.
     - minor
     - ``FE_STATS`` pulses once for every edge with a copy.
     - The testbench model counts pulses per edge in every statistics test.
   * - An L1 "band sample" meant a count in one place and a pair of counts in
       another, and the text claimed the statistics saw exactly the tracking
       samples.
     - minor
     - Windows and counts are in port samples (counts) on every band, so an L1
       window of 2^k samples spans 2^(k-1) tracking samples.
     - Text only. ``top_stats_*`` check L1 windows against a model that works
       on counts.

Found later in verification
---------------------------

These faults were found by tests and proofs written from the specification
after the reviews. They are kept here with the review rows because each one
changed the design or its specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Receiver time wrapped its sub-second part at 40,920,189.11 samples, so
       every second boundary lost 189 samples and PPS fired 190 counts late.
       The time unit's testbench and checker held the same wrong constant.
     - critical
     - The constant is 40,920,000 x 2^32, and the testbench and checker derive
       it instead of repeating it.
     - ``top_pps_*`` and ``top_events_second_*``, whose model computes the
       second itself, and ``time_pps``.
   * - The search replica was taken at the middle sample of an even-length
       decimation window, half a tracking sample off every hypothesis, which
       cost up to 1.09 dB against the floating-point detector on L5.
     - major
     - The slot's code NCO starts half a step early, so the replica sits at the
       centre of its window (acquisition section of the interface
       specification).
     - The ``acq_*`` cases against the detector on the band samples,
       ``acq_l5_epoch_start`` and ``acq_l1_epoch_assist`` (a start that
       borrows from the previous code period), ``make acq-sweep``.
   * - Write-side resets of the dual-clock FIFO a few cycles apart: the write
       side takes the acknowledge of the previous request as the answer to the
       new one and clears its pointer while the read side runs, so a word
       written between the resets is delivered.
     - major
     - A side in reset keeps its request up until a ping bit has made five
       round trips through the other domain. Request and ping cross through
       synchronizers without reset, so no reset can erase or fake an answer
       that is on its way. Both sides leave the hold within 28 cycles of the
       slower clock after the later release.
     - The ``reset``, ``flush`` and ``settle`` proofs of the dual-clock FIFO
       (unbounded), ``lib_fifo_async_reset_burst``,
       ``lib_fifo_async_reset_pairs*``, ``lib_fifo_async_x_start*``, the
       checker's hold bound and stale-word assertions, and
       ``top_fe_reset_burst_*`` at the top level.
   * - A second that the PPS look-ahead found while ``PPS_EN`` was clear was
       used up, so setting ``PPS_EN`` up to 4,080 counts before that second
       fired nothing for it, against the time specification.
     - major
     - The found second is kept pending and handed to the fe side when
       ``PPS_EN`` is set while the registered live count is still short of it.
       It is dropped when the count is reached, by a newer second, a set or a
       restart.
     - ``top_pps_enable_window_*``, ``top_pps_disable_*``,
       ``time_pps_enable*`` and the checker's ``pps_pending_in_time``.
   * - The RAM wrappers read past the end of arrays whose depth is not a power
       of two, so a netlist and its RTL differed on those addresses.
     - minor
     - A flop read past the last word gives zeros, and the tile row select has
       a zero slot for every value of its field.
     - ``lib_ram`` (one read in eight past the last word), ``ram_tiles``.
   * - A correction due exactly 2^31 blocks after the block being prepared is
       held back, where the correlator's rules call it due and apply it late.
       The lane tests the sign of the block less the due block.
     - minor
     - Fixed: the lane tests the due block less the block, for corrections
       and commands alike.
     - ``corr_due_wrap``, ``corr_cmd_due_wrap`` and both proofs of
       ``corr_apply``.

Vector-tracking aiding
----------------------

The plan for vector-tracking aiding was reviewed on its own, with the
requirements, the plan and the interface specification as it stood before the
feature.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A channel tracking on 1-s orbital segments has four of them queued.
       Software enters vector mode and writes its first steering segment, which
       joins the ring behind them and switches only after all four, seconds
       later.
     - critical
     - AIDING may carry FLUSH. Queued segments switching at or after its block
       are removed and the ring's HEAD moves to its TAIL before the command is
       answered. The segment in force goes on until software's next one.
     - ``top_aiding_switch_*`` (AIDING with and without FLUSH while four orbital segments are queued, records, gating and measurement records equal to the model in both builds), ``pred_flush*``, ``pred_aiding_flush*``, ``pred_flush_wait*`` (a move taken within 35 cycles while a request waits), ``bus_ring_move*``, ``bus_move_order*`` and ``chan_aiding_flush*``.
   * - Software reads BLOCK showing ``k`` while the L5 lane is near the end of
       block ``k + 1`` and writes a segment for ``k + 2`` to an empty ring. The
       target rests up to 1,024 cycles, then 37 other targets are served one
       request at a time, and the lane looks the segment up about 1,050 cycles
       before its block, so it lands a block late with SEG_LATE.
     - major
     - The rule is stated against the band's BLOCK register with a three-block
       lead. A TAIL write wakes its target at once, and cpg_pred keeps up to four
       requests in flight, so every target is served within two blocks less a
       turn (16,900 cycles on L5).
     - ``top_fetch_all_*`` (every target given a segment at once, three blocks after ``BLOCK``, memory at 512 cycles of read latency, every segment applied on its sample, worst fetch 3,290 cycles in the L1 build and 5,303 in the L1/L5 build from the ``BLOCK`` read), ``pred_fetch_time*``, ``pred_tail_wake*`` and ``bus_tail_wake*``.
   * - The PLL has learned a 0.5 Hz/s miss into ``R_o``. With the carrier
       external ``dR`` is 0, so ``R_o`` is frozen but ``F_o`` keeps growing by
       0.5 Hz each second. Software that takes ``F_o`` as constant is a quarter
       cycle off after 1 s, and neither value can be read back.
     - major
     - Records carry ``F_o``, ``R_o`` and ``G_dll`` at the integration's last
       code epoch, carried from the lane in the dump, so any record gives the
       whole offset part.
     - ``top_aiding_switch_*`` (a take-over with a non-zero ``R_o``, offset fields equal to the model), ``loop_records*`` (carrier taken over halfway, ``R_o`` held and ``F_o`` moving in the records), ``corr_offset``, ``corr_l5_offset`` and ``corr_model_offset_epoch_corrections*``. ``top_vector_loop_*`` steers from the records' offset part.
   * - A channel held externally at 14 dB-Hz with 20-ms wiped integrations
       trips the wipe-mismatch detector by chance (13% per 2.56-s window at
       reset values) and falls back to Costas, losing the wipe on exactly the
       channels vector tracking is for.
     - major
     - While CARRIER or CODE is not 0 the detector flags and counts but never
       falls back, and LOST is reported but not acted on.
     - ``top_aiding_weak_*`` (an externally held channel through mismatch detections and a LOST indication, no fallback and no state change, a scalar channel beside it going to LOST), ``loop_aided_mismatch*``, ``loop_aided_lost*`` and ``chan_aiding_lost*``. The top-level test forces the detections at 40 dB-Hz with an unrelated assistance stream instead of running at 14 dB-Hz.
   * - A channel in vector mode is restarted by START with a scalar staged word
       and then given AIDING for a later block. The START's word waits as
       pending and the AIDING replaces it, so the new run pulls in with its
       loops off and nobody steering.
     - major
     - START and HANDOVER set the word in force at once and clear any pending
       word. Only AIDING makes a pending word.
     - ``top_aiding_restart_*`` (a START after a vector run with an AIDING pending behind it, gating of every integration equal to the model), ``top_aiding_handover_l1``, ``loop_aiding_pending*``, ``aiding_directed*`` and ``chan_aiding_handover*``.

Pulse blanking and notch filtering
----------------------------------

The plan for pulse blanking and adaptive notch filtering was reviewed on its
own, with the requirements, the plan and the interface specification of the
front end, time base and measurements as they stood before the feature.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The fe restart is raised where entries leave the crossing, while the
       PRE delay line and the pipeline still hold about 15 samples of the old
       count. After an hour (count near 1.47e11) an fe reset restarts the
       epoch tracker at 0, old counts then reach the streams, the tracker
       steps to an epoch above 1.47e11 and no record is written for an hour.
       Taking the restart at the chain's output instead filters counts 0 to
       14 with the old zero, internal value and window.
     - critical
     - The restart flag travels with its sample through the chain, each
       stage clears at the flagged sample, and every consumer of the count,
       block marks and restart takes them at the chain's output.
     - ``mit_restart_line`` (a restart with samples in the delay line after a
       large count, every mitigated sample equal to the model across the
       break), ``fe_blank_restart``, ``fe_notch_restart``, the chain proof
       ``fe_chain`` (every count leaves once, in order, with its restart
       flag), ``top_mit_fe_reset_*`` (records resume on the new count).
   * - A tone near THRESHOLD puts half the samples above it. The window
       reaches MAX_RUN and closes, the next sample below re-arms the blanker,
       and the next one above opens a window that reaches PRE samples back:
       100% blanked, an overload every 25 us.
     - major
     - After an overload blanking stays off until RELEASE consecutive samples
       fall below THRESHOLD, and the reach-back never passes the end of an
       overload or a restart.
     - ``fe_blank_tone_at`` and ``fe_blank_tone_below`` (tone at and near
       THRESHOLD, blanked share bounded, overload counts and samples equal to
       the model), ``fe_blank_run_release``, ``mit_blank_threshold``.
   * - With blanked samples fed to the notch as 0, a 400-sample window
       shrinks a locked K = 8 notch's internal value to 0.21 of itself, and
       the tone leaks out afterwards. At 3,000 windows a second the notch
       depth is capped at 22 dB.
     - major
     - A blanked sample makes the stage coast: its internal value becomes
       ``z d`` and ``z`` takes no update.
     - ``fe_notch_blanked``, ``mit_coast`` (tone and pulses together, the
       residual tone power printed, every sample equal to the model), the
       pulse-and-tone run of ``make mit-figures``.
   * - A mean over all counts of a block counts missing, gap and blanked
       samples as 0. L5 valid low for 5 ms steps the AUTO gain up 200 times to
       its limit, and 20% blanking biases the gain up 1.9 dB.
     - major
     - The AUTO gain sums magnitude and count over present, unblanked samples
       only and holds the gain when the count is below MIN.
     - ``fe_requant_held`` (long missing runs and heavy blanking, every block
       below MIN held), ``fe_requant_auto``, ``mit_auto_gain``.
   * - Changing K in ADAPT with ``d`` kept breaks the tone estimate
       ``2^-K p``: K 8 to 4 on a full-scale tone makes the output about 15
       times full input for some 90 samples, and K 4 to 8 lets the tone
       through for about 256 samples.
     - minor
     - A change of K keeps ``z`` and shifts ``d`` by the change in K.
     - ``fe_notch_k_change`` (three changes each way on an applied notch,
       every sample equal to the model), ``mit_k_change``.
   * - A pending APPLY names a block in the old count, and after a time break
       the new count reaches that block much later or never.
     - minor
     - A time break cancels a pending APPLY, and ``CANCELLED`` shows it.
     - ``mit_apply_cancel``, ``fe_mit_off`` (a cancel at the fe level), the
       checker's rule that a restart drops the pending APPLY.

Test plan
=========

The block is tested at two levels. Unit testbenches under ``dv/unit`` test
the units that are hard to reach from the ports, and the top-level testbench
``dv/tb/tb_top.sv`` tests the whole block in both builds through its ports
only. Expected values come from the reference model in ``dv/model`` (see its
README), which is written from the interface specification, never from the
RTL. Bound checkers in ``dv/checkers`` carry the assertions of every unit and
are compiled into every top-level run.

Top-level testbench
-------------------

``tb_top`` instantiates ``cpg_top_l1``, or ``cpg_top_l1l5`` when
``CPG_L1L5`` is defined (``dv/tb/files_l1l5.f`` defines it). Around the design
sit these models:

.. list-table::
   :header-rows: 1

   * - Model
     - File
     - What it does
   * - band port
     - ``cpg_tb_band.sv``
     - drives one sample per ``fe_clk`` edge from a model file, or random
       samples, so that file line ``N`` is the sample that gets count ``N``
       (driven for edge ``N + 3`` after an fe reset release). It can force
       ``valid`` low on a range of counts.
   * - AXI4-Lite master
     - ``cpg_tb_axil_master.sv``
     - read and write tasks with the response checked, a write and a read
       raised in one cycle, the first access after a core reset with the edge on
       which it was accepted, and checks of the slave's handshake rules.
       Transactions in flight when ``rst_n`` falls are abandoned.
   * - AXI4 memory
     - ``cpg_tb_axi_mem.sv``
     - sparse 128-bit memory with random ready on AW, W and AR and random gaps
       on R and B, SLVERR or DECERR on chosen address ranges, one ID and no
       reordering. ``rst_n`` clears its channels and keeps its contents. It
       checks every burst (size, INCR, length, 4 KB, cache, ID, strobes,
       WLAST), at most four bursts outstanding each way, stable payloads, and
       no valid during reset. ``+mem_read_latency=N`` delays the first beat of
       every read burst to ``N`` cycles after its AR handshake.
   * - reset pin monitor
     - ``tb_top_reset_pins.svh``
     - checks at the pins that the ten AXI valid and ready outputs
       (``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
       ``s_axil_arready``, ``s_axil_rvalid``, ``m_axi_awvalid``,
       ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``,
       ``m_axi_rready``) are 0 from the fall of ``rst_n`` until the units' own
       reset is released. With ``+reset_sync_edges=N`` that happens on edge
       ``N - 1``, counting from edge 0 (the first rising edge of ``clk`` that
       samples ``rst_n`` high). Each check runs 1 ps after its event, which is
       the fall itself, every edge of ``clk`` or any change of the ten outputs.
       The first fault of each output in a reset fails the run with the
       output, the time and the core cycle. Every run prints how many falls
       were checked and how many faults were seen, and a run in which
       ``rst_n`` never fell fails.

The interface specification says that the master holds ``RREADY`` and
``BREADY`` high out of reset, but not on which edge they rise. The monitor
therefore only checks that they are still low up to the units' release, and the
memory model that they are high 300 cycles after it.

``clk`` runs at 360 MHz and ``fe_clk`` at 40.92 MHz with a random phase. A
watchdog ends a run after ``+max_cycles`` core cycles (2,000,000 by default).
Each test ends with exactly one ``RESULT: PASS`` line, or with ``RESULT: FAIL``
and ``$fatal``.

Runs that use the model call it through ``$system`` in the run folder: the
scenario and its band files are written before power-on, the START script
once the testbench knows the current block, and the record check at the end.

Random initial state
~~~~~~~~~~~~~~~~~~~~

Nothing in the testbench depends on the design's initial values. The smoke and
reset tests run the design from random register values (the simulator's
two-state random start on the top module). ``make test-verilator`` builds the
testbench of each build under Verilator with ``--x-initial unique`` and runs the
smoke test with random reset values. That build takes about two minutes per
build, and the same builds with coverage serve ``make coverage``. The resets
start high and fall at time 0, so that the design's asynchronous reset
assertion sees an edge. ``top_reset_x_l1`` and ``top_reset_x_l1l5`` start
each top from unknown values in four states, hold both resets, and expect every
handshake and event output known on each of 400 core cycles after reset.
While ``rst_n`` is held low, they also expect the ten AXI valid and ready
outputs to be exactly 0 on every edge of ``clk`` and every change of those
outputs, from the falling edge after the first rising edge on. They may be
unknown before it, because ``rst_n`` is low from time 0 and the asynchronous
assertion sees no fall. Each fault is counted, the first ten are printed, and
any fault fails the test. ``pps`` and ``irq`` are left out of this rule,
because the interface specification does not require them low from the first
cycle of a reset.

Reset synchronizers
~~~~~~~~~~~~~~~~~~~

The interface specification gives the first accepted AXI4-Lite transfer after a
core reset (edge 2) and the first captured sample after an fe reset (the sample
driven for edge 3) counted from the units' own synchronized resets. The number
of edges the top-level reset synchronizers add in front of them is set with
``+reset_sync_edges=N``. It is 0 by default, which reads the two rules as if
they applied at the top-level pins.

The core reset synchronizer has a second output, a copy of its last stage that
drives only the reset gates of the AXI valids and readies. A copy must equal
output 0 at every moment: it goes low as soon as ``rst_n`` falls and is
released on the same edge. ``lib_sync`` runs two instances with copies (2
stages with 2 outputs, 3 stages with 3 outputs) next to the single-output ones,
and its input changes at random points between edges. Every output bit must be
released after exactly the stage count of edges and be low 1 ps after the input
falls, and all outputs of an instance must agree 1 ps after any of them
changes.

The bound checker ``cpg_reset_sync_chk`` runs in the lib unit tests and in
every top-level run, the reset-x runs included. The netlist runs carry no
checkers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule, sampled on each rising edge
   * - ``copies_match_output``
     - every output equals output 0 (case equality)
   * - ``outputs_low_in_reset``
     - every output is low when the input was low on this edge and the one
       before

Both are written so that a run from unknown values does not fail before the
flops have been cleared. The reset-x runs start with ``rst_n`` already low, so
there is no fall, and the flops stay x until the first edge clears them. The
case equality accepts outputs that are all x on that edge, and the second rule
waits for a second low edge. The random-start runs drop ``rst_n`` at time 0,
before the first edge, so the flops are clear by then.

Mutants M050 to M052 plant faults in the copies (the asynchronous clear dropped,
cleared to 1, loaded with a constant 1), and ``lib_sync`` kills each. M053
drops the reset gate of ``m_axi_awvalid`` in ``cpg_bus``, which ``bus_reset``
kills at the AXI checker's ``quiet_in_reset``. M054 holds ``m_axi_bready``
high in reset, which no checker inside the design sees, and the reset pin
monitor of ``top_resets_l1`` kills it at the power-on fall of ``rst_n``. Putting ``rst_n`` back in place
of the copy in a gate is not a fault the tests can see, because the two are
equal on every edge and at every moment, in the top-level and bus unit tests
alike (it passed ``bus_reset`` and ``top_resets_l1``).

Tests
-----

Every test runs in both builds on a fixed seed. The names below are the
``tests.mk`` names without the ``_l1`` or ``_l1l5`` suffix.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - What it does
     - Cover points
   * - ``top_smoke``
     - Reads ``ID``, ``VERSION`` and ``CONFIG``, writes and reads ``SCRATCH``,
       writes read-only registers and a partial strobe, accesses unmapped
       addresses in every gap of the map (global offsets, ``0x8000`` and
       above, ring-table word 7, ring ids the build does not
       have), the interrupt registers, and every ring-table write rule on an
       output ring and an input ring.
     - SLVERR with ``RDATA = 0`` for each unmapped range; a read and a write in
       one cycle (write served first, the read sees the new value), also with
       either one unmapped; ring-table refusals while enabled and for pointers
       at or above ``SIZE``; ``irq`` low with nothing enabled.
   * - ``top_resets``
     - With register traffic running, resets the core alone and then the front
       end alone, four times each, with random hold times and random points in
       the traffic.
     - The first read or write after a core reset accepted on edge 2; scratch,
       interrupt and FE registers cleared by the core reset; the count kept
       across a core reset (within 64 counts of the band port's) and entries
       dropped meanwhile; no gap filled after it; TIME_BREAK and ``irq`` after
       an fe reset; the count restarted; one missing sample counted for one
       sample driven with ``valid`` low after the release.
   * - ``top_track_one``
     - Starts L1 channel 0 from the truth at 40 dB-Hz with START, reads the
       measurement records from memory and has the model compare them.
     - Every epoch tag equal to the truth; code phase, carrier phase, Doppler,
       code rate and flags bit for bit; C/N0 and lock from the loop's status.
   * - ``top_track_all``
     - The same with every channel of the build active at once.
     - All lanes full; L1 and L5 channels in one record; round-robin of the
       snapshots of several lanes.
   * - ``top_track_backpressure``
     - ``top_track_one`` with the memory's ready and response gaps at 35 to 45
       percent, responses delayed up to 24 cycles, and a slow register master.
     - Records bit for bit under backpressure on all five AXI channels.
   * - ``top_fifo_overflow``
     - While channel 0 tracks, stops ``clk`` for 300 ``fe_clk`` cycles inside
       one L1 block right after the first record, so the sample FIFO
       overflows. The run ends at count 131,000, once the second record after
       the overflow is in memory.
     - ``FE_DROPPED`` rises and FE_LOSS is raised; the block is invalid, so the
       loop holds, and the record before it and the two after it (epochs 0 to
       2) match the model.
   * - ``top_ring_full``
     - A measurement ring of 3 entries that software stops emptying for five
       epochs, then empties again.
     - Records refused by a full ring are counted in ``DROPPED`` with
       MEAS_DROP; the records before and after match the model.
   * - ``top_ring_error``
     - SLVERR on one beat of the next record's entry, then the ring is
       enabled again.
     - ``STOPPED``, ``RESP`` = 2, ``RING_ERROR4`` bit 0 and RING_ERROR;
       ``TAIL`` not moved; ``ENABLE`` clears ``STOPPED`` and keeps ``RESP``;
       the records after it match the model.
   * - ``top_reset_dma``
     - A core reset while a record's write bursts are outstanding, then setup
       and START again.
     - No burst, beat or response owed after the reset (memory checks); the
       first read accepted on edge 2; records of the new run bit for bit.
   * - ``top_reset_read``
     - ``top_segment`` with a core reset while the segment fetch is in flight,
       then setup and START again.
     - No read burst or beat owed after the reset; the first write accepted on
       the expected edge; the prediction ring read again from its start and the
       records of the new run bit for bit.
   * - ``top_segment``
     - Channel 0 tracks through four prediction segments fetched from its
       prediction ring. Two of them carry a deliberate frequency error of 6 Hz
       and -3 Hz.
     - Switches in mid-block and at a block's first and last sample; the
       offset part survives every switch (no slip) and the records stay bit for
       bit with the model.
   * - ``top_bias``
     - Channel 0 (and channel 24 in the L1/L5 build) tracked for 200 ms at
       40 dB-Hz with a 0.1 Hz DLL. Runs outside CI through ``make test-bias``.
     - Mean code-phase error of the records against the truth, after the first
       20 epochs, under 0.01 chip, and every record bit for bit. The narrow DLL
       keeps the tracking noise (about 0.006 chip at 1 Hz on L5, correlated over
       hundreds of milliseconds) from posing as a bias.
   * - ``top_pps``
     - Sets receiver time close to a second and runs PPS on fast, slow and
       nominal rate words, with a programmed width, width 0, ``PPS_EN``
       cleared, a 2.5-s forward step and a second due while the pin is high.
       The model of receiver time computes every pulse count and residual.
     - Pin edge on the count of the model, residual equal to the model (within
       2^-16 sample); one firing and the skipped count for a step over a
       second; a report without a new rise while the pin is high; PPS
       interrupt within 200 cycles of the pin and cleared by W1C.
   * - ``top_pps_steer``
     - Steps of +200 and -200 samples, with rate changes, taking effect at
       ``N_pps - 1``, ``N_pps`` and ``N_pps + 1``.
     - A PPS request within one sample of a steering step (a corner case of
       the requirements): a forward step that crosses the second fires at the
       step count, a backward step delays the pulse, and a second never fires
       twice.
   * - ``top_pps_resets``
     - A core reset and an fe reset while the fe side holds a PPS target.
     - No pulse from the cancelled target, PPS registers at their reset
       values, the time break reported.
   * - ``top_pps_late``
     - Stops ``clk`` across the pulse count, so the target reaches the fe side
       after its sample.
     - The pin rises late, the report is flagged late and ``PPS_LATE`` is
       cleared by W1C.
   * - ``top_pps_disable``
     - ``PPS_EN`` cleared long before a second, 24 counts before and 100 counts
       after the point 4,080 counts ahead where the look-ahead finds it, and 10
       counts before the pulse; cleared and set again after the handover; set
       again 200 counts after a second; a forward step over two seconds after
       one passed with ``PPS_EN`` clear.
     - Pin, reports, PPS registers and PPS interrupt against the model: no
       pulse handed over while ``PPS_EN`` is clear, a handed-over pulse still
       fires, and the step reports one second skipped.
   * - ``top_pps_enable_window``
     - ``PPS_EN`` set again 3,980, 2,000 and 200 counts before a second that
       the look-ahead found while it was clear.
     - The second fires on its count and is reported.
   * - ``top_fe_reset_burst``
     - 24 bursts of ``fe_rst_n`` and ``rst_n`` pulses a few cycles apart, in
       both orders, one cycle and longer, each inside the other's hold, some
       with ``clk`` below ``fe_clk``, while capture runs and the statistics
       windows count.
     - No filled or missing sample reaches the core after a burst, the
       crossing runs again with ``FE_COUNT`` following the band port, time
       invalid and the pending change dropped, ``BREAK`` as the reset order
       gives, core registers cleared only by a core reset, and every
       statistics window equal to the model.
   * - ``top_events``
     - Pulses on ``event_in`` at random phases of ``fe_clk``, 2 to 12 edges
       high and 2 to 400 low, bursts that fill the tag FIFO, events while
       ``clk`` is stopped and during a reset of each domain.
     - Each tag's count and time equal to the truth; eight tags kept and the
       overflow flag set by a burst, cleared by W1C; EVENT interrupt, masked
       and unmasked; no tag for an event during an fe reset, and no time for
       tags before time is set again after either reset.
   * - ``top_events_second``
     - Events on both sides of a second boundary.
     - Seconds and sub-second samples of each tag as the registers show them.
   * - ``top_stats``
     - Statistics windows of 2^12 and 2^13 samples on band samples with DC
       offset, I/Q imbalance, clipped codes and runs of missing samples, with
       hold, release, lost windows, control writes and resets of each domain.
       The model of the windows works on the same band samples count by count.
     - Every bank word equal to the model on every band of the build; refused
       ``STATS_LOG2`` values, read-only and unmapped bank offsets and the L5
       bank of the L1 build answer errors; lost counts equal the skipped
       sequence numbers; FE_STATS within 40 counts of a window's end.
   * - ``top_smoke_macros``, ``top_track_one_macros``
     - ``top_smoke`` and ``top_track_one`` with every array above 4,096 bits
       tiled from the models of the platform's RAM macros.
     - The macro count of the build (134 and 197) checked at start; records
       bit for bit on the macro path. ``ram_tiles`` tests 13 array sizes of
       the tiling at unit level (width and depth tiles, depths that are no
       power of two, the 4,096-bit flop limit, a read held across a write).
       ``ram_tiles_copies`` does the same with copies of the read address
       (40 rows on 8 copies, 4 rows on 3 copies, and the flop path).
   * - ``top_stats_track``
     - Statistics while channel 0 tracks, with a FIFO overflow inside one
       window.
     - A FIFO overflow during tracking (a corner case of the requirements):
       the window's missing count equals the gap, ``FE_GAP`` and
       ``FE_DROPPED`` move together, and the records still match the model.
       A window that spans a cascaded overflow is compared word for word, the
       model placing the filled counts in one or two runs.
   * - ``top_wipe``
     - Channel 0 (and L5 channel 24) at 30 dB-Hz with its data bits in its
       assistance ring, 20-ms integrations and a 3 Hz PLL, for four
       integrations (about 80 ms). ``LOCK_IN`` is 3, so phase lock comes in
       the third integration and the fourth uses the linear phase error.
     - Every dump wiped by its symbol, both signs among them, the integrations
       aligned to the symbols and the records bit for bit with the model; no
       underrun, fetch error or fallback (loop ``STATUS``, counters and
       ``IRQ_STATUS`` compared by the model).
   * - ``top_mismatch``
     - As ``top_wipe``, with the stream of channel 0 one symbol ahead of its
       data, ``MM_WINDOW`` 8 and ``MM_THRESH`` 0. Channel 24 keeps a right
       stream. The first integration is wiped right and the second wrong.
     - An assistance stream off by one bit (a corner case of the
       requirements): the detector's first check finds the half-cycle jump,
       channel 0 enters wipe fallback with ``MISMATCH`` set, ``MISMATCHES``
       at 1 and WIPE_MISMATCH on ``irq`` within three blocks of the
       integration's last dump; its next integration runs as Costas, and the
       lock byte of every record (mismatch and Costas bits) matches the
       model. Channel 24 stays wiped.
   * - ``top_seg_code_meas``
     - Channel 0 (and channel 24) at 40 dB-Hz, with the code phase chosen so
       that a code epoch falls on the tracking sample of measurement epoch 2
       (count 122,760) and a prediction segment with a 4 Hz frequency error
       switching on the same sample.
     - A segment switch, a code epoch and a measurement epoch on one sample
       (a corner case of the requirements), after the first correction has
       moved the offset part. The L1 code fraction is below ``G/4``, so the
       snapshot borrows from the chip index. The dump closes before the
       switch, the snapshot reports the new segment, and every record matches
       the model.
   * - ``top_track_short``
     - Channel 0 at 40 dB-Hz with its first code epoch soon after the START
       and the only measurement epoch at count 61,380, so that one full dump
       and its correction come before it. About 620,000 core cycles.
     - One record from a band port through a tracking channel and its loop,
       bit for bit with the model. ``make netlist-test`` runs it on the
       netlists.
   * - ``top_mit_tone``
     - Channel 0 (and L5 channel 24) at 40 dB-Hz for 6 ms with a CW at J/N
       10 dB from 1.5 ms (L1 at +0.4 MHz, L5 at -1.2 MHz from 2 ms) and a
       second L1 CW at J/N 6 dB and -2.1 MHz from 2.5 ms, the gain loop taken
       as settled with the tones on. An APPLY two blocks after ``BLOCK`` puts
       both L1 stages in ADAPT (K = 6, M = 18 and K = 5, M = 17) with the
       requantizer in AUTO, and L5 stage 0 in ADAPT (K = 5, M = 16) with a
       fixed gain of 2.0. The model runs every band sample through its chain
       before it forms the streams.
     - Each stage applied from a block start after its tone's onset, with
       MIT_NOTCH; every record bit for bit with the model, the header's
       mitigation flags included; every record from count 90,000 within
       0.05 chip and 25 Hz of the truth and not LOST; in-force words,
       ``MIT_FORCE_BLOCK``, ``MIT_APPLY_STATUS``, ``MIT_GAIN``,
       ``MIT_STATUS``, ``MIT_NOTCH_STATE_Z`` and ``MIT_NOTCH_ZMAG``, read
       every 20,000 cycles and at the end, equal to the model for a count the
       chain can have reached at the read (from 64 counts before
       ``FE_COUNT`` to the band port's count); at the end each zero within
       the notch's width (2^-K 13 MHz) of its tone and ``|z|^2`` at least 0.5.
   * - ``top_mit_pulses``
     - The same channels for 5 ms through pairs of Gaussian pulses 12 us
       apart and 30 dB above the noise (L1 2 us wide at 4,000 pairs per
       second, L5 3.5 us at 6,000, as DME), and one burst per band of 22 us
       (L1) and 29 us (L5) at 35 dB. The blanker runs with ``THRESHOLD``
       392, ``PRE`` 8 (15 on L5), ``POST`` 24 (40), ``MAX_RUN`` 400 and
       ``RELEASE`` 64.
     - Windows with their reach-back, each burst closed by force with its
       hold and MIT_OVERLOAD; every record and its BLANKED and OVERLOAD
       flags bit for bit with the model, and within 0.05 chip and 25 Hz of
       the truth; ``MIT_BLANKED``, ``MIT_PULSES`` and ``MIT_OVERLOADS`` read
       back to back over the first 400 counts of the L1 burst, each equal to
       the model for a count the chain can have reached, so a sample counted
       before it leaves the delay line fails.
   * - ``top_mit_search``
     - ``top_search_l1`` with a CW at J/N 20 dB and +1.1 MHz on L1 from count
       0, the gain loop settled on it, and stage 0 in ADAPT with the
       requantizer in AUTO from a gain of 4.0, put in force two blocks after
       ``BLOCK``. In the L1/L5 build the L5 port carries noise and its chain
       stays at reset.
     - All 32 record words equal to the model running the chain; peak 0 on
       the satellite's hypothesis and bin (without the chain the model's
       peak lies on the tone); stage 0 applied over the whole search; slot
       ``STATUS``, ``RESULT_NEXT`` and SEARCH_DONE.
   * - ``top_mit_fe_reset``
     - The channels tracked with the blanker and stage 0 in ADAPT against a
       tone and pulses on each band, an APPLY pending for L1 block 100,000
       (L5 block 200,000), then an fe reset alone once the band port has
       passed count 196,000 and the records so far are checked (at about
       count 198,500, L1 block 96), with present samples in the delay line.
       The count cannot be started higher, because it restarts at 0 and no
       register sets it. On the new count an APPLY two blocks after
       ``BLOCK`` changes ``K`` (6 to 5 on L1, 5 to 7 on L5, where the
       requantizer also goes to AUTO) and the blanker, and time and START
       are set again, for 5 ms.
     - Records before the reset bit for bit, and after it on the new count
       with every stage cleared at the restart count and the configuration
       in force kept; CANCELLED and FORCED after the reset; the new APPLY
       accepted against the new count although the old count stood 96 L1
       blocks further on; ADAPT to ADAPT with a change of ``K``; the status
       words on both counts and the registers at the end as in
       ``top_mit_tone``, the counters carrying on across the reset.
   * - ``top_mit_regs``
     - Every mitigation register of each band of the build at reset, the
       unmapped offsets and read-only words, every field at and past its
       limits, bits outside the fields, a random configuration staged and put
       in force two blocks ahead, APPLYs for a block already begun and for
       one 2^31 + 1 blocks back, and a pending APPLY replaced by a nearer one,
       kept through a refused one and joined by a word staged while it waits.
       In the L1 build nine offsets of the L5 block are read and written.
     - SLVERR with nothing changed for every refused write, OKAY for a
       refused APPLY; bits outside the fields read 0; in-force words,
       ``MIT_FORCE_BLOCK`` and ``MIT_APPLY_STATUS`` (PENDING, REFUSED and
       FORCED) at each step; ``MIT_APPLY`` reads the last accepted block;
       SLVERR for every access to the L5 block in the L1 build.
   * - ``top_mbox_seq_wrap``
     - Channel 0 of ``track_one`` after ``rst_n``: 255 STARTs for a block 1,000
       ahead, written back to back with nothing between, so the 256th entry
       is the one whose SEQ would wrap to the lane's 0, then a START for the
       block 3 ahead of ``BLOCK_L1``, tracked for 4 ms with measurement
       records. The model command ``topseq`` writes the scripts with the run
       and sequence numbers of the mailbox rules.
     - ``RESULT`` 0x5 and ``ACCEPTED`` counting all 256; channel ``STATUS``
       with run and sequence 255 after the first 255, then run 1 and
       sequence 1 in TRACKING with ``chan_enable``; correlator ``STATUS``
       0 until the last START, then running with run 1 and sequence 1;
       ``chan_running`` and ``LAST_BLOCK``; every record from the start block
       equal to the model.

The search and handover tests run in one build each, because their cost is in
the search itself, except the late handover, which runs in both builds with an
L5 search and channel in the L1/L5 build, and the searches ended by an fe
reset, which stop early in both builds. The model command ``search`` writes
the scenario, the register script that loads the codes and target settings of
the slot's target, and the script that fills the slot's prediction ring, writes
the slot's registers and starts the search at block 40. ``search-check``
recomputes the search bit for bit from the same samples and ``handover-check``
builds the handed-over state from the record's seed words.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - What it does
     - Cover points
   * - ``top_search_l1``
     - One search on slot 0 of the L1 build (C/A PRN 9 at 40 dB-Hz, N = 8,
       M = 1, prediction 37.25 chips and 150 Hz off). The record is read from
       the acquisition result ring in memory.
     - All 32 record words equal to the model (status, floor, saturations,
       seed head, every peak's power and index); the statistic within 1.0 dB
       of the floating-point detector; ``TAIL`` at 1; slot ``STATUS`` idle
       with no error; ``RESULT_NEXT``, ``LAST0`` and ``FLOOR0``; SEARCH_DONE
       without SEARCH_ERROR.
   * - ``top_handover_l1``
     - The same search, then a HANDOVER of peak 0 to channel 0, whose
       prediction ring holds the search's first segment and one far beyond the
       run. ``FLL_COUNT`` is 255, so the channel stays in PULL_IN while it is
       tracked for 8 ms with measurement records.
     - ``RESULT`` 0xF with state 1 or already 0x7; then ``RESULT`` 0x7 with
       state PULL_IN, reason COMMAND, run 1, sequence 1 and ``chan_enable``;
       ``LAST_BLOCK`` two or three blocks after ``BLOCK_L1`` at the command;
       ``ACCEPTED`` counted and CHAN_STATE raised; ``chan_running`` after the
       armed block. The model steps the seed's state from ``S`` to the armed
       block and runs the channel in FLL mode from it, and every record
       matches bit for bit.
   * - ``top_search_l5_l1l5``
     - One L5 search on slot 0 of the L1/L5 build (random 10,230-chip code with
       a 10-chip secondary code at 45 dB-Hz, N = 8, M = 1).
     - As ``top_search_l1``, with the slot's ``BAND`` and the L5 ``K_aid``
       and ``G_nom`` written into its target.
   * - ``top_search_fe_reset_slot_l1``, ``top_search_fe_reset_slot_l1l5``
     - The search of ``top_search_l1`` (L1 build) or ``top_search_l5_l1l5``
       (L1/L5 build), with ``fe_rst_n`` low for 1 to 60 ``fe_clk`` cycles
       while slot 0 takes samples.
     - One record with status TIME_BREAK, slot ``STATUS`` idle with code
       TIME_BREAK and neither ``REFUSED`` nor ``OVERRUN``, SEARCH_ERROR and
       TIME_BREAK raised.
   * - ``top_search_pair_l1l5``
     - An L5 search on slot 0 and an L1 search on slot 1 at once (the cases of
       ``top_search_l5_l1l5`` and ``top_search_l1``, each from block 40 of its
       band, so they share the matched filter for 7 of their 8 ms), with
       ``MAP_EN`` set and a map ring for each slot.
     - Both records and both maps (8,192 beats each) equal to the model, the
       L5 record numbered 0 and the L1 record 1 because the L5 search ends
       1 ms earlier; each slot's ``STATUS``, ``LAST`` and ``FLOOR``;
       ``RESULT_NEXT`` at 2; the map flag in both records.
   * - ``top_search_pair_macros_l1l5``
     - ``top_search_pair_l1l5`` with every array above 4,096 bits tiled from
       the macro models. The L5 search fills all 40 macro rows of slot 0's
       sample buffer, and the two searches use both slots' sample buffers
       and all four correlation buffers.
     - As ``top_search_pair_l1l5``, with the build's 197 macro models counted
       at start.
   * - ``top_handover_gap``
     - A search on slot 0, then 20 ms with no channel running, then a HANDOVER
       of peak 0 to channel 0 (L1 build) or channel 24 (L1/L5 build, L5
       search), tracked for 8 ms as in ``top_handover_l1``. Over the gap the
       band driver sends random samples, because the model writes no band
       samples there (``search --gap-ms``).
     - As ``top_handover_l1``, with ``LAST_BLOCK`` two blocks after the
       band's block at the engine's answer at most, 624 L1 or 1,248 L5
       blocks after the search's start block. The model steps the seed
       across the gap and every record matches bit for bit.
   * - ``top_handover_4s``
     - ``top_handover_gap`` with a gap of 4 s (``HANDOVER_LONG_MS``, 4,000 by
       default), about 1.45 billion core cycles. Runs outside CI through
       ``make test-handover-4s``.
     - ``LAST_BLOCK`` at least 79,922 blocks after the search's start block
       and the ``handover_after_4s`` condition seen by ``cpg_tb_cover.sv``,
       which reports it to the testbench because the simulator counts no
       cover property; every record bit for bit.
   * - ``top_search_fe_reset``
     - Three rounds, each starting the build's searches at block 40 and
       holding ``fe_rst_n`` low for 1, 23 and 60 ``fe_clk`` cycles while every
       slot samples, 0.8, 1.8 and 2.8 ms into the L1 search. The L1/L5 build
       runs the L5 search on slot 0 and the L1 search on slot 1 at once, the
       L1 build the L1 search on slot 0. The model command ``topbreak`` writes
       band files with the searched signal at 70 dB-Hz and ``MF_SHIFT`` 0 on
       L5, so that cells of both searches and partial sums of the L5 search
       are clamped. The files restart with the count, so every round sees the
       same samples. Each reset falls 0.7 to 0.95 ms after a millisecond
       boundary of every search, when the partial sums of the whole
       milliseconds taken have been through both units (at most 0.6 ms at
       the rates of the acquisition specification) and the next one is not
       complete. The model counts the saturations of those partial sums.
     - Each slot sampling before the reset, then idle with last status
       TIME_BREAK (5); one record per slot and round, numbered in ring order,
       with status 5, floor 0, no peaks, the seed head of the slot's settings
       and the saturation word, all 32 words equal to the model; ``SAT_MF``
       and ``SAT_CELL`` equal to the model's counts; ``LAST`` and ``FLOOR``
       of each slot; ``RESULT_NEXT``; SEARCH_ERROR and TIME_BREAK raised. The
       model's counts are 0, 0 and 32 cell saturations for the L1 search and
       2, 4 and 5 matched-filter with 0, 164 and 260 cell saturations for the
       L5 search. A reset outside the window fails the check.

``model_selftest`` runs the model's own self-test (both NCO engines against
each other and against every lane case, and the loop's tables and example
coefficients against the tracking-loop section) and writes the lane cases and
the search cases. Writing a search case fails when its fixed-point statistic
is more than 1.0 dB from the floating-point detector, so a change to the model
that breaks the NCO rules or the acquisition target fails CI.

Lane cases
~~~~~~~~~~

The correlator's unit testbench runs the model's lane cases, which cover code
epochs on a block's first and last sample, a dump across blocks, the Doppler
crossing zero while the code NCO wraps on a block's last sample, a segment
switch, a code epoch and a measurement epoch on one sample, a correction
applied at block ``k + 2``, a stale correction from an earlier run, an
invalid block, and corrections at the edges of their arithmetic on both bands
(``corr_model_correction_edges`` and ``corr_model_correction_edges_l5``). In
``corr_model_correction_consecutive`` and its L5 twin the code period is 1,200
samples, so dumps fall in consecutive blocks, and each of the first eight dumps
gets a correction due two blocks later and written in the next block. Every one
must be applied at its due block, including those due in consecutive blocks. In
every lane case the testbench also compares the NCO state bit for bit at each
block start of the case's channel, after the block's correction and segment
switch, and the prediction context the lane writes back for the next block.
The model's README describes them and their files.

Every dump is compared in full, so its offset part (``F_o``, ``R_o`` and
``G_dll`` at the epoch sample) is checked bit for bit in every lane test. In
``corr_model_offset_epoch_corrections`` and its L5 twin ``R_o`` is not 0 from
the START, so ``F_o`` grows between epochs. A correction with ``dF``, ``dR`` and
``dG`` is due at a block whose first sample is a code epoch, and on L1 a second
one is due at the block after an epoch in the last 31 samples of a block, which
the lane sends in that block's turn. The case writer's ``corr_offset`` and
``corr_l5_offset`` run four channels of a lane with ``R_o`` not 0: a correction
on an epoch at a block's first sample, epochs on a block's last sample and in
its last 31 samples with a correction at the next block, and a START at a block
whose first sample is an epoch of the old run, whose dump is dropped. The
writer checks that each of these epochs is where it was placed. The bound
checker of the lane datapath (``offset_closed_form``) asserts at every close
that the offset part equals the closed form from the block start of the turn
that reached the epoch, or that block start itself for an epoch on a block's
first sample.

A correction written after the lane's lookup of its due block ``b`` is late,
and whether it is applied depends on the channel's next correction of the same
parity. The tests below put it due at ``b`` and visible from block ``b + 1``,
after an entry of that parity that is applied at ``b - 2`` and still in the table
at the lookup of ``b``, and an on-time entry of the other parity due at
``b + 1``. Measurement epochs fall in blocks ``b``, ``b + 2`` and ``b + 4``, so
the snapshots carry the LATE_CORR flag where it is set.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``corr_model_late_correction_kept`` and ``_l5``
     - No replacement. Nothing is applied at ``b``, the late entry is applied
       at ``b + 2`` with LATE_CORR in the dump and snapshot there, and
       ``LATE_CORR_COUNT`` is 1.
   * - ``corr_model_late_correction_replaced`` and ``_l5``
     - The next entry of the parity, due ``b + 2``, is written before the
       lookup of ``b + 2``. The late entry is never applied, the new one is
       applied at ``b + 2`` on time, and ``LATE_CORR_COUNT`` stays 0.
   * - ``corr_model_late_correction_replaced_late`` and ``_l5``
     - The next entry of the parity is written after the lookup of ``b + 2``.
       The late entry is applied at ``b + 2`` and the new one, itself late, at
       ``b + 4``, and ``LATE_CORR_COUNT`` is 2.
   * - ``corr_late_replaced``, ``corr_l5_late_replaced``
     - The three cases above on three channels of one lane at once (``b`` =
       45), written by the case writer. It checks that it applies exactly the
       entries listed above, and the testbench expects ``LATE_CORR_COUNT`` 3.

In every one of them the NCO state is compared bit for bit as in the other
lane tests, so a late entry applied where it should not be, or a replacement
missed, changes the state at ``b + 2``.

The lane knows the last entry it applied of each parity by its ``SEQ`` and due
block, because ``SEQ`` counts the corrections of both parities. In the next
tests the run's first correction (``SEQ`` 1) is due at ``first + 3``. Then 255
entries of the other parity (``SEQ`` 2 to 255 and 0) are written together
before that parity's lookup of ``first + 4``, so the lane sees only the last
one. The next entry of the first parity has ``SEQ`` 1 again and is due at
``b`` = ``first + 5``. Three more entries follow, due at ``b + 1``, ``b + 3``
and ``b + 6``. Every entry's ``SEQ`` is one more than that of the entry written
before it, as the loop counts them, and the case fails to build otherwise. The
L1 cases start at an even block and the L5 cases at an odd one, so the repeated
``SEQ`` is of odd due blocks on L1 and of even ones on L5. Measurement epochs
fall in blocks ``b``, ``b + 2`` and ``b + 4``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``corr_model_correction_seq_parity`` and ``_l5``
     - The entry is written before the lookup of ``b`` and applied at ``b``.
       It is still in the table at ``b + 2`` and ``b + 4`` and is not applied
       there again, and ``LATE_CORR_COUNT`` stays 0.
   * - ``corr_model_correction_seq_parity_late`` and ``_l5``
     - The entry is written after the lookup of ``b``. Nothing is applied at
       ``b``, where the table still holds the entry applied at ``first + 3``.
       The new entry is applied at ``b + 2`` with LATE_CORR in the dump and
       snapshot there, it is not applied again at ``b + 4``, and
       ``LATE_CORR_COUNT`` is 1.

A lane that compares ``SEQ`` alone never applies the entry, so the NCO state
at ``b`` (or at ``b + 2`` in the late tests) differs from the model, and the
late tests also see ``LATE_CORR_COUNT`` 0.

Handover engine and NCO jump
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The handover tests write each case with the engine's reference model
(``dv/unit/handover/handover_case.py``) and check the armed state bit for bit,
the segments popped and left, at most four cycles per block, and that
``ff_done_valid`` rises 16 cycles after the engine reaches block ``A``. The
jump tests (``gen_jump``, ``gen_jump_verilator``) compare random jumps with
per-sample steps and check that every result comes 6 cycles after its jump.
Several multiplier operands are kept in two or more registers to spread their
load, and the bound checkers assert that each copy holds the operand's value
whenever its products are formed and that the phase and code sums have settled
when the engine answers.

Channel control
~~~~~~~~~~~~~~~

``tb_chan`` checks cpg_chan against a reference of its own built from the
specification: states, mailbox entries read by four lanes, loop commands,
results and counters. Each test runs on the L1 top and on the L1/L5 top, where
it also uses L5 channels. A stub stands in for cpg_pred's side of the flush and
answers ``flush_done`` after a set delay, at once in a time break, or never.
For every command the testbench compares the ``loop_aid`` and ``flush`` pulses
with the reference, their fields and cycles included: one pulse each, both in
one cycle, and the answer in the cycle of the pulse, or in the cycle after
``flush_done`` with FLUSH.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``chan_aiding``
     - The ``AIDING`` register (reset 0, bits 3:0, SLVERR for ``CARRIER`` = 3),
       the refusals in their order, a block exactly two ahead, one block late
       and across 2^31, NEXT, the other band's block, each running state, the
       staged word with START and none with STOP, and kinds 0 and 5 to 7.
   * - ``chan_aiding_flush``
     - FLUSH answered after a ``flush_done`` 1, 12 and 35 cycles late, never
       answered (the write answered within 64 cycles, a second FLUSH refused
       with BUSY until a late ``flush_done``), and cut short by a time break
       with the command staying accepted.
   * - ``chan_aiding_lost``
     - LOST with AIDED set judged by the lock flags through every state, AIDED
       alone, LOST alone, and an AIDING meeting a loss word at 16 distances
       with both outcomes seen.
   * - ``chan_aiding_handover``
     - AIDING refused with BUSY during a handover, and the commit taking the
       ``AIDING`` register as written during the handover.
   * - ``chan_aiding_race``
     - ``chan_race`` with AIDING commands, FLUSH and aided status words mixed
       in.
   * - ``chan_aiding_reset``
     - Reset while a FLUSH waits, the ``AIDING`` register read as the first
       access after it, then a FLUSH taken again.
   * - ``chan_seq_wrap``
     - 255 accepted STARTs 1,000 blocks ahead written with no lookup between
       them, then a START 3 blocks ahead, a lookup, and 256 STOPs. The
       testbench's lanes keep the last acted sequence number and run, as a lane
       does, and drive ``chan_cmd_seq`` and ``chan_run``. Every entry's SEQ
       and run are as the reference gives them and never the lane's SEQ, one
       sequence number is passed over in each series, and the last entry of
       each is acted on by its lane.
   * - ``chan_run_wrap``
     - 255 STARTs on two channels, whose lane applies only the first START on
       one and every START on the other, then a STOP and a START on each.
       The new runs 2 and 1 (never 0 nor the lane's run) in ``STATUS``, the
       entry and the loop command.

The bound checker asserts that no entry is written with the SEQ the lane last
acted on, and that no START, in its entry or loop command, has run 0 or the
lane's run. It also asserts that an aiding change goes only to a running
channel and never with a loop command, that at most one flush is outstanding,
that ``flush_done`` comes only while one is, and that the write of a FLUSH is
answered after its ``flush_done`` unless the 64-cycle limit is near.

Front-end statistics
~~~~~~~~~~~~~~~~~~~~

The fe unit testbench checks the statistics against a model of its own that
accumulates every count as the specification says, on both testbench tops
(L1/L5 and L1).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``fe_stats_windows``
     - Windows of 2^12 with random ``valid`` gaps, one spanning a FIFO
       overflow, two of 2^14, k = 24 accepted and 11, 25 and 31 refused,
       ``STATS_EN`` cleared keeping the banks, the bank map and the L5 bank of
       the L1 build.
   * - ``fe_stats_hold``
     - Held banks losing three windows, L1 released alone, releases around
       the ready edge.
   * - ``fe_stats_resets``
     - An fe reset and a core reset in mid-window (``FE_STATS_CTRL`` read in
       the first cycle after the core reset) and a control write in
       mid-window.
   * - ``fe_stats_ctrl_edges``
     - Reserved control bits; control writes one and two edges after a
       window's last count (same and new k, bank free and held, and
       ``STATS_EN`` cleared) keeping the finished window with its old number;
       writes on a window's first and last count.
   * - ``fe_stats_restart_ready``
     - An fe reset after a window's last count, swept over 0 to 8 cycles, with
       the sequence number and lost counters going on across it.
   * - ``fe_stats_release_edges``
     - Bits above the bands, and the L5 bit in the L1 build, read 0 and are
       ignored; a release one edge before, on and after the ready edge.
   * - ``fe_stats_held_read``
     - Every word of a held bank read on the ready edge of a lost window.

The bound checker asserts that a held bank never changes, that present and
missing add up to 2^k at every copy, that sequence numbers rise by one and
that ``FE_STATS`` pulses once per edge with a copy. Its cover points are a
release on the ready edge and a lost window.

Assistance buffer
~~~~~~~~~~~~~~~~~

``tb_loop_assist`` tests ``cpg_loop_assist`` alone against a model of its own
that keeps, per channel, the stream index of the oldest held word and the
number of words held. A lookup takes effect in the cycle after it is made and
is answered three cycles after it. The lookups come in consecutive cycles, on
the same channel or a new one, and meet refills and flushes of their channel
in the same cycle. The ring reader answers with random gaps, short answers
and errors. Every answer (done, found, sign bit) and every ``fetch_error``
pulse is compared, and the run fails if it saw too few found and missed
words, back-to-back lookups, or lookups with a refill or a flush in their
cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``loop_assist``
     - 200,000 cycles with a lookup in 60% of them, on seven channels, five
       of them assisted.
   * - ``loop_assist_dense``
     - The same with a lookup in 95% of the cycles.

The bound checker asserts that every lookup is for a channel of the build and
is answered exactly three cycles later, and covers two lookups in a row.

Bus records, ring move and deep reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_bus`` drives the bus's client ports directly and keeps the rings in a model
of its own. The memory answers with random gaps on every channel, and for the
deep reads with a random latency of up to 400 cycles per burst. The bound
checker follows up to four requests per read client and matches each done to
the beats of its request. It also asserts that a ring move is never taken from
the pick of a lookup of the prediction client to its ready pulse, that at most
one such lookup is picked while a move waits, and that a move is taken within
33 cycles of its request once the table sweep is over.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``bus_disc``
     - Ring 132: refusals (disabled, 0 or 9 beats, full), a record split at
       4 KB, a write error in ``RING_ERROR4`` bit 4, the ``RECORD`` interrupt
       bit. Then 40 records of client 2 beside a whole map of client 1, at full
       speed and with backpressure: no record's first burst may come after more
       than two map bursts. Both builds.
   * - ``bus_three_writers``
     - Random records of the three write clients at once, into rings 128 to
       130 and 132, with write errors and a consumer freeing entries.
   * - ``bus_ring_move``
     - The move on an idle prediction ring, an assistance ring, a disabled and
       a stopped ring; ids that name no input ring; a ring ``BUSY`` with a read
       (entries delivered, ``HEAD`` left at the move), the same with a read
       error; a move between the requests of one client in flight. Both builds.
   * - ``bus_tail_wake``
     - One pulse with its target per applied ``TAIL`` write of a prediction
       ring, between the write's ``AW`` and ``B`` handshakes, none for refused
       writes, other registers, other rings or a move. Both builds.
   * - ``bus_read_depth``
     - One client issues four to eight requests at a time to four rings, some
       of them for a ring its own earlier request holds, and up to two more
       for an empty, a disabled, a stopped or an invalid ring, while two other
       clients read; every beat and done is checked in request order, no beat
       of a later request may come before the done of a request that read
       nothing, and the run fails unless four requests were in flight at once.
       Both builds, and also under Verilator.
   * - ``bus_reset_aiding``
     - A core reset with deep reads, a record and moves in flight; the first
       move after the release waits for the table sweep, ring 132 is
       disabled and cleared, and deep reads work again.
   * - ``bus_move_order``, ``bus_move_order_l1l5``
     - The prediction client keeps up to four reads of one prediction ring in
       flight at a latency of 20 to 300 cycles while the ring is refilled and
       moved 150 times at random, and another client reads its own rings. A
       read whose ready comes after a move's ready may hold only entries
       written after that move. The run fails with fewer than 30 moves or 30
       reads after a move. Without the bus's rule the check fails within one
       run.

Aiding word and record path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_loop_aiding`` drives ``cpg_loop_aiding`` alone and compares every use and
every ``AIDING`` status read with a model of its own. The model takes the
requests of one cycle in the order use, command, aid, time break, which is the
order the unit defines for requests of the same channel that meet.

``tb_loop_record`` drives ``cpg_loop_record`` with records of random content
and a bus responder that answers each request after a random wait, refuses
some, takes beats at a random rate and answers some records with an error.
The model keeps the records held, the loss count of every channel and the
two counters. Every beat of every written record is compared with the record
as it must reach the ring (``LOST`` from the model, words 26 to 31 and the
unused bits zero). A test ends with one record per channel through a bus that
takes everything, so the counts still held show in ``LOST``, and the sum of
``LOST`` over a channel's written records must then equal its lost records
when its count never saturated. ``RECORDS``, ``RECORDS_LOST`` and the number
of RECORD pulses are compared whenever the unit is idle.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``aiding_directed``
     - A pending word at distances 0, 2^31 - 1 and 2^31 from its block and
       one block before it, with blocks near 0, 2^31 and 2^32, a second aid
       replacing the first before it takes effect, START, STOP and a time
       break clearing a pending word, kinds 0 and 3 changing nothing, and a
       use meeting an aid and a START of its channel.
   * - ``aiding_random``
     - 60,000 cycles of commands, aids, uses and rare time breaks and
       resets, mostly on three channels so that they meet, with blocks close
       to the pending block and near the 2^31 edge, and channels past the
       last one.
   * - ``record_bursts``
     - 300 bursts of up to 30 records with random gaps, with the bus's wait,
       refusal, error and data rates changed for every burst. The run fails
       without a FIFO drop, a refusal and an error.
   * - ``record_full``
     - Back-to-back records on four channels against a slow bus, at least 100
       FIFO drops.
   * - ``record_saturation``
     - 70,000 back-to-back records of one channel against a bus that refuses
       every record, then a record that must carry ``LOST`` = 65535, with
       ``RECORDS_LOST`` counting every loss.
   * - ``record_reset``
     - 40 resets of one to three cycles while records are requested,
       streamed or waiting for their done, each followed by a record in the
       first cycle after the reset that must be written whole.

Every test also runs with 36 channels under the same name with ``_l1l5``
appended. ``aiding_random_verilator`` and ``record_bursts_verilator`` run
``aiding_random`` and ``record_bursts`` on the second simulator.

The bound checker of ``cpg_loop_aiding`` follows every channel from the ports
and asserts that the first use at or after the pending block gets the pending
word, that a use before it gets the word in force, that a use with nothing
pending gets the word in force, and that the status read agrees. The checker
of ``cpg_loop_record`` asserts that every record is pushed or dropped in the
next cycle and dropped only with eight held, that the records in equal those
written, lost and held, that the FIFO level follows pushes and releases, that
one request is open at a time with the right ring and beat count, that an
accepted record sends exactly eight beats before its done, and that RECORD
pulses two cycles after each done without error. Cover points include a
pending word applied at distance 2^31 - 1, an aid replacing a pending one,
a FIFO drop, a refusal, an error and a push meeting a bus drop of any
channel.

Prediction queues
~~~~~~~~~~~~~~~~~

``tb_pred`` tests ``cpg_pred`` in both builds (``tb_pred`` for L1,
``tb_pred_l1l5``) against a model of its own that keeps every prediction ring,
every queue and the reader's requests in flight. The reader model takes a
request after 0 to 3 cycles, fails the run on a fifth request in flight or a
second one for the same ring, and answers each once its latency has passed.
The beats come in request order with random gaps, often before the done of an
earlier request, and each done comes 1 to 4 cycles after the request's last
beat and after every earlier done (with ``+done_with_last_pct``, some come with
the last beat). As in the bus reader, a request that reads nothing is done 1 to
4 cycles after it is taken or after the earlier dones, whichever is later, and
no further request is taken until that done has come. The latency is 1 to 20 cycles, or
fixed with ``+read_latency``. The bus side of a flush is modelled too: the move empties the
ring, a request taken before it leaves ``HEAD`` alone, and ``skip_req_ready``
comes after a random wait. Every lookup answer, queue level and counter is
compared, and ``flush_done`` is checked in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``pred_registers``
     - Register map, SLVERR cases, ``LEVEL`` of a resting target and of one
       with a request in flight.
   * - ``pred_flush``, ``pred_flush_l1l5``
     - A disabled target and a time break empty the queues, which refill from
       the rings.
   * - ``pred_traffic``, ``pred_traffic_l1l5``
     - 40,000 cycles of lookups, pops (two clients on one target, a pop
       meeting a commit) and ring posting, with four requests in flight.
   * - ``pred_errors_toggles``, ``pred_errors_toggles_l1l5``
     - The same with read errors, enable toggles and time breaks (also built
       with Verilator).
   * - ``pred_reset``, ``pred_reset_l1l5``
     - A core reset in mid-traffic and a register read in the first cycle
       after it (also built with Verilator).
   * - ``pred_aiding_flush``, ``pred_aiding_flush_l1l5``
     - Flushes of queues holding 0 to 4 segments, every split between kept
       and removed, on three channels of each band. The last kept segment
       switches one sample before the block on L1 and two on L5 (``START`` is
       even), and the first removed one on the block's first sample, so
       ``START >> 1`` against ``START`` is told apart. The ring is moved, and a segment written after the answer is
       fetched.
   * - ``pred_flush_in_flight``, ``pred_flush_in_flight_l1l5``
     - A flush while a refill waits 300 cycles for its answer (the entries are
       lost and ``HEAD`` stays where the move put it), and a flush while a
       request waits for ready. The move is taken while the request waits, and
       the request, taken after it, reads the segment written after the
       answer.
   * - ``pred_flush_wait``, ``pred_flush_wait_l1l5``
     - Four rounds on three channels of each band of a flush while a refill
       waits 100 to 500 cycles for ready, with 0 to 3 segments kept. The flush
       is answered within 40 cycles, software then writes 1 to 6 segments, and
       every one of them reaches the queue behind the kept ones, in order.
   * - ``pred_flush_break``, ``pred_flush_break_l1l5``
     - A time break in the cycle of the flush, while the move waits for the
       bus and while a request waits for ready: ``flush_done`` in the next
       cycle, no move, and the target fetches again.
   * - ``pred_flush_pick``, ``pred_flush_pick_l1l5``
     - A flush 0 to 15 cycles after a pop made a full queue a candidate
       again, so that some flushes come just after the target was picked. No
       request of the target may start before its ring move.
   * - ``pred_tail_wake``, ``pred_tail_wake_l1l5``
     - 16 resting targets, each written and woken at a random point of the
       retry period, half of them with a request in flight that comes back
       empty. Served within 60 cycles, or within 460 with the request in
       flight at a 200-cycle latency.
   * - ``pred_fetch_time``, ``pred_fetch_time_l1l5``,
       ``pred_fetch_time_slow_l1l5``
     - Every ring empty and every target resting, then one segment for each
       target at once with its TAIL wake. The time until the last target's
       segment joins its queue must stay within 16,900 cycles.
   * - ``pred_reset_flush``, ``pred_reset_flush_l1l5``
     - A core reset while the move waits for the bus: no ``flush_done``, the
       first register read after the reset, then a flush that runs as usual.
   * - ``pred_aiding_traffic``, ``pred_aiding_traffic_l1l5``
     - Traffic with random flushes and TAIL wakes on 20% of the posted
       segments, in L1 with a 40-cycle latency and 10% of the dones with the
       last beat, in L1/L5 with read errors, enable toggles and time breaks.

The fetch times were measured with ``make test TESTS_ONLY="pred_fetch_time*"``:

.. list-table::
   :header-rows: 1

   * - Test
     - Targets
     - Read latency (cycles)
     - Last target served (cycles)
   * - ``pred_fetch_time``
     - 26
     - 256
     - 1,883
   * - ``pred_fetch_time_l1l5``
     - 38
     - 256
     - 2,688
   * - ``pred_fetch_time_slow_l1l5``
     - 38
     - 1,024
     - 10,376

The reader model adds no ring table accesses, so these times leave out what the
bus spends per request beyond the latency.

The bound checker asserts that at most four requests are in flight, each for a
ring with no other request in flight, that the beats and the done of each
request match its count, that ``skip_req_valid`` is raised only for the
pending flush and in the cycle after it, that no
new request of the flushed ring starts before the move, that the move is held
until taken unless a time break ends the flush, that it is taken at most 34
cycles after ``flush_valid`` and never in the cycle of a ``rd_req_ready``, and
that every flush gets exactly one ``flush_done``, in the cycle after its move
is taken or after the time break. The reader model of ``tb_pred`` keeps the
bus's rule: no move from a pick to its ready pulse, the ring read in the ready
cycle, and a request taken after the move reads from the moved ``HEAD``.

Tracking loops and aiding
~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_loop`` drives dumps, commands and AIDING commands into ``cpg_loop`` and
checks every status word, correction and register against its own fixed-point
model of the tracking-loop section. The model keeps each channel's aiding word
in force and pending word, gates the filter inputs by mode and word, applies
the mismatch rule and the ``AIDED`` bit, and forms every discriminator record.
Each record is compared bit for bit as the integration stage forms it. A write
responder on the bus side accepts, refuses or fails records at random, and the
testbench mirrors the record FIFO and the loss counts, so every record that
reaches the bus is compared with its ``LOST`` field. ``RECORDS``,
``RECORDS_LOST``, the RECORD interrupts and every channel's ``AIDING`` register
are checked at the end of each test. The random and reset tests run with random
aiding words, AIDING commands and random bus refusals and errors. Each test
below runs in both builds (``_l1l5`` suffix for the L1/L5 build).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``loop_gating``
     - Every mode with every word (``CODE`` 0 and 1, ``CARRIER`` 0 to 2,
       ``RECORD`` 0 and 1), with random coefficients. Corrections, status words
       and records bit for bit, no record without ``RECORD``, and all eight
       gate patterns seen in the records.
   * - ``loop_aiding_block``
     - AIDING commands that switch ``CODE`` to 1 and back, ``CARRIER`` to 1
       and back and ``CARRIER`` to 2 and back, with dumps one block apart
       across the wrap of the block count. The records of blocks ``b - 1``
       and ``b`` show the old and the new word, and ``AIDING`` reads the
       pending word before ``b`` and the word in force after it.
   * - ``loop_aiding_pending``
     - A pending word replaced before its block takes no effect, and the
       replacing word takes effect at its own block. A START before the block
       clears the pending word and puts its own word in force. STOP and a time
       break clear both words.
   * - ``loop_aided_mismatch``
     - A wiped channel with ``CARRIER`` 2 and random prompt phases through
       repeated mismatch detections: ``MISMATCHES``, interrupts and the sticky
       ``MISMATCH`` bit, no fallback, status words wiped and ``AIDED``. After
       ``MISMATCH`` is cleared and the word returns to 0 at a block, the next
       detection enters the fallback.
   * - ``loop_aided_lost``
     - Code lock gained and lost with ``CODE`` 1, giving status words with
       ``LOST`` and ``AIDED`` both set.
   * - ``loop_records``
     - A closed FLL-assisted PLL at 30 dB-Hz on the correlator model for 2 s,
       with ``RECORD`` set in the START's word, and the carrier taken over
       (``CARRIER`` 2) by an AIDING command after 1 s. The model's dumps carry
       its offset part. 100 records, each bit for bit. After the take-over the
       records show only the DLL on, ``DRATE`` 0, ``RATE_O`` held at the
       non-zero value the PLL left and ``FREQ_O`` still moving.
   * - ``loop_record_loss``
     - The bus holds the FIFO full while 12 records are formed (4 dropped,
       the next record has ``LOST`` = 4), then refuses half the records and
       fails 30% of the rest. The ``LOST`` fields of the written records plus
       the count still held add up to ``RECORDS_LOST``.
   * - ``loop_ctab_start``
     - Integrations of one period that end in consecutive blocks, in three
       runs of one channel. Both entries are read back by parity, each with
       its own due block, equal to the model. A STOP keeps them, every START
       leaves both zero, and a START of another channel leaves them alone.
   * - ``loop_ctab_late``
     - A lookup of block ``b`` answered before the dump whose correction is
       due at ``b`` reaches the loop, as when the loop misses its budget. The
       late entry is then held, an entry of the other parity leaves it alone,
       and the next correction of its parity (due ``b + 2``, ``SEQ`` 3)
       replaces it, each read back equal to the model.

The checkers of ``cpg_loop_aiding`` and ``cpg_loop_record`` are bound in
these runs too. The loop's own bound checker asserts that the word is asked
for exactly once per integration that passed the check, for a channel of the build, that a record
leaves only with a status word of an active channel whose word has ``RECORD``
set and always then, that a fallback comes only with a mismatch detection, and
that record writes go one at a time to ring 132 with eight beats after an
accept. It covers a record, a record dropped at the FIFO, a refused record and a
mismatch detection without fallback. The loss counts saturate at 65535, which
no unit test reaches.

PPS_EN next to a kept second
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A second that the look-ahead found while ``PPS_EN`` was clear is handed over
only if the live count of the previous cycle was below its count.
``time_pps_enable_edge`` and ``time_pps_enable_edge_l1`` stop the count stream
one count short of such a second, then place the write request that sets
``PPS_EN`` and the second's count on chosen cycles, with the count from three
cycles ahead of the request to two cycles after it. The second must fire when
the count comes with the request or later, and not otherwise.

The hand-over was guarded twice, by its own count compare and by a drop of
the kept second once the count was reached. Each guard was removed alone in a
copy of ``cpg_time_pps.v`` and every time test was run against it, with
``make mutants MUTANT_TABLE=T MUTANT_UNITS=U`` and a table ``T`` under
``build/`` that holds one row per removal and test:

.. list-table::
   :header-rows: 1

   * - Guard removed
     - Tests that fail
     - Tests that pass
   * - count compare of the hand-over
     - ``time_pps_enable_edge``, ``time_pps_enable_edge_l1`` (the count one
       cycle ahead of the request fires the second)
     - the other 14
   * - drop once the count was reached
     - none
     - all 16

No case can tell the drop apart, as the PPS section of the time base
specification explains, so it was removed from the RTL. Against the RTL
without it, removing the count compare also fails ``time_pps_enable`` and
``time_pps_enable_l1``, and the other 12 time tests pass.

PPS after a set to an earlier second
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A set fires nothing, and the next pulse is for the second after the one that
was set, even when that second has fired before. The bound checker of the time
unit therefore checks the order of seconds between sets only, and it finds the
sets from the unit's ports, not from the signals the time base uses.

The checker keeps the ``CHANGE_*`` fields and ``PPS_EN`` as written by the
requests that were answered without an error, and follows the live count on
the count port. For every ``CHANGE_CMD`` it decides whether the command was
taken or refused by the refusal rules of the time base specification. Because
a command is taken a few cycles after its write, the rules cannot decide when
``Nc`` is 4,096 counts or more ahead of the live count at the write but not 8
cycles later, or when the write comes 40 to 128 counts after the ``Nc`` of the
previous change, which stays pending for about 64 counts. The ``STEER``
interrupt of a refusal, due within 8 cycles of the write, decides those cases,
and everywhere else the checker asserts that the interrupt agrees with the
rules. A taken change must raise ``STEER`` within 16 cycles of the arrival of
its count ``Nc``, and a ``STEER`` that no change or command explains fails.
While a change is pending, writes to the ``CHANGE_*`` fields must answer with
an error.

PPS requests are then checked against this schedule:

* request counts increase between restarts, and no request comes before a
  set has been taken;
* the first request at or after the ``Nc`` of a set is for a second above the
  one that was set, and every later request is for a second above the last;
* when no other change is due at or before the pulse and ``PPS_EN`` has been
  set since the live count was 4,096 counts short of it, the first request
  after a set to second ``S`` is for ``S + 1``, at the first count ``N`` with
  ``value + (N - Nc) * r >= S + 1`` seconds, which the checker computes in
  closed form from the written fields.

A steering step keeps the order. The second of a request is read inside the
unit (the target second of the PPS block), because the request port carries
only the count and software reads the report registers when it chooses. The
checks of the integrator windows, of a change's place ahead of the look-ahead
and of the hand-over of a kept second also read internal signals, because no
port shows them. A command written before the previous one was decided, or
cut by a restart, leaves the schedule unknown. The checker then prints a note
and follows no PPS order until the next restart or reset. No test does this.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``time_pps_set_back``, ``time_pps_set_back_l1``
     - Time is set so that second K + 1 fires, then set to an earlier second J
       (K = 700 with J = 699, then K = 900 with J = 400), and J + 1 fires. The
       requests to the fe side, the ``PPS_*`` report and the ``PPS`` interrupt
       are compared with the model, which gives one pulse after each set and
       none at a set.

Acquisition against the floating-point detector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The acquisition unit testbench feeds ``cpg_acq`` with band samples and
compares each record with the bit-exact model, and its statistic with a
floating-point detector that starts from the same 4-bit band samples at
40.92 Msps (exact wipe-off, decimation, correlation, dechirp, transform and
accumulation in double precision). Its README lists every case and figure.
The CI cases sweep rate, Doppler and code delay on the grid and midway for L1
C/A, L1 BOC(1,1) and L5, with one full 128-ms block, and two cases start a
search just after a code epoch (the slot's code borrowed from the previous
period, the secondary index wrapped back, a data transition inside the
search). ``acq_drift_l5`` feeds ``cpg_acqpost`` alone with the model's
partial sums for 64 blocks of N = 8 with a bin at 400 Hz, a drift of four
hypotheses. ``make acq-sweep`` (48 points on the bit-exact model) and
``make acq-drift-long`` (L1, N = 128, M = 64, 30 Hz/s) run outside CI.

Two tests check the start values of the code drift, which the search slot adds
as two complemented words and a term of 2 in registered halves. When the drift
steps are zero both low halves are all ones, and the carry out of the low half
is 2.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - What it does
     - Checks
   * - ``acq_l1_drift_zero``
     - One L1 search on slot 1 of the L1 build (random code of 300 chips,
       N = 8, M = 1, ``MAP_EN`` set) with a bin spacing of 1,000 and a rate
       step of 12,345, so that D_f = D_r = 0 and no rate or bin drifts.
     - The record equal to the bit-exact model, and all 32,768 cells of the
       map equal to the model's map, which ``dv/model/acq_map.py`` writes
       from the case when the test runs.
   * - ``acq_post_sum``
     - ``cpg_acqpost_sum`` at 64 bits (split at 32) and 48 bits (split at
       24) against a plain sum: every pair of edge words (low half all ones,
       all ones less one, 0 or 1, high half all ones, 0 or random) with each
       small term from 0 to 3, the start values of a zero drift, and 20,000
       random sums.
     - Every sum exact.

The other acquisition tests run on the flop path of the RAM wrappers, so two
are also built on the macro path (``dv/unit/acq/files_macros.f``, which
defines ``CPG_RAM_MACROS`` and adds the macro models). A slot's sample buffer
is tiled into rows of macros, 40 for slot 0 of the L1/L5 build and 4 for an L1
slot, and each correlation buffer into four rows. Logic that serves one group
of rows can fail in a way that corrupts only the samples or cells stored
there, which no flop-path test can see. ``acq_mf_load_macros`` runs the cases
of ``acq_mf_load`` (an L5 search on slot 0 and an L1 search with its map on
slot 1, N = 8, M = 1), and ``acq_l1_pair_macros`` runs one L1 case with its
map on both slots of the L1 build from one stream. Each search covers all 512
hypotheses over 8 ms, four times the two milliseconds the sample buffer holds.
Both tests compare every record with the bit-exact model exactly as the
flop-path tests do, check the unit's macro count (126 and 83), and fail when
any macro of the unit was never read.

The matched filter keeps the read address of the sample buffers in several
registers, one per group of macro rows, and the bound checker asserts in
every cycle after reset that all of them are equal. A copy that was made to
count by two fails ``acq_l1_basic`` on that assertion.

Maps and records leave ``cpg_acqpost`` through a register slice with a skid
register, so the bus sees write data straight from flops. The bound checker
counts the beats that the slice takes and sends, and asserts that the count
always equals the beats it holds, that a stalled beat stays as it is, and that
each beat goes out next in the order it was taken.

Acquisition searches ended by the stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After an fe reset the core delivers the L5 sample of the restart count one
cycle before ``time_break``, and its index is lower than the one the slot
expects. The L1 pair of an odd restart count comes with ``time_break`` and
``ok`` low. These tests drive ``cpg_acq`` with the stream restarting at count
11 in this order, 30,000 samples into the search, and compare a restart with a
real skip that no time break follows. Each expects one record, holding the
status and no floor or peaks, one SEARCH_ERROR and ``OVERRUN`` clear.

A restart can also reach a slot that still waits for block ``S``, and a
restarted index at or past ``m_S`` then looks like a late start. The
``restart_wait`` tests restart the stream in the same order 100 samples before
``m_S``, after reading the slot's state as waiting, with the restarted index 7
past ``m_S`` or exactly at it. The time break must win, so each expects
TIME_BREAK in ``STATUS`` with ``REFUSED`` and ``OVERRUN`` clear and one
SEARCH_ERROR. Only the L5 sample at ``m_S`` starts the search before the
break, so that test alone gets a record, and the others stop before sampling
and get none. The acquisition specification does not say whether a search
stopped before sampling writes a record, so the tests accept either, and a
record that is written must hold TIME_BREAK and no floor or peaks. At the top
level an fe reset restarts the count at 0, which reaches ``m_S`` only for
block 0, and a slot refuses a search for block 0 at the command once it has
seen any count. The case is therefore made in the unit testbench only.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
     - Expected status
   * - ``acq_l5_restart``
     - L5 search on slot 0 of the L1/L5 build, index 11 then ``time_break``
       one cycle later
     - TIME_BREAK in ``STATUS`` and the record
   * - ``acq_l1_restart``
     - L1 search, index 5 with ``ok`` low and ``time_break`` in the same
       cycle
     - TIME_BREAK in ``STATUS`` and the record
   * - ``acq_l5_skip``
     - L5 search, one index skipped, no time break
     - DATA_LOST in ``STATUS`` and the record
   * - ``acq_l1_skip``
     - L1 search, one index skipped, no time break
     - DATA_LOST in ``STATUS`` and the record
   * - ``acq_l5_restart_wait``
     - L5 search waiting for its block, index ``m_S + 7`` then ``time_break``
       one cycle later
     - TIME_BREAK in ``STATUS``, and in the record if there is one
   * - ``acq_l1_restart_wait``
     - L1 search waiting for its block, index ``m_S + 7`` with ``ok`` low and
       ``time_break`` in the same cycle
     - TIME_BREAK in ``STATUS``, and in the record if there is one
   * - ``acq_l5_restart_wait_at``
     - L5 search waiting for its block, index ``m_S`` then ``time_break`` one
       cycle later
     - TIME_BREAK in ``STATUS``, and in the record if there is one
   * - ``acq_l1_restart_wait_at``
     - L1 search waiting for its block, index ``m_S`` with ``ok`` low and
       ``time_break`` in the same cycle
     - TIME_BREAK in ``STATUS``, and in the record if there is one

Code bias near zero Doppler
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At zero Doppler the code NCO advances exactly a quarter chip per L5 sample and
a twentieth of a chip per L1 sample, so the chip edges sit at the same
sub-sample point for the whole run. A replica that takes each sample wholly
from one chip cannot see a delay inside that step, and its DLL settles on a
step edge, up to half a sample (0.125 chip on L5, 0.025 chip on L1) away from
the truth. The edge-weighted replica of the NCO rules is there to remove this.

``bias_zero_doppler`` (``dv/unit/bias``, in CI) checks it on the model's
bit-exact correlator. It steps the true code delay through one tracking sample
in 16 steps and, for each delay, moves the replica in the same steps up to
9/16 sample either side. The mean over the full 1-ms dumps of
``(|E| - |L|) / (|E| + |L|)`` from the early and late taps (4 samples on L1, 2
on L5) gives the discriminator curve, and its zero crossing is the point where
the DLL settles. Each delay uses 5 ms of samples at 70 dB-Hz with the
scenario's noise and 4-bit quantizer. The noise dithers the quantizer, and it
is the same for every delay.

The samples come from an integrating front end (each band sample averages the
signal over one sample period, ``Satellite.windowed_baseband``). Samples of
square chips taken at instants would carry the same staircase as the old
replica, because nothing in them moves until an edge crosses a sample instant.
The same run is repeated with a hard-limited replica (weights 0 or 32 only,
the code at ``C(m)``) built inside the test, which must exceed the limit so
that the test is known to catch a return of the old replica.

.. list-table::
   :header-rows: 1

   * - Band
     - Doppler
     - Edge-weighted, worst
     - Edge-weighted, mean
     - Hard-limited, worst
   * - L1
     - 0 and 2 Hz
     - 0.0018 chip
     - +0.0016 chip
     - 0.0220 chip
   * - L5
     - 0 and 2 Hz
     - 0.0050 chip
     - +0.0042 chip
     - 0.1100 chip

The limit is 0.01 chip. The figures were measured with
``make test TESTS=bias_zero_doppler`` (the test prints every delay with
``--verbose``), which takes about two minutes. The hard-limited figures are
0.5 - 1/16 sample, because the delay grid is 1/16 sample. The edge weight is
rounded to the nearest 32nd. On this grid every replica edge falls on a whole
32nd of a sample, where rounding and truncation agree, so the L5 mean of
+0.004 chip is the noise of the seed, which every delay shares (seeds 12 and
13 give -0.0020 and -0.0026 chip). ``bias_lane.py --shift`` moves every delay
by a fraction of a step to reach edges off that grid. At a shift of 3/128
sample on L5 the rounded weight gives a worst of 0.0031 chip, where a
truncated one, rebuilt outside the project for this comparison, gave 0.0110.

``make test-bias-lane`` (outside CI, about 4 minutes for L1 and 20 for L5)
runs the same sweep and samples through the RTL lanes in the correlator's
unit testbench, all 16 delays in one sample stream with the channels
restarted at each delay. Every dump is bit for bit with the model, and the
zero crossings equal those of ``bias_zero_doppler``: worst 0.0018 chip (L1)
and 0.0050 chip (L5).

``top_bias_pull_l1`` and ``top_bias_pull_l1l5`` (``make test-bias``) start
channel 0 (and channel 24) 0.1 chip ahead of the truth at zero Doppler, with
the code 0.3 sample past a whole chip, at 70 dB-Hz and with a 40 Hz DLL. The
error must fall under 0.005 chip before record 30 and its mean over the
following records must stay under 0.01 chip. 70 dB-Hz is used because at
40 dB-Hz the noise of a 30-ms mean is about 0.01 chip. Each run takes 21.5
million core cycles (about 7 minutes).

.. list-table::
   :header-rows: 1

   * - Test
     - Channel
     - Settled from record
     - Code bias
     - Spread
   * - ``top_bias_pull_l1``
     - 0 (L1)
     - 16
     - +0.00033 chip
     - 0.00052 chip
   * - ``top_bias_pull_l1l5``
     - 0 (L1)
     - 17
     - +0.00020 chip
     - 0.00064 chip
   * - ``top_bias_pull_l1l5``
     - 24 (L5)
     - 9
     - -0.00055 chip
     - 0.00107 chip

``top_bias_zero_l1`` and ``top_bias_zero_l1l5`` repeat the 200-ms code-bias
run of ``top_bias`` on the ``bias_zero`` scenario, with channel 0 (and channel
24 in the L1/L5 build) static at zero Doppler, the code phase 0.3 tracking
sample past a whole chip, and the integrating front end. They run through
``make test-bias``, outside CI, with the same 0.01-chip limit. Note that the
channels start from the truth and the 0.1 Hz DLL moves less than a tenth of
the way to a settling point in 200 ms, so these runs check the whole chain at
zero Doppler bit for bit but give a weak bias figure. The settling error is
measured by ``bias_zero_doppler``.

.. list-table::
   :header-rows: 1

   * - Test
     - Channel
     - Code bias
     - Spread
   * - ``top_bias_zero_l1l5``
     - 0 (L1)
     - -0.00028 chip
     - 0.00035 chip
   * - ``top_bias_zero_l1l5``
     - 24 (L5)
     - -0.00028 chip
     - 0.00018 chip

These figures were measured with ``make test TESTS=top_bias_zero_l1l5`` (the
``test-bias`` row run on its own, 8 min 19 s), with all 202 records bit for bit.
``top_bias_zero_l1`` was not run.

Vector-tracking aiding
~~~~~~~~~~~~~~~~~~~~~~

The aiding tests start their channels from the truth with a staged aiding
word, as the tracking tests do, and then work through a list of timed steps
that the model writes together with the START script (model command
``aiding-start``). The steps are AIDING, START and STOP commands, steering
segments written behind a prediction ring's ``TAIL``, a write of a loop
register, and register reads that the testbench logs for the model. Each step
waits for an L1 block that the model has chosen so that no channel closes a
dump from three blocks before to two blocks after it. The loop and the channel
unit then see the step between two dumps of every channel, and the model knows
which integrations come before it. A step reached a block late fails the run.
The scenarios put the code epochs of all channels at the same point of the
millisecond, in the middle of an L1 block, which leaves most blocks free for
steps.

While it waits, the testbench empties ring 132 (64 entries at
``0x01_6000_0000``) and the measurement ring, and at the end it checks
``RECORDS`` against the number of records it found. The model command
``aiding-check`` runs the model through the same steps and compares:

* every discriminator record of every channel, field by field and in order per
  channel, with the unused bits and words 26 to 31 at 0;
* ``COUNT`` of every record against the truth's code epoch, within one tracking
  sample plus 0.05 chip;
* every logged register under its mask;
* the measurement records up to the STOP, in the tests that say so below;
* the case the scenario is built for, in the model's own run, so that a
  scenario that no longer shows it fails.

The model keeps per channel the word in force and one pending word with its
block, and applies the channel unit's state changes and its LOST rule to the
loop. A flush removes from the channel's segments those that switch at or
after the command's block and have not been applied.

.. list-table::
   :header-rows: 1
   :widths: 18 38 34 10

   * - Test
     - What it does
     - Cover points
     - Finding
   * - ``top_aiding_records``
     - L1 channels 0 and 2 (and L5 channel 24 in the L1/L5 build) start with
       ``RECORD`` set, channel 1 without. Ring 132 has one entry more than
       there are recording channels, and the testbench leaves it alone for
       2.5 ms, so after the first millisecond every record is refused. Then
       the next entry answers SLVERR, which stops the ring until the
       testbench enables it again 1.5 ms later. Every channel is stopped
       after about 9 ms.
     - Records from the first integration of the run on, equal to the model,
       none from channel 1; the lost records counted in ``RECORDS_LOST`` and
       in the ``LOST`` field of each channel's next record, which reads 3
       (refused 1, then an error on a record that carried 1, then refused
       with 2); ``COUNT``
       against the truth; a staged word with
       ``CARRIER`` = 3 answers SLVERR and leaves the register at 0; AIDING
       refused with NOT_RUNNING on an idle channel (``RESULT`` 0x1C8) and
       with START_LATE for a past block (0x118), the word unchanged; the loop's
       ``AIDING``, ``STATUS`` and the channel's ``STATUS`` after the START,
       and ``AIDING`` 0 after the STOP; ``RECORDS``, ``RECORDS_LOST`` at 0 and
       the RECORD interrupt; measurement records bit for bit.
     -
   * - ``top_aiding_switch``
     - Every channel has four orbital segments queued at the take-over, one
       switching two blocks before the AIDING's block and three after it.
       Channel 0 goes to ``CODE`` 1 and ``CARRIER`` 2 with FLUSH and writes
       two steering segments behind ``TAIL``, then goes back to scalar with
       FLUSH, which removes its second steering segment. Channel 1 gets an
       AIDING for a later block that a second AIDING (``CODE`` 1,
       ``CARRIER`` 1) replaces, without FLUSH, so its orbital segments still
       switch, and it returns through ``CODE`` 1 alone. L5 channel 24 goes to
       ``CARRIER`` 2 with FLUSH, then to ``CODE`` 1, then back with FLUSH.
       About 10 ms.
     - The new word on the first integration whose last dump is in the block,
       each way; the gating bits and the offset part of every record; ``R_o``
       not 0 at the take-over (checked in the model run); ``RESULT`` 0x104,
       ``LAST_BLOCK`` and the pending word in the loop's ``AIDING``; the
       measurement records, which show the NCO with the kept and the removed
       segments.
     - V1, V3
   * - ``top_aiding_restart``
     - Every channel goes to ``CODE`` 1 and ``CARRIER`` 2, channel 0 by an
       AIDING with NEXT (``CMD`` 0x14, block ``c + 2``). Then an AIDING
       (``CODE`` 1, ``CARRIER`` 1) for a block 16 L1 blocks ahead is pending
       when a START with a scalar staged word restarts the channel as run 2
       before that block.
     - ``LAST_BLOCK`` of the NEXT form two blocks after the block the
       testbench waited for; the pending word cleared by the START (loop
       ``AIDING``), run 2 with
       word 0x8 in every integration, also past the pending block; the
       records of run 1 up to the START; channel and loop ``STATUS`` and
       ``LSTAT`` 0 after the START.
     - V5
   * - ``top_aiding_weak``
     - Channel 0 (and 24) is held with ``CARRIER`` 2 and an assistance stream
       unrelated to the data (one symbol a code period, pattern 0 1 1 0 0 1),
       with ``MM_WINDOW`` 8 and ``MM_THRESH`` 0. Channel 1 tracks in scalar
       mode. After about 4 ms ``CL_THRESH`` is raised to 0xFFFF, so code lock
       drops after ``LOCK_OUT`` (3) integrations and every channel reports
       LOST.
     - Sticky ``MISMATCH``, ``MISMATCHES`` and the WIPE_MISMATCH interrupt
       without wipe fallback (no ``COSTAS`` bit in any record); ``LOST`` in
       ``LSTAT`` while the channel stays in TRACKING with reason COMMAND and
       ``chan_enable`` set; scalar channel 1 goes to LOST with ``LOSSES`` 1
       and its records stop.
     - V4
   * - ``top_aiding_dump_edge``
     - Every AIDING names a block in which its channel closes a dump. The
       codes are placed so that three of these dumps (four in the L1/L5
       build) fall on the first sample of their block, where every sample of
       the integration lies in the block before. Channel 0 goes to ``CODE`` 1
       and ``CARRIER`` 2 at such a block and back to scalar by an AIDING with
       NEXT two blocks before its dump. Channel 1 goes to ``CODE`` 1, then at
       its edge block, named two blocks ahead, to ``CARRIER`` 2 with the DLL
       back on, then to scalar. Channel 2 goes to ``CODE`` 1 and ``CARRIER``
       2 and comes back at its edge block. L5 channel 24 goes over at its
       edge block and comes back by a command written in the L1 block after
       its previous dump, about when the loop takes that dump. No segment is
       queued. About 9 ms.
     - The new word from the integration whose last dump is in the named
       block on and the old word in the one before, each way, with the
       gating bits and offset part of every record; every edge dump on its
       block's first sample (checked in the model run); ``RESULT`` 0x104,
       ``LAST_BLOCK``, the pending word in the loop's ``AIDING`` and
       ``LSTAT``; the measurement records.
     -

All nine runs (the eight above and ``top_aiding_handover_l1`` below) passed
with ``make test TESTS_ONLY="top_aiding_*" JOBS=2``, each in 41 to 90 s on the
last run. None of them covers a FIFO overflow, a time break during a flush or a
flush with a fetch in flight.

``top_aiding_handover_l1`` runs in the L1 build only, as the handover tests do,
because its cost is in the search. It is ``top_handover_l1`` with ring 132 open
and ``AIDING`` = 0xA (``RECORD``, ``CARRIER`` 1) staged before the HANDOVER.
The engine's answer must take that word, so the handed-over channel pulls in
with the PLL terms on and the FLL terms off in FLL mode and writes a record of
every integration, and ``handover-check --word 10 --disc disc.hex`` compares
them with the model as well as the measurement records. It covers the HANDOVER
half of V5.

``top_aiding_weak`` runs its channel at 40 dB-Hz and makes the mismatches with
a wrong stream and the LOST indication with ``CL_THRESH``, because a channel at
the C/N0 of the finding trips both detectors by chance only over seconds of
signal. The aiding tests are not in the coverage list. Each runs 4 to 10 ms of
signal, several minutes of coverage simulation per millisecond.

Correction table and run numbers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Three more tests run on the aiding scenarios' steps and ``aiding-check``, with
scenarios of their own (``corr_consecutive``, ``corr_parity_seq`` and
``run_reuse``). Every channel starts in FLL_PLL (PLL in ``corr_parity_seq``)
with its filters designed for its real code period and writes a discriminator
record of every integration.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - What it does
     - Checks
   * - ``top_corr_consecutive``
     - L1 channel 0 tracks a loaded random 60-chip code (and L5 channel 24 a
       300-chip code in the L1/L5 build) at 55 dB-Hz, no data, ``INT_LEN``
       1. A code period is 1,200 tracking samples, 1.17 blocks, so most
       pairs of integrations end in consecutive blocks and their corrections
       are due at consecutive blocks, held in the two entries of the table.
       About 4 ms, 59 integrations on L1 and 120 on L5.
     - Every record up to the STOP and its count, in particular
       ``CODE_DLL``, ``FREQ_O`` and ``RATE_O`` with every correction applied
       once at its due block; ``LATE_CORR_COUNT`` 0 and no LATE_CORR
       interrupt; channel, loop and correlator ``STATUS``. The STOP is
       written in L1 block s, and ``BLOCK_L1`` must still read s after it.
       Each channel's records in the ring must be the first n of the model's,
       with no gap and no field that differs. They must include every record
       whose closing dump was sent in a lane turn up to band block s - 2 (L1)
       or 2s - 2 (L5), and none from turn s (L1) or 2s + 1 (L5) on, which
       start after the STOP. The turns between may fall on either side of
       it. ``RECORDS`` must equal the entries found in the ring and
       ``RECORDS_LOST`` must be 0. The model run must hold at least four
       pairs in consecutive blocks per channel.
   * - ``top_corr_parity_seq``
     - One channel, 3 in the L1 build and L5 channel 27 in the L1/L5 build,
       tracks a static loaded code at 55 dB-Hz, no data, with ``K_AID`` 0
       and ``CODE_NOM`` set so that a code period is 523,264 / 255 tracking
       samples (100 chips on L1, 513 on L5). That is two blocks and 4.016
       samples, so 255 periods make 511 blocks. PLL only, DLL gains 0,
       ``CL_THRESH`` 0, ``INT_LEN`` 1, START in L1 block 6
       (``+start_block``). The first whole integration ends on sample 1,022
       of block 9 (L1) or 15 (L5) and the next 255 end in even blocks, so
       the loop's ``SEQ`` wraps and the next correction of an odd block, due
       at block 525 (L1) or 531 (L5), carries ``SEQ`` 1 again. About 28 ms
       and 273 records on L1, 15 ms and 288 records on L5.
     - Every record, register and the STOP window as in
       ``top_corr_consecutive``. The model run must also apply that
       correction with ``dF`` not 0 after 255 of the other parity, compare a
       record after it and at least 258 in all, and have no late correction.
       A lane that compares only ``SEQ`` skips the correction, so ``FREQ_O``
       and ``RATE_O`` differ in every record from its due block on.
   * - ``top_run_reuse_l1``
     - Channel 1 starts as run 1, writes corrections for about 4 ms and
       stops. Channel 1 and then channel 0, which has had no START since the
       reset, each get 255 STARTs for a block 1,000 blocks ahead, which
       replace one another before the lane acts on them, and a STOP. Both
       then start in the same block and run for about 3 ms. With run numbers
       that wrapped, channel 0 would get run 0, the table's reset entry, and
       channel 1 run 1, whose last correction is still in the table.
     - ``LATE_CORR_COUNT`` 0 and no LATE_CORR interrupt; no LATE_CORR flag in
       the measurement records; the offset part of every record of the new
       runs free of the earlier run's correction; the run numbers in channel
       and loop ``STATUS`` (run 1 for channel 0, run 3 for channel 1, having
       skipped 0 and the lane's run 1) and the run and sequence numbers in
       the correlator's per-channel ``STATUS``.
   * - ``top_run_reuse_l1l5``
     - The same steps in the L1/L5 build, where L5 channel 25 takes the part
       of channel 1 and L5 channel 24 that of channel 0. Every block number
       of an L5 channel is in its own band, twice the L1 block.
     - The checks of ``top_run_reuse_l1`` for all four channels, with run 3
       for channels 1 and 25 and run 1 for channels 0 and 24.

In both ``top_run_reuse`` tests the measurement record entries of a channel
are compared with the model's snapshots, LATE_CORR flag included, and the check
fails if the new run of any channel has no entry in the records compared (two
per channel with the seeds in the tests) or if the model flags one of them
LATE_CORR. No
top-level test makes a late correction. By the loop and correlator
specifications no traffic at the top's ports can make the loop miss its
1,000-cycle budget, so a set LATE_CORR flag is checked only in the correlator
and measurement unit tests.

Fetch deadline, record load and the closed vector loop
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Three more top-level tests take the aiding features to their limits, in both
builds. Their scenarios, START scripts, segments and checks come from the
model commands ``vector``, ``vector-start``, ``vector-segments``,
``vector-search`` and ``vector-check``. They read ring 132 with a collection
task of their own, which also checks and times every record.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - What it does
     - Checks
   * - ``top_fetch_all``
     - Every channel of the build tracks at 40 dB-Hz with an empty prediction
       ring and the memory at 512 cycles. The testbench times the steps of
       the tightest band's ``BLOCK`` register (L5 in the L1/L5 build) and
       reads it about 60 cycles before a step. It then gives every channel one
       segment, 3 Hz off the truth, in entry 0 of its ring, switching at the
       first sample three blocks of its band after the value read, and writes
       every ``TAIL`` at once.
     - No SEG_LATE interrupt. Every measurement record bit for bit with the
       model, which applies each segment on its switch sample, so a switch
       one sample off shows in the carrier phase of the next record. Every
       queue holds one entry (``LEVEL``) before the first switch. The fetch
       time of every target, from its ``TAIL`` write to the last beat of the
       burst that reads the entry (probed on the AXI ports), and from the
       ``BLOCK`` read, which must be within 16,900 cycles.
   * - ``top_record_load``
     - Every channel tracks at 45 dB-Hz with ``AIDING`` = 0x8 (RECORD) from
       its START, 1-ms integrations and 1-ms measurement epochs. 1 ms after
       the START an 8 ms L1 search on slot 0 writes its 128 KB map to
       ring 130. The run covers 12 ms of records.
     - ``RECORDS_LOST`` 0, ``LOST`` 0 in every record, the aiding word 0x8,
       ``INT_LEN`` 1, every channel's records in order with ``PERIOD`` one up
       each time and one per millisecond after the first two, ``RECORDS`` equal to the
       records read, the search result and map in their rings, no
       measurement record dropped. Reports the worst and mean record latency.
   * - ``top_vector_loop``
     - Four L1 channels (and two L5 channels in the L1/L5 build) at 45 dB-Hz
       start with ``AIDING`` = 0xD (RECORD, CARRIER 2, CODE 1) from the truth,
       their code 0.1 chip ahead or behind and their frequency off by a
       receiver clock error of 5 Hz at L1. The testbench plays flight
       software from the records alone and writes a segment for every record,
       switching three blocks after ``BLOCK``, with ``F_p`` from its estimate
       less the record's ``FREQ_O``. The memory is at 512 cycles. The run
       covers 78 ms.
     - Over the second half of the run, at every measurement epoch, code
       phase within 0.05 chip and Doppler within 2 Hz of the truth on every
       vector channel. No SEG_LATE flag or interrupt, and the record checks
       of ``top_record_load``.

The fetch rule holds at the testbench memory's worst read latency, which we
set at 512 core cycles (1.4 µs at 360 MHz). That is a latency a DDR read can
show through an SoC interconnect under heavy load, and it is well above the
few hundred nanoseconds of an idle one. ``+mem_read_latency=N`` holds the
first beat of every read burst at least ``N`` cycles after its AR handshake.
It is 0 unless a test sets it, so every other test sees the memory as before.

The record latency is measured from outside. For every record the testbench
takes the core cycle at which the last band sample of the record's block
``BLOCK`` left the band port, and the core cycle of the write response of the
record's entry, which is when ``TAIL`` moves. The difference contains the
lane's turn and the loop's work as well, so it is an upper bound on the time
from the correction write to ``TAIL``.

The software of ``top_vector_loop`` keeps one receiver clock frequency for all
its channels, and per channel a frequency term and a code rate. For the first
20 ms it only fits a line to each channel's Costas phase (the arctangent of the
prompt sums) and then takes the mean slope, in L1 cycles, as the clock term.
From there a PLL closes through the segments: a common part on the mean phase
drives the clock term and each channel's own part drives its frequency term,
both second-order loops of 3 Hz on the phase less the fitted phase at the end
of the fit. A PLL alone would also pull the 5 Hz in, but its overshoot at a
bandwidth that keeps the jitter well under 2 Hz lasts tens of milliseconds.
The code loop starts as a running mean of the code error that ``DISC_CODE``
shows, taking out ``1/(n + 2)`` of it at the channel's record ``n``, and
settles at a fiftieth. The test narrows the L5 early-late spacing from one
chip to half a chip (``SPACING`` 1 and 5), because the variance of the code
error grows with the spacing. Its band samples come from the integrating
front end of the model (``Satellite.windowed_baseband``), because the code is
judged against the truth.

The figures below were measured with ``make test TESTS_ONLY="top_fetch_all_*
top_record_load_* top_vector_loop_*" JOBS=2`` on the integrated design. The
record latency is the upper bound defined above.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
     - L1 build
     - L1/L5 build
   * - ``top_fetch_all``
     - worst fetch from the ``TAIL`` write, core cycles
     - 3,028
     - 4,928
   * - ``top_fetch_all``
     - worst fetch from the ``BLOCK`` read (budget 16,900), core cycles
     - 3,290
     - 5,303
   * - ``top_record_load``
     - records read, none lost
     - 264
     - 397
   * - ``top_record_load``
     - worst and mean record latency, core cycles
     - 29,706 and 7,264
     - 29,711 and 5,998
   * - ``top_vector_loop``
     - worst code error over the second half, chip
     - 0.020
     - 0.019
   * - ``top_vector_loop``
     - worst Doppler error over the second half, Hz
     - 0.48
     - 0.62
   * - ``top_vector_loop``
     - clock correction at the end, for a start error of 5 Hz at L1, Hz
     - -5.047
     - -4.887
   * - ``top_vector_loop``
     - worst record latency, core cycles
     - 21,319
     - 21,325

Simulation rate
---------------

The rate depends mostly on how many channels run, because an idle lane costs
little. It was measured between the START and the end of a run, from the
``rate mark`` lines the testbench prints with the wall clock, with two runs in
parallel on an 8-core machine:

with the simulator running ``tb_top`` from ``dv/tb/files_l1.f`` with
``+test=track_all +end_count=120000 +max_cycles=9000000`` (seed 23) and
``+test=bias +bias +end_count=8300000 +max_cycles=80000000`` (seed 41), and the
same with ``dv/tb/files_l1l5.f``. The command line of the simulator is the one
in ``tools/tools.mk``.

.. list-table::
   :header-rows: 1

   * - Build
     - Run
     - Core cycles
     - Wall time
     - Rate
     - One simulated millisecond
   * - L1
     - 24 channels (``track_all``)
     - 1,050,954
     - 47.2 s
     - 22,200 cycles/s
     - 16 s
   * - L1/L5
     - 36 channels (``track_all``)
     - 1,047,052
     - 55.4 s
     - 18,900 cycles/s
     - 19 s
   * - L1
     - 1 channel (``bias``)
     - 73,014,747
     - 459 s
     - 159,000 cycles/s
     - 2.3 s
   * - L1/L5
     - 2 channels (``bias``)
     - 73,010,793
     - 449 s
     - 163,000 cycles/s
     - 2.2 s

The 200-ms code-bias run takes about eight minutes per build and runs through
``make test-bias``, outside CI. The CI tests take 70 to 200 s each, including
the model's own runs, so the top-level tests of both builds take about five
minutes of wall time on 8 cores next to the unit tests.

The assisted tests are longer, because a 20-ms loop needs about 60 to 80 ms
of signal for a few integrations. ``make test TESTS_ONLY="top_wipe_*
top_mismatch_*" JOBS=2`` took 388 s (``top_wipe_l1``), 494 s
(``top_wipe_l1l5``), 387 s (``top_mismatch_l1``) and 704 s
(``top_mismatch_l1l5``) on the shared 8-core machine at a load average of
about 20, so they were given time-outs of 1,500 s and 1,200 s. At the rates
of the table above they would take about three minutes each.

The rate with no channel running was measured over the 1-s gap of
``top_handover_4s_l1`` and ``top_handover_4s_l1l5``, run side by side with
``make test-handover-4s HANDOVER_LONG_MS=1000`` while other work kept the
machine's load average between 8 and 32:

.. list-table::
   :header-rows: 1

   * - Build
     - Core cycles
     - Wall time
     - Rate
     - 4 s of stream
   * - L1
     - 360,324,157
     - 3,729 s
     - 96,600 cycles/s
     - about 4.1 hours
   * - L1/L5
     - 360,143,998
     - 4,157 s
     - 86,600 cycles/s
     - about 4.6 hours

The 4-s handover therefore runs through ``make test-handover-4s`` and has not
been run to 4 s yet. Both 1-s runs passed (3,996 s and 4,531 s in all), with
channel 0 armed 20,208 L1 blocks and channel 24 armed 40,412 L5 blocks after
the search's start block, armed about 20,000 and 40,000 core cycles after the
command, and every record bit for bit with the model. In CI the handover comes
20 ms after its search. ``top_handover_gap_l1`` took 382 s and
``top_handover_gap_l1l5`` 450 s with a load average near 25, and with a 100-ms
gap they had taken 542 s and 647 s.

CI run time
~~~~~~~~~~~

Two CI tests were shortened to end soon after the last record they compare,
because the span after it only repeated what the compared records already
show. The records and events each test is for are all still in the run. Spans that a requirement's figure rests
on (the 60-s jitter run, the 200-ms code-bias runs, the 128-ms search block
and the 4-s handover) are kept. The longest CI tests keep theirs too, because
their length is what they check. ``top_wipe`` needs four 20-ms integrations
and ends with the record after the fourth, ``top_mismatch`` needs the Costas
integration that follows the fallback at 40.7 ms and ends with the record
after it, and ``top_handover_gap`` is about its 20-ms gap and the 8 ms of
records after the handover.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Test
     - Span, core cycles
     - Why the shorter run still checks its target
   * - ``top_fifo_overflow``
     - ends at count 131,000 instead of 190,000, 1,170,830 instead of
       1,692,274 cycles
     - The overflow comes in the L1 block right after the record of epoch 0
       (counts 41,296 to 41,724 may lose samples). The record of epoch 1
       follows the invalid block and the loop update it holds back, and the
       record of epoch 2 shows the loop tracking on normally. The model now
       compares three records (one before the overflow, two after) where it
       compared four. ``FE_DROPPED``, FE_LOSS and the
       ``fifo_overflow_tracking`` cover point come before the cut.
   * - ``top_track_all``
     - ends at count 95,000 instead of 118,000, 856,650 instead of
       1,061,221 cycles (L1 build)
     - The check compares the records of epochs 0 and 1 (counts 40,920 and
       81,840) in both lengths. The run used to go on for 0.7 ms after the
       last of them with every channel busy, which no check looked at. It
       now stops 0.3 ms after it, which still leaves the three blocks every
       record check keeps between its last compared count and the end.

``top_fifo_overflow`` is the longest top-level run of ``make coverage``, which
starts it as soon as the build's coverage model is compiled. Run alone through ``make
coverage`` (``COVERAGE_TESTS`` naming only it), the shorter run simulated in
891 s (L1/L5 build) and 826 s (L1 build) after the build, at a load average
of 12 to 35. The longer run, started with its former plusargs on the same
coverage builds, took 1,162 s and 1,111 s at a load average of 5 to 12. Both lengths hit ``fifo_overflow_tracking``
306 times. The line and branch points that only the longer run reached (16 in
the L1/L5 build and 13 in the L1 build, C/N0 and lock statistics of the loop,
the loop log and two DMA writer branches) were all hit by unit tests of the
coverage list (``loop_reset``, ``loop_underrun`` and ``bus_dma_write`` among
others) in an earlier coverage run on the same RTL. A full ``make coverage``
has not been run with the shorter test.

Netlist checks
--------------

Outside CI, ``make netlist-test`` runs the ``smoke`` and ``track_short``
tests on the netlist of each build from ``make synth``, with the seeds of
their RTL runs, and ``make netlist-reset-x`` runs the reset check of
``top_reset_x`` on the same netlists. ``track_short`` is the shortest run
along the main path, from the band port through one tracking channel and its
loop to a measurement record compared with the model, in about 620,000 core
cycles. They use the platform's cell
models and the RAM macro models without delays, start every register and
macro word at x, and count the macro models against the netlist's macro list.
``make equiv-synth`` proves each synthesized unit top equal to its RTL, and
``make equiv`` each routed one.

Coverage
--------

``make coverage`` builds every testbench it runs under Verilator with line and
branch coverage and merges the results per build. Unit tests count towards
both builds. It runs every unit test that also runs under Verilator, and at
the top level ``top_smoke``, ``top_resets`` and ``top_fifo_overflow`` in both
builds; the list and the reason for each test left out are in
``dv/coverage/tests.list``. The target is 90% of the lines and of the branches
of ``rtl/`` in each build, and the report gives the figures per unit. Lines
excluded from the count are listed with their reason in
``dv/coverage/exclude.list``, and a figure under the target fails unless it is
listed in ``dv/coverage/misses.list``. Both lists are empty.

Under ``make ci`` the jobs of every step share the machine's cores, one job a
core, and a free core goes to the job with the longest path ahead of it, from
the processor times in ``dv/job_times.tsv``. A job that is not in the table yet
counts as half its time-out, so new and split tests start early. A Verilator
testbench is built in a job of its own before its tests, under the shortest
time-out of those tests, and each test's time-out covers its own run. The
longest chain, a top-level coverage build and its longest run, is the least
wall time ``make ci`` can take, so a run of more than about 20 minutes of
processor time is split to keep CI within its half hour.

The cover points of the requirements' corner cases are cover properties bound
into the design. Each must be hit at least once in the run.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Cover point
     - Case
     - Hit by
   * - ``seg_code_meas_one_sample``
     - a segment switch, a code epoch and a measurement epoch on one sample
     - ``corr_seg_code_meas``, ``corr_model_switch_epoch_measure``;
       ``top_seg_code_meas_l1``, ``top_seg_code_meas_l1l5``
   * - ``doppler_zero_code_wrap``
     - the Doppler crosses zero while the code NCO wraps on a block's last
       sample
     - ``corr_model_doppler_zero_wrap``
   * - ``handover_after_4s``
     - handover of a peak found 4 s earlier
     - ``handover_4s_l1``
   * - ``assist_mismatch``
     - an assistance stream off by one bit
     - ``loop_mismatch``, ``loop_random``, ``loop_underrun``;
       ``top_mismatch_l1``, ``top_mismatch_l1l5``
   * - ``fifo_overflow_tracking``
     - a FIFO overflow during tracking
     - ``top_fifo_overflow_l1``, ``top_fifo_overflow_l1l5``
   * - ``pps_near_steer_step``
     - a PPS request within one sample of a steering step
     - ``time_pps``, ``time_pps_l1``
   * - ``aiding_pending_applied``
     - an integration at or after an AIDING's block takes the pending word
     - ``aiding_directed``, ``aiding_random``, ``loop_aiding_block``,
       ``loop_aiding_pending``, ``loop_records`` and others, both builds
   * - ``record_fifo_drop``
     - a discriminator record finds the record FIFO full and is dropped
     - ``record_full``, ``record_bursts``, ``record_saturation``,
       ``loop_record_loss``, both builds
   * - ``aided_loss_held``
     - a loss reported by an aided integration leaves the channel in its state
     - ``chan_aiding_lost``, ``chan_aiding_race``, both builds
   * - ``flush_waiting_dropped``
     - a segment request that waited through a flush is taken before the ring
       move and dropped
     - ``pred_flush_pick``, ``pred_flush_pick_l1l5``, ``pred_aiding_traffic``
   * - ``mit_overload``
     - a blanking window is closed by force after MAX_RUN samples
     - ``mit_blank_threshold`` and the random ``mit_*`` cases
   * - ``mit_notch_applied``
     - a notch stage's applied state changes at a block start
     - ``mit_coast``, ``mit_k_change`` and the random ``mit_*`` cases
   * - ``mit_apply_cancelled``
     - a restart cancels a pending APPLY
     - ``mit_apply_cancel``

The top-level tests after a semicolon are not in the coverage run, because
they take far too long under Verilator, so ``make coverage`` does not count
them. Each was run once in the simulator, with the seed and plusargs of its
``tests.mk`` row, with a copy of the cover properties that prints each hit.
``seg_code_meas_one_sample`` was hit in L1 lane 0 of both builds and in L5
lane 2 of the L1/L5 build, at the sample of count 122,760, and
``assist_mismatch`` once in ``cpg_loop`` of each build, at the second
integration of channel 0 (40.7 ms).
Formal proofs
-------------

``make formal`` runs every proof in ``dv/formal/proofs.list`` with SymbiYosys
in parallel, 1,800 s at most each. A proof passes only when it is proved; a
failure, an unknown result, a time-out or a missing file fails the step, and a
proof listed as a known failure must fail. Each property is also a concurrent
assertion in the bound checkers, so the simulation tests check it too.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Proof
     - Property
     - Size and depth
   * - ``fifo_sync``
     - count equals writes less reads, never above the depth, flags agree; a
       chosen write leaves once, in its place, with its data
     - depths 4, 3 and 2, unbounded
   * - ``reset_sync``
     - the checker's ``copies_match_output`` and ``outputs_low_in_reset``, on
       the values just before each rising edge
     - 2 and 3 stages with 2 and 3 outputs, unbounded. The clock and
       ``rst_n_in`` are free at every time step (clk2fflogic), so the input
       can fall or pulse low between edges. The power-on reset is held over
       the first edge.
   * - ``fifo_async.order``
     - level at most the depth, no read when empty, no write when full, a
       chosen write read once in its place with its data, so the sample count
       crosses gapless and in order
     - depth 4, width 1, unrelated clocks, unbounded, without resets in
       operation
   * - ``fifo_async.reset``
     - either side reset at any time for any length: a clear that moves a
       pointer finds both sides held, a held side offers nothing, Gray and
       binary pointers agree while a side runs
     - depth 4, unrelated clocks, unbounded
   * - ``fifo_async.flush``
     - a word is never read after a reset of either side once the far side can
       know of it, and a word written while both sides run is read once, in
       its place
     - depth 2, unbounded
   * - ``fifo_async.settle``
     - each ping round trip ends within 5 rounds and a dropped request leaves
       the far side within 3, so both sides leave the hold within 28 rounds
       (a round is one cycle of the slower clock) after the later release
     - depth 4, unbounded
   * - ``bus_axil``
     - one transaction at a time, a write wins over a read offered with it,
       responses held until taken, unmapped addresses and partial strobes
       never forwarded and answered with SLVERR
     - whole module, unbounded
   * - ``bus_wr.bursts``, ``bus_rd.bursts``
     - at most four bursts open, no 4 KB crossing
     - unbounded
   * - ``bus_wr.data``
     - each data burst matches its address burst and comes from one client
     - three clients, records up to 40 beats, unbounded (k-induction, depth 6)
   * - ``bus_wr.commit``
     - a record commits after the responses of all its beats and carries any
       error to the ring table
     - three clients, records up to 40 beats, unbounded (k-induction, depth 3)
   * - ``bus_rd.transfers``
     - every burst belongs to one request and stays within one part of it,
       each beat reaches the client of its burst and no other one cycle later
       with its data, the last beat of a request is marked, and a request
       commits once, after its last beat, in finishing order, with its count
       and first error
     - four clients with four requests in flight each, one request slot of 16
       followed, unbounded (k-induction, depth 2)
   * - ``bus_rd.addr``
     - the followed request's bursts continue it at the next address of the
       current part (the entry at ``HEAD``, then ``BASE`` after the ring's
       end)
     - one request slot of 16 followed, full 36-bit addresses, unbounded
       (k-induction, depth 2)
   * - ``bus_ring.table``
     - every write of an entry comes from an operation on its ring; a commit
       without error moves ``TAIL`` or ``HEAD`` with wrap at ``SIZE`` and
       clears ``BUSY``; a commit with an error stops the ring and keeps both
       pointers; a lookup reserves only an enabled, idle, unstopped ring;
       register writes move a pointer only while the ring is disabled and
       idle; no commit in the table names an invalid ring; a ring move sets
       ``HEAD`` to ``TAIL`` of an input ring whatever its state, and a read
       ending after it keeps that ``HEAD``; the ``TAIL`` wake follows exactly
       the applied ``TAIL`` writes of a prediction ring
     - one table entry followed, unbounded (k-induction, depth 4)
   * - ``loop_aiding``
     - for one channel followed from the ports, with free requests on every
       other channel: after an aid for block ``b`` the first use at or after
       ``b`` gets the aid's word, later uses get it as the word in force, no
       use before ``b`` gets anything but the word in force, until the next
       START, STOP, aid or time break; the ``AIDING`` status agrees
     - 24 and 36 channels, unbounded (k-induction, depth 5)
   * - ``loop_record``
     - every record is written, counted in ``RECORDS_LOST`` or still held,
       a record is dropped only with eight held, one request is open at a
       time, and every accepted record sends exactly eight beats, none of
       them waiting more than three cycles on the unit, before its done
     - 24 and 36 channels, free bus within the write client protocol,
       unbounded (k-induction, depth 14)
   * - ``tables`` (ctab, mbox)
     - one grant at a time to a lane that asks, one answer per grant, the
       answer the last value written before the grant (correction table: to
       the channel and parity asked for, zero after the channel's START;
       mailbox: zero after a time break), a mailbox write blocks lookups
     - 3 and 4 channels, 8-bit data slice, unbounded

   * - ``chan_seq``
     - every mailbox entry of the followed channel gets a SEQ other than the
       one the lane reports in that cycle, and every START entry (including
       the one that commits a HANDOVER) and every loop START gets a run other
       than 0 and the lane's run. These are the checker's ``entry_seq_new``,
       ``start_run_new`` and ``loop_start_run_new``.
     - ``cpg_chan_state`` with 3 and 4 channels, with commits, status words and
       time breaks free after a reset at the start, unbounded (k-induction,
       depth 4). The lane's numbers for the channel change only to its SEQ and
       run taken at a lookup, and only while at most 83 entries have been
       written since that lookup. The lane acts two cycles after its grant, so
       it needs 2.

   * - ``corr_dump.periods``
     - for one channel of a lane, with turns of other channels between its
       own, STOP turns, time breaks at any cycle, free code phase, rate and
       code length and epochs at least 1,056 samples apart: every dump closes
       exactly on its epoch sample, sums exactly the samples since the
       previous epoch or the start, carries the ended period's count, its
       epoch index and the first dump's PARTIAL flag, and no epoch meets an
       open dump. A STOP turn sends every dump whose epoch is before the stop
       sample and no other, and no dump leaves the datapath after a time
       break until the next turn.
     - the real lane datapath at full width, unbounded by induction (depth
       26). The sums' values are not modelled, because the sample and code
       words are free, and neither is where the code NCO places an epoch.
       Sample counts are compared modulo 4096. The lane tests check sums and
       epoch positions against the models.

   * - ``corr_apply.once``
     - at every decision the lane applies a correction exactly when the rules
       say (own run; no entry of the block's parity applied in this run yet,
       or a ``SEQ`` or due block other than those of the last one applied;
       lookup of the block's parity; due by the signed 32-bit test of the due
       block less the block; not in a START block), the late flag is set when
       it is late, the SEEN flag, ``SEQ`` and due block of both parities
       written back equal the rule, and a table value (``SEQ``, run and due
       block) is applied at most once per run while the table holds it
     - ``cpg_corr_prep`` with 3 channels, the MAC program cut, lookups,
       commands, table writes, halts and turn timing free after a reset at
       the start, unbounded by induction (depth 24)
   * - ``corr_apply.due``
     - the properties of ``once``, and a due correction is applied at the
       next block of its parity: at most one such block ends while the table
       holds the followed value, due, of the channel's run and not applied
       since it was written, counted from its last write or the channel's
       START (the value written after the channel's lookup in its due block).
       The same bound holds for the value the lane's lookup last answered,
       counted from that answer, which is the form of the unit checker's
       ``corr_due_applied``. Applied means that the harness saw the lane
       decide to apply it. The lane's stored ``SEQ`` and block are not used
       for this.
     - the same harness, unbounded by induction (depth 24). The table writes
       are assumed never to repeat the run and due block of the last entry
       the lane applied from their parity in the run, which the loop keeps
       within the 2^32-block limit of the correlator specification.

The bound checker of ``cpg_corr_prep`` keeps the same rule in simulation. Its
``corr_due_applied`` counts from the lane's last answer, and an answer counts as
applied once the checker has seen the lane decide to apply it, in the run, since
the answer came. ``corr_due_block_new`` fails a new answer that repeats the run
and due block of the last entry applied from its parity, which is the case the
proof assumes away.

Two faults were planted in copies of ``cpg_corr_prep.v``: a decision that
compares ``SEQ`` only, as the lane did before it kept the due block, and a
write-back that keeps the stored due block. With either fault both tasks of
``corr_apply`` end unproved, because the induction fails and no run from the
reset to the fault fits in 24 cycles. Bounded runs of the same harness from the
reset (``abc bmc3``) found the counterexamples below. For the runs marked
"response only", every assertion but the count of applications and the two
bounded response properties was removed from a copy of the harness.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Fault
     - Run
     - First failure
   * - decision on ``SEQ`` only
     - ``once`` and ``due``
     - cycle 59, the decision check: a second entry of the block's parity
       with the same ``SEQ`` and another due block is refused
   * - decision on ``SEQ`` only
     - ``due``, response only
     - cycle 71, ``due_applied_after_write`` (cycle 39 with one channel)
   * - stored due block kept
     - ``once`` and ``due``
     - cycle 27, the write-back check of the due block
   * - stored due block kept
     - ``once``, response only
     - cycle 63, the count: the value is applied a second time

The first fault is row M049 of the mutant table, which
``corr_model_correction_seq_parity`` kills. The second fault fails
``corr_random_1`` and ``top_corr_consecutive_l1`` at ``corr_written_back``.

Mutants M013, M016 and M032 are proved equivalent with eqy by the proofs in
``dv/formal/mutants``, which build the mutated copy from the table row.

Four faults were planted in copies of ``cpg_reset_sync.v``, and each fails
``reset_sync.s2o2`` and ``reset_sync.s3o3``: copies cleared only at an edge,
cleared to 1, loaded with a constant 1, and loaded from the last stage instead
of the one before it. With the copy check taken out of a copy of the harness,
copies cleared to 1 still fail ``outputs_low_in_reset``. A cover run of the
harness (``smtbmc``, depth 30, both tasks) reached an edge with the input low
on it and the edge before, an edge with every output high, and a fall of the
input while ``clk`` stayed low after a falling edge at which the input and
every output were high, with every output low at once. The last one is
unreachable with the copies cleared only at an edge.

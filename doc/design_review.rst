Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan added the
cases marked R2, and a review of the built design the cases marked R3. Each
fault below was fixed, and the table names the test or run that covers it. A
row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A full 1,023-chip search drains 1,024 lanes through one squarer into a
       one-port store every millisecond, so a bin takes 24,500 to 30,700
       array cycles against the wipe's 20,460 and the search misses 520,000
       cycles.
     - High
     - Eight lanes per cycle through eight squarers into a store of eight
       entries per word, about 256 cycles per drain.
     - ``acq_search`` measures the full search at 449,122 cycles from
       command to result (acquisition unit on its own).
   * - DR-02
     - 20-bit noncoherent entries wrap for a 50 dB-Hz satellite after four
       sums, so the wrong bin wins.
     - High
     - 32-bit noncoherent entries.
     - ``acq_strong`` (a 50 dB-Hz satellite beside a 38 dB-Hz one, peak phase
       and bin checked against the reference).
   * - DR-03
     - A loop update written early in a block is overwritten by the burst
       write-back that carried the old words.
     - High
     - Context split by writer, merged at prefetch.
     - ``top_ordering`` (dumps early, mid and late in a block, records against
       the model); the scheduler checker's one-writer assertion.
   * - DR-04
     - A request acting at "the next block boundary" lands on a block that
       depends on engine load and APB timing, and a commit can stay pending.
     - High
     - Every request is stamped with B_eff and the block is held until armed.
     - Start stamps: ``top_one_channel`` and ``top_ordering`` check the stamp
       against the model, ``chan_sched_basic``. Commit stamps:
       ``top_rcfg_dump_cycle`` (commits accepted across the first 184
       cycles of a block that holds a dump), and the isolation pairs
       ``top_iso_small``, ``top_iso_modes`` and ``top_iso_full`` (``make
       isolation``), which compare the unchanged channels with a run
       without the commits.
   * - DR-05
     - With a zero PPS offset the epoch tick is fixed only when the writer
       reaches it, too late for the sample-domain comparator.
     - High
     - Epoch ticks are fixed one period ahead, negative offsets are limited to
       that lead, and a late target raises a status bit.
     - ``time_pps_out`` (offsets 0, negative and positive, pulse tick checked
       exactly), ``time_late``, ``time_grid_step``.
   * - DR-06
     - A dump and a latch on one tick: the latch reads status before or after
       the dump's update depending on the queue.
     - High
     - Per-channel scoreboard in the loop processor.
     - ``top_ordering`` (latch on a dump sample and on the next, light load),
       ``loop_proc_basic`` (two events of one channel back to back), and
       ``top_ordering_full`` at 96 channels (``make ordering-full``, outside
       CI).
   * - DR-07
     - Four events per 64 cycles, not two, load the loop processor to 100%.
     - Medium
     - A latch takes one issue cycle and a dump at most twelve, and the event
       FIFO is sized so it cannot fill.
     - ``loop_proc_basic`` and ``loop_model_exact`` (four events per 64
       cycles), with the checker's FIFO bound asserted in every test.
   * - DR-08
     - A commit landing inside an integration sums two spacings in one
       integration and kicks the loops.
     - High
     - A commit lands on a period that starts an integration under both
       lengths; the FLL history is cleared at the flip.
     - ``top_iso_modes`` (integration 1 to 20 ms on the bit boundaries,
       spacing, bandwidth, order, signal mode and engine, alone and in one
       commit, against the model with no slip), ``loop_bank_flip``,
       ``chan_sched_commit`` (target periods for pairs of lengths) and the
       model's worked example of the target period.
   * - DR-09
     - A channel started long after reset with next-epoch index 0 joins every
       later epoch that it can never latch, so all slots fill and the
       observable stream stops.
     - High
     - A start sets the next-epoch index from its first sample, and
       membership needs the first sample at or before the epoch tick.
     - ``top_ordering`` (channel started after epoch 3 while others log),
       ``meas_late_start``.
   * - DR-10
     - An AXI error in mid-epoch leaves a header for 96 channels followed by
       31 records.
     - High
     - The write pointer advances per unit; on an error the failing unit and
       later units in flight are dropped whole and the reservation rewinds.
     - ``dma_error``, ``top_axi_stress``, proof ``dma_no_loss`` (bounded).
   * - DR-11
     - One shared code generator cannot feed two 10.23 Mchip/s engines and
       the seeks.
     - High
     - One window generator per engine at eight chips per cycle, and a third
       for seeks and fills.
     - ``code_gen_window`` (both window ports and register traffic at once),
       ``top_throughput_fast`` (96 channels at 10.23 Mchip/s, ``make
       throughput-fast``, outside CI).
   * - DR-12
     - 5 ms of AXI stall at 96 channels and 1 kHz needs eight epoch slots,
       not four.
     - Low
     - Eight epoch slots.
     - ``top_axi_stress`` (5 ms stall at 96 channels, no drop),
       ``meas_stall_5ms``, ``meas_stall_long``, ``dma_stall_5ms``,
       ``dma_stall_long``.
   * - R2-1
     - Receiver time wraps after 79.6 days, and a tag check that treats the
       wrap as going backwards halts every channel.
     - High
     - Tick arithmetic is modulo 2^48 and ordered by the sign of the
       difference; the ring slot is its own counter.
     - ``top_tick_wrap`` (tracking and epochs through the wrap, records
       against the model), ``sample_in_wrap``.
   * - R2-2
     - After a code change the window base can still lie in the old period
       when the old bank has already been copied over.
     - High
     - Chips before the target period come from the old bank, and the commit
       stays pending until the window base has passed the target period.
     - ``code_gen_switch`` (switched windows with W from 1 to 159 against
       a reference), ``engine_switch_sweep`` (a code change at every target
       offset from sample 432 to 511 of a block, a quarter raising and a
       quarter lowering the chip rate, against the model),
       ``top_rcfg_edge_switch`` (target periods starting at samples 462, 502
       and 511 of a block, completing one burst after the switch dump) and
       ``top_rcfg_edge_rate`` (chip-rate changes at samples 497, 458 and
       472).
   * - R2-3
     - A commit that changes the chip rate runs the new code at the old rate
       until the block ends, about 93 chips late.
     - High
     - The burst carries a second code word that applies from the first
       sample of the target period.
     - ``engine_switch`` and ``engine_model_switch`` (rate changes both
       ways against the model), ``loop_rate_change``, ``top_iso_modes``
       (1,023 chips at 1.023 Mchip/s to 10,230 chips at 10.23 Mchip/s and
       back).
   * - R2-4
     - A channel that halts with a commit pending or guarded keeps its shadow
       locked and its guard slot occupied.
     - Medium
     - Every halt cancels the pending commit or guard, frees the slot and
       reports the commit as aborted.
     - ``chan_sched_commit_halt``, ``top_rcfg_guard_slots`` (eight guard
       windows open, each ended by a stop, then a guarded commit still
       accepted), ``top_rcfg_halt_reset``, ``top_rcfg_halt_lost_words`` and
       ``top_rcfg_halt_overrun`` (a pending commit and an open guard window
       ended by a sample reset, by time lost and by an overrun, then new
       commits accepted and landing as the model predicts), and at the
       scheduler bench ``chan_sched_band_lost_commit`` and
       ``chan_sched_band_lost_guard`` (band lost alone, which the ports cannot
       make, ending a held, an armed and a guarded commit, then new commits
       accepted and landing as the bench's reference predicts).
   * - R2-5
     - Snapshots during a 5 ms AXI stall fill the staging FIFO, the
       one-at-a-time sequencer waits and a held channel overruns.
     - High
     - The DMA accepts a snapshot only with staging space for the whole
       record, and otherwise drops and counts it.
     - The DMA's admission rule is in ``dma_random``. ``top_snap_stall``
       (``make snap-stall``, outside CI): nine snapshot requests in a 5 ms
       AXI stall at 96 channels and 1 kHz, two records dropped and counted,
       no overrun, every epoch whole.
   * - R2-6
     - At 1 Hz epochs with a positive PPS offset, each new schedule replaces
       the pulse still waiting, so no pulse appears.
     - High
     - The next target waits in a second register until the armed pulse has
       fired or been cancelled.
     - ``time_1hz`` (1 Hz epochs with a +10 ms offset).
   * - R3-1
     - One satellite at 45 dB-Hz held at 0 or 2 Hz of Doppler, 10 Hz PLL,
       1 ms. Every sample of an integration falls in one bin of the
       eight-phase wipe table, the loop locks the bin's replica instead of
       the NCO, and the latched carrier phase is off by about 0.024 cycles
       (RMS 0.0242 and 0.0267 cycles, 6.7 and 7.4 times the thermal jitter).
       The table's (2, 1) entries also sit 4 degrees from the bin centre.
     - High
     - The wipe index takes a dither of one bin from the sample tick, on odd
       multiples of 2^22 so that its mean is zero, and the table holds 13
       times the cosine and sine of each bin centre. Products grow to 17,
       the adder trees widen, the accumulators stay 24 bits, and the C/N0
       prompt shift of a 1 ms integration goes up by three bits.
     - ``make accuracy`` runs one-bit samples at 0, 2, 20, 60 and 120 Hz and
       1 kHz through the engine arithmetic and the loop model and compares
       each latched phase with the generator's: 0.95 to 1.14 times the
       jitter for seed 1. The same script with seeds 2 and 3 gives 0.84 to
       1.20 times, so every case is within the limit. A static error of up to
       0.0025 cycles, by calculation, is left at 0 Hz.
       ``engine_model``, ``corr_engine_smoke`` and the top-level tests check
       the RTL bit for bit.
   * - R3-2
     - A read of a flop array whose depth is not a power of two (96 contexts,
       20 histogram bins) with an index past its end gives X in simulation
       and an arbitrary value in the netlist. Elaboration only warned.
     - Medium
     - The two-port RAM wrapper reads zero past its last word, the scheduler
       and the loop processor bound their own indexes, and ``make elab``
       fails on the warning.
     - ``make elab``. ``top_regs_windows`` and ``top_regs_windows_reduced``
       read and write every word of the windows above the last channel and
       check PSLVERR, a PRDATA of zero without X, and every built channel's
       reset values afterwards.
   * - R3-3
     - Synthesis joins the equal registers of the acquisition array's
       broadcast tree into one register with a fan-out of 128. In a
       synthesis of the unit alone that net is the latest path and leaves no
       time to spare by the layout estimate.
     - Medium
     - Every branch and leaf register of the tree carries a keep attribute,
       so each keeps its own copy.
     - ``make synth-unit UNIT=acq``: 11 ps to spare with no broadcast net
       above 16 loads, against 0 ps before. ``acq_*`` tests and
       ``top_acq_smoke``.
   * - R3-4
     - The 96-channel throughput run compared the records of only 4 channels
       with the model, so a record fault under full load on any other channel
       went unseen, and no run loaded every channel at 10.23 Mchip/s.
     - Medium
     - The run compares every record of every channel, and a variant runs all
       96 channels at 10.23 Mchip/s on data and pilot.
     - ``make throughput``, ``make throughput-fast`` and ``make
       ordering-full``, outside CI.
   * - R3-5
     - The full-size synthesis's ideal-clock report showed -447 ps, most of
       it in loop processor stages that held a 16x16 multiply with its
       selects and saturation, and the design met 450 MHz only by the
       layout estimate.
     - High
     - Every multiply by a signal in the loop processor is two byte
       products and their sum in the next stage, the CORDIC adds both
       directions and selects, and the filters' wide adds are split. The
       retire latency grew from 44 to 53 cycles. A third attempt registered
       the CORDIC direction in copies, split the coordinate adds, and gave
       every filter and status stage a record of only the fields it passes
       on, and the latency is now 56 cycles. The loop processor's worst path
       in the full run is -131.2 ps (one multiply in the status), listed in
       the README's known issues.
     - ``make synth`` (runs before and after in ``syn/README.rst``),
       ``make synth-unit UNIT=loop_proc``, ``loop_model_exact``, ``make
       accuracy`` and the top-level tests with the new latency.
   * - R3-6
     - A guard snapshot that the sequencer reports as failed (a seek error,
       or time lost) still lets its commit arm, so a later rollback would
       restore an image that was never written.
     - High
     - A failed guard snapshot aborts its commit with cause 5 before it
       arms. The guard slot is freed, the banks are unlocked and the old
       bank stays active.
     - ``chan_sched_guard_snap_fail``, and the planted fault m59 on the
       abort line.
   * - R3-7
     - The full build missed 450 MHz by 490 ps by the layout estimate, with
       4,089 failing endpoints in every unit: wide compares in the
       sequencer, per-channel read muxes of the register windows, the
       engines' switch lanes, the loop processor's issue choice and CORDIC,
       and the scheduler's pick.
     - High
     - Every unit was re-pipelined: register reads over several stages
       behind the wait states of APB, lookups through index muxes, picks a
       cycle ahead, byte products, split adds and registered selects. No
       port-visible timing changed except the register answer times given
       in the specification.
     - ``make synth``: the layout estimate met with 29 ps to spare, and the
       paths still worse than -100 ps in the ideal-clock report listed with
       their reasons in ``syn/README.rst``. ``make pnr``: the released
       reduced netlist, assembled from units synthesized alone, routed with
       +165.2 ps of setup slack at WC and +8.0 ps of hold slack at BC. Every
       unit's own tests and the top-level tests against the model.

Two-bit samples and gain control
--------------------------------

The plan's section on two-bit samples and gain control (release 1.1) was
reviewed in the same way before design work, which gave DR-13 to DR-17, and
writing its specification found the cases marked R4. A review of the
specification by a reader who had no part in it found the cases marked R5. Every test named
below has run and passes in `make test` unless its row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - With the gain loop closed through the front end, a commit on one
       channel shifts the prefetch schedule, the ring writer takes a word up
       to 16 cycles later, the gain word reaches the port one sample later,
       a sample near the threshold is quantized at the old gain and every
       channel of the band dumps different sums. Isolation fails from timing
       alone.
     - High
     - Each gain word carries its apply tick, one word after the end of the
       word at which it was decided, and the sample domain changes the port
       exactly at that tick. A late word applies at once and sets a status
       bit.
     - ``top_iso_two_bit`` (both bands two-bit, loops automatic, a
       bandwidth commit on one of five channels, every record of the other
       four identical to the run without it), ``top_agc_load`` (2 channels
       against 16, gain words and ticks identical and equal to the model's),
       ``top_iso_full_two_bit`` in ``make isolation`` (96 channels, 9
       changing, input steps of 6 dB among the commits, 845 records of the
       other 87 identical and 46 gain word changes the same in both runs),
       ``top_iso_two_bit_engine`` (commits that move engine, spacing, order
       and integration, 40 records of five other channels identical), and
       the gain checker's assertion that the port changes only at a
       stamped tick or on the edge after a late arrival.
   * - DR-14
     - A gain configuration written mid-window restarts the window at word w
       or w + 1 depending on a few core cycles, and every later window and
       gain word differs from the model.
     - Medium
     - Writes of the gain registers are stamped with B_eff, take effect at
       the first word of that block, restart the windows there and report
       the block.
     - ``top_agc_cfg_offsets`` (six stamped gain writes at different cycle
       offsets, two in a window's last word, stamps, port changes and logged
       status reads against the model), and in the gain loop's own bench
       ``gain_auto`` and ``gain_random`` (writes at offsets 0 to 3 of a
       block's last word and mid-block).
   * - DR-15
     - A width switch while channels track changes the prompt amplitude by
       2.2 and the noise power by 3.5, and a C/N0 window with 20 to 50% of
       its dumps in the new width reports 27 to 33 dB-Hz for a 45 dB-Hz
       signal.
     - Medium
     - Bursts carry their block's width, and each channel's C/N0 window
       restarts at its first dump in the new width with the last estimate
       held (made exact by R4-2 and R4-3). Phase lock and slips use the
       phase-lock indicator only.
     - ``top_width_switch`` (both bands one-bit to two-bit at block 720 and
       back at block 1,520, four channels including a 10 ms one, C/N0, lock
       and slip records against the model) and ``loop_cn0_restart`` in the
       loop processor's bench, ``top_width_switch_45`` (the same switches
       each way with three 1 ms channels at 45 dB-Hz holding phase lock
       with no slip) and ``top_width_meet`` (switches stamped for the block
       of a commit, a start, a snapshot and a restore).
   * - DR-16
     - A core reset of four cycles while the sample side still holds the
       acknowledge of the last gain word. The core raises a request, sees the
       stale acknowledge, takes the transfer as done, and the port keeps the
       old word while the status shows the reset word.
     - Medium
     - The gain-word handshake uses the wrapper's reset exchange, and the
       core resends its current word, stamped, after a reset of either side
       or any time lost.
     - ``top_agc_reset_core`` (core resets of 4 and 3,000 cycles) and
       ``top_agc_reset_smp`` (sample resets of 4 and 200 cycles), in
       mid-traffic with the loops automatic, the port's word over time
       against the Resets tables and an APB access in the first cycle after
       each reset; ``gain_resets`` and ``gain_late`` in the gain loop's
       bench; ``top_agc_reset_crossing_core`` and
       ``top_agc_reset_crossing_smp`` (resets a few ticks after a window end
       whose word differs from the port's); checker assertions on the
       gain-word handshake.
   * - DR-17
     - Without a front end gain law the settling target cannot be derived,
       and at 1 dB a step neighbouring words differ by 5.6 points of
       magnitude fraction, so the 2-point band is met only by chance.
     - Medium
     - The bench front end's law is part of the target (0.25 dB a step, 128
       nominal, 64 dB), and the specification derives the defaults from it:
       N = 6 and S = 5, a time constant of 0.9 ms and 2.5 ms to settle by
       calculation.
     - ``make agc`` (``top_agc_step``, +6 dB and -6 dB steps at the default
       settings on both bands, settled in 2.40 ms in all four cases, final
       fraction 33.12% to 33.42%, and ``top_agc_step_45``, the same steps
       with three 45 dB-Hz channels holding phase lock with no slip).
   * - R4-1
     - A 10,230-chip code at 1.023 Mchip/s (a 10 ms period, 409,200
       samples) on a two-bit band. With the dithered wipe table of R3-1 a
       product reaches 3 x (12 + 5) = 51, not the 12 the plan assumed, so a
       period can sum to 20,869,200 against a 24-bit range of 8,388,607. The
       sum wraps and the dump changes sign.
     - Medium, wrong sums for inputs about eight times stronger than a
       55 dB-Hz signal on codes longer than 4,112 chips at 1.023 Mchip/s
     - The accumulators stay 24 bits, as the requirements set, and saturate
       once per group of eight samples. No period of 164,482 samples or
       fewer can reach the limit, and one-bit sums never do. These are the
       figures of the eight-phase table; DR-21 gives those of the 32-phase
       table, on which one-bit sums can saturate too.
     - ``engine_two_bit_sat`` in the engine's bench (a two-bit input matched
       to the replica over a 10 ms period, prompt sums at both limits against
       the model's saturating rule).
   * - R4-2
     - One-bit to two-bit and back within one 10 ms code period. A single
       generation bit is back at its old value at the channel's next dump, so
       the C/N0 window is not restarted and mixes both widths.
     - Medium
     - A WIDTH write answers PSLVERR until 799 blocks have completed since
       the last switch, so switches are at least 800 blocks apart, longer
       than any code period, and every channel dumps in every width.
     - ``sample_in_width`` (writes refused until the 799th block) and
       ``top_width_switch``.
   * - R4-3
     - A 20 ms integration of 1 ms periods with the switch in period 5. The
       window restarts at the dump of period 5, but the integration of
       periods 0 to 19 completes at period 19 and enters the new window with
       five one-bit periods in it.
     - Medium
     - The window restarts with the first integration that begins at or
       after the first dump in the new width; the integration in progress
       is skipped.
     - ``loop_cn0_restart`` (switches at each period of a 20 ms
       integration, moments read through the image against the model).
   * - R4-4
     - A 55 dB-Hz channel at 1 ms with the C/N0 shift c = 4 chosen for one
       bit. After a switch to two-bit its prompt reaches 2^16.8, the shifted
       power exceeds 2^24 and saturates, and the estimate reads low.
     - Medium
     - A two-bit dump uses c + 1, so one rule for c serves both widths.
     - ``loop_cn0_width`` in ``make accuracy`` (one signal in both widths,
       each against the float model). With the eight-phase table it failed
       at 55 dB-Hz with 20 Hz of Doppler by 0.89 and 1.18 dB. With the
       32-phase table of DR-22 every case passes, the largest difference
       being +0.41 dB.
   * - R5-1
     - A switch takes effect at block s, and a WIDTH write is taken in the
       cycle that completes block s + 798. If that completion counts toward
       the 799 blocks, the write is accepted with B_eff = s + 799 (the stamp
       does not count it), so the new width lasts 799 blocks, 409,088
       samples. A 10,230-chip channel at 1.023 Mchip/s that dumps 50 ticks
       before block s dumps next in block s + 799, never in the middle
       width, and its C/N0 window mixes widths as in R4-2. The RTL and the
       model can also disagree on the cycle.
     - Medium
     - The specification text is fixed: the 799 blocks are counted as for
       the stamp, so a completion in the cycle of the write does not count,
       and the rule does not apply before the first switch after a core
       reset (WIDTH_STATUS bit 2 resets to 0).
     - ``sample_in_width`` (a write in the cycle that completes the 799th
       block is refused, one in the next cycle is accepted with
       B_eff = s + 800, a write soon after reset is accepted) and
       ``top_width_switch`` with a 10 ms channel and switches 800 blocks
       apart.
   * - R5-2
     - A channel on a band switched from two-bit back to one-bit is
       snapshotted between its first one-bit dump and its next boundary
       dump. Word 29 of the image holds ``cn0_wait`` = 1 (and after a
       restore from a two-bit image, ``wid`` = 1 until the first dump),
       while the specification said both are 0 on a one-bit band, so a
       snapshot record check expects zero.
     - Low
     - The specification text is fixed to say which one-bit channels keep
       word 29 at zero and when it is not.
     - ``loop_cn0_restart`` reads the image after a switch back to one-bit
       before the boundary dump and after a restore of a two-bit image.
   * - R5-3
     - ``clk`` is held for five word times with N = 0 in automatic mode.
       When it runs again the ring writer writes the five queued word pairs
       a few cycles apart and five gain words are decided within a few tens
       of core cycles, while one transfer takes about six sample cycles (66
       core cycles). The specification said the handshake is always free
       when a word is decided and gave no rule for the words behind, so the
       port, GAIN_TICK and the late bit could not be predicted.
     - Low
     - The specification text is fixed: a word decided while the previous
       one crosses waits in one send register, and a later word replaces
       it. Such words are late in any case.
     - ``top_agc_late`` (core clock held for 220 sample cycles across a
       word's tick, the late bit, GAIN_TICK and the port), ``gain_late`` and
       ``gain_burst`` in the gain loop's bench (words queued four cycles
       apart, replaced in the send register).
   * - R5-4
     - The settling derivation gave final words 104 and 151. Iterating the
       update on the law's expected fraction, and a run with Gaussian noise,
       both settle the -6 dB step at 152 (the word is 151 only near 2.5 ms),
       as 6 dB is exactly 24 words. A test that checks the final word fails.
     - Low
     - The specification text is fixed to give the settled words 104 and
       152.
     - ``top_agc_step`` checks every port word against the model.
   * - R5-5
     - The sample input section says every other offset in 0x200-0x2ff
       answers PSLVERR "except the width and gain pages at 0x240-0x2b3",
       which reads as if 0x274-0x27f were mapped, while the two-bit section
       has them answer PSLVERR.
     - Low
     - The sample input section names the ranges 0x240-0x273 and
       0x280-0x2b3.
     - ``top_regs_smoke`` sweeps 0x21c-0x2ff and expects PSLVERR at
       0x21c-0x23f, 0x274-0x27f and 0x2b4-0x2ff.
   * - R5-6
     - An engine bench written from the engine section's event field table
       and a scheduler bench written from the descriptor table have no
       ``two_bit`` field, and the samples are 256-bit words only in the
       two-bit section, so both benches check release 1.1 against a
       release 1.0 format.
     - Low
     - The descriptor table and the event field table each carry a release
       1.1 note for ``two_bit``, and the descriptor's note points to the
       two-bit section for the 256-bit words.
     - ``engine_two_bit``, ``engine_two_bit_edge``,
       ``engine_two_bit_switch`` and ``engine_two_bit_sat`` compare the dump
       event's ``two_bit`` with the model. The scheduler bench compares the
       descriptor's ``two_bit`` with its own ring model's block width, not
       with the transaction model.

Carrier wipe resolution
-----------------------

The change of the engines' wipe from eight to 32 carrier phases was
reviewed in the same way before design work, which gave DR-21 and DR-22.
A reading of the release 1.2 tree before its closure found the cases marked
R6.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - The plan still said the accumulators cannot overflow because a
       product is at most 12, while the eight-phase table already gave 17 a
       sample (51 on two-bit samples), and a finer table at a useful scale
       gives several times that. A noise-free vector on a 10 ms period
       saturates, and the loop processor's widths and C/N0 shifts had been
       checked at the old scale only.
     - Medium, a stated bound is void
     - The accumulators saturate in both widths. The specification states
       the table (parts of at most 68 and 204, group sums of at most
       1,632), which periods can saturate, the prompt of a real 10 ms
       period at 55 dB-Hz from the float model (about 1.95 and 4.40
       million against 8,388,607), the recheck of every loop processor
       width, and c = 6 + ceil(log2 T) for the C/N0 shift. The recheck
       found one width that the new scale outgrows: the 24-bit prompt of
       the records saturates on a two-bit band above about 54.6 dB-Hz with
       20 ms integrations. The loop works on the 32-bit sums and is not
       affected.
     - ``engine_two_bit_sat`` and ``engine_one_bit_sat`` (inputs matched
       to the replica, prompt sums at both limits against the model),
       ``engine_long_period`` (55 dB-Hz over a whole 10 ms period in each
       width against the model, prompts within five noise deviations of
       the float model's mean), ``loop_model_exact`` (dumps at the new
       scale with c = 6 at 1 ms and c = 11 at 20 ms, the saturated record
       prompt), and the model tests of the table.
   * - DR-22
     - C/N0 with 16 phases. The gain ripple is about 0.57% rms, the
       estimator adds r^2 x 2 C/N0 T to the noise, and at 55 dB-Hz with
       20 ms integrations and a Doppler of 1 to 3 Hz it reads about 1.5 dB
       low.
     - High, the C/N0 target fails at an allowed integration time
     - 32 phases with a one-bin dither, whose gain ripple is 0.19% rms
       over the carrier phase (against 2.4% for the eight-phase table).
     - ``loop_cn0_width`` (45 and 55 dB-Hz at 1 ms with 20 Hz of Doppler,
       55 dB-Hz at 1 kHz) and ``loop_cn0_width_20ms`` (55 dB-Hz at 20 ms
       with 2 Hz), each width against the float model's figure, in ``make
       accuracy``; the model test of the wipe's ripple. With the variance
       form of the estimator every case passes, 55 dB-Hz at 20 ms by -0.21
       dB one-bit and -0.28 dB two-bit, with thin margins (known issues).
   * - R6-1
     - A channel on 1 ms integrations with a C/N0 window of 16 commits to
       20 ms. The open window then mixes prompt powers of both lengths,
       whose means differ by a factor of 400, and the estimate reads 15 to
       20 dB low, so signal present clears for up to a window
       (``top_handover_narrow``, L1 epochs 234 to 377). A shorter
       integration, and bit sync found under the bit sync source, do the
       same.
     - Medium, wrong observables after the block's main operation
     - Each channel keeps ``ilen``, the length code of its last dump, and a
       dump with another code empties the window. The bank and bit sync
       change N only at a boundary of both lengths, so the first
       integration under the new length starts the new window at once,
       and ``cn0`` and signal present hold until it closes.
     - ``loop_cn0_length`` (1 to 20, 20 to 1 and 4 to 5 ms at 45 dB-Hz,
       every output against the model, signal present never clears),
       ``top_rcfg_cn0_length`` (reduced, a commit from 1 to 2 ms on a
       tracking channel, every record against the model, the last estimate
       held until the new window closes), the signal-present condition of
       the ``top_handover_narrow`` scenarios (checked in the model, the
       simulations not run on this RTL), the model tests of the rule and
       planted fault m97.
   * - R6-2
     - A two-bit channel at 56 dB-Hz with 20 ms integrations. The coherent
       prompt is about 2^23.3, and the 24-bit prompt fields of the records
       saturate, so software reads neither data bits nor signal level from
       them. A reference station sees L5 and E5a above 55 dB-Hz.
     - Medium, wrong observables on strong signals
     - Records keep their layout and carry the prompt in a block scale:
       the smallest shift from 0 to 3 that holds both fields, in beat 0
       bits 31:30, which were zero. The dumps and the loops are unchanged.
       The specification states the strongest signal supported, 60.6
       dB-Hz, set by the 24-bit dump of a 10 ms code period on a two-bit
       band, and the shift c for signals up to 60 dB-Hz.
     - ``loop_prompt_range`` (60 dB-Hz through the engine arithmetic and
       the loop processor, two-bit at 20 ms on a 1 ms and a 10 ms code,
       one-bit at 20 ms, two-bit at 1 ms, and 69 dB-Hz at scale 3, every
       latch record against the model), ``engine_one_bit_sat`` and
       ``engine_two_bit_sat``, the checker's assertions on the stored
       scale, and the model tests of the rule and of the range table.
   * - R6-3
     - A data channel at 32 dB-Hz on 20 ms integrations, the weakest signal
       the specification then stated for 20 ms. At the reset lock levels
       the indicator reaches the lock-on level in only 82% of integrations
       and loses lock on noise about once in 32 hours, and the table gave
       no pilot figure. The 10 ms row was weak in the same way.
     - Medium, a stated limit is not met
     - Each row, data and pilot, is now the weakest signal in steps of
       0.25 dB at which the indicator is at or below the lock-on level in
       99% of integrations in both the Markov chain and the float model,
       with a false-loss rate of at most 1.4e-9 per integration, the worst
       of the 1 to 5 ms rows. The rows are 45.25 dB-Hz at 1 ms down to
       34.5 (data) and 34.75 dB-Hz (pilot) at 20 ms, every figure given for
       both components.
     - The model test of each of the twelve rows in ``test_lock_levels``,
       and ``loop_guard_20ms`` (a guarded commit of a data and a pilot
       channel at the weakest 20 ms signals passing its guard at the reset
       levels, every output against the model).


Third band
----------

The plan's section on the third band (release 1.3) was reviewed in the same
way before design work, which gave DR-18 to DR-20. None of the top-level
tests named below has been built yet, and the RTL of release 1.3 does not
exist yet either, so these rows name the tests to be built. The model tests
named (in ``dv/model/tests/test_third_band.py``) have run and pass.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-18
     - An aided E5b pilot search and a handover. The result gives the
       primary code phase only, and the handover image set the secondary
       index to 0. The E5b pilot has a 100-bit secondary code, so the wiped
       prompt changes sign on about half of its periods, the pure PLL and
       the FLL see half-cycle steps, and the channel locks only by chance.
       The band 1 pilot has the same fault.
     - High, the acquisition target fails in the commonest sequence
     - The handover image takes the secondary index at T_snap from HO_SEC,
       which software derives from receiver time, and the start propagates
       it with the period count as every restore does.
     - To be built, not yet built: ``top_handover_e5b_pilot`` (an L1 and
       E5b capture, an aided E5b pilot search and a handover with a nonzero
       secondary index reaching phase lock, records equal to the model) and
       ``top_handover_l5_pilot`` (the same onto a band 1 pilot). In the
       model, ``test_handover_onto_the_e5b_pilot`` starts the E5b pilot from
       a handover with HO_SEC 37 and with 0: the first keeps every prompt
       within a quarter turn of the one before, the second does not.
   * - DR-19
     - A word lost on band 2 with 96 channels tracking and three epochs
       open. The plan said band 2 alone halts, but the ring writer keeps
       the bands in step and takes a loss on any band as time lost, which
       halts every channel, drops the open epochs and disarms the PPS
       output, so the plan's target could not pass.
     - Medium, the plan contradicted itself
     - One time base: a word lost on any band is time lost for every band,
       with the band reported in ``band_lost``, ERROR_STATUS bit 8 and
       WORD_LOST_E5B. The band-independence target is replaced by one that
       checks this on band 2.
     - To be built, not yet built: ``top_band2_lost`` (a word dropped on
       band 2 in mid-traffic, time lost as on bands 0 and 1, band 2
       reported, every record up to the loss equal to the model). In the
       model, ``test_word_lost_on_band_2`` and
       ``test_band_lost_halts_every_channel``.
   * - DR-20
     - Isolation with a width switch and a gain step on band 2. Both change
       the sums of every band 2 channel from B_eff on, so a check that
       every other channel is bit-identical fails by construction.
     - Medium, the target could not be tested
     - For width and gain changes on band 2 the bit-identical check covers
       the channels of bands 0 and 1, and band 2's channels must equal the
       model with no slip.
     - To be built, not yet built: ``top_iso_three_band`` (commits on
       channels of every band, then a band 2 width switch and gain step,
       records of bands 0 and 1 identical to the run without them, band 2
       against the model). In the model,
       ``test_band_2_width_switch_leaves_the_other_bands`` and
       ``test_commit_on_band_2``.

Verification
============

The bit-exact transaction model in ``dv/model`` and the tests that use it
(engine, code generator, loop processor and top level) were written from the
interface specification by engineers who did not read the RTL bodies. The
other unit tests were written by each unit's designer, and so were the loop
processor's commit and snapshot tests (``loop_rate_change``, ``loop_guard``,
``loop_integ_query``, ``loop_image``), whose image layout, full init and
query rules sit in their prepare script on top of the loop model.
Expected values come from the model, from the NumPy floating-point loop
model, or from an independent reference written in a unit's testbench. Every
test prints ``TEST PASSED`` or ``TEST FAILED`` and fails the simulator's exit
code on any mismatch or assertion. ``make test`` runs the model's own pytest
suite and every test of the CI list (``dv/tests/ci_tests.txt``) on its fixed
seeds, with the bound checkers of every unit active. The longest top-level
runs are in the release regression list instead (CPU time of CI, below).
Tests listed in ``dv/tests/known_failures.txt`` still run and are reported,
but do not fail the target.

Simulation tests
----------------

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
     - What they show
   * - Top level
     - ``top_one_channel``, ``top_multi``, ``top_ordering``,
       ``top_tick_wrap``, ``top_axi_stress``, ``top_resets``,
       ``top_reset_axi``, ``top_regs_smoke``, ``top_regs_windows``, ``top_regs_windows_reduced``,
       ``regs_header_top``
     - Samples from the NumPy generator through the whole block to AXI
       records, compared with the model; dumps early, mid and late in a
       block; a latch on a dump sample; a start long after reset; receiver
       time wrapping at 2^48; a 5 ms AXI stall and an error response in
       mid-epoch; each reset alone in mid-traffic with an access in the first
       cycle after it; core resets placed on the AXI events of a burst;
       every register address of the built units; every
       word of the channel windows above the last built channel
   * - Reconfiguration
     - ``top_iso_small``, ``top_iso_modes``, ``top_rcfg_commit_reduced``,
       ``top_rcfg_cn0_length``, ``top_rcfg_dump_cycle``, ``top_rcfg_edge_switch``, ``top_rcfg_edge_rate``,
       ``top_rcfg_guard_pass``, ``top_rcfg_guard_rollback``,
       ``top_rcfg_guard_slots``, ``top_rcfg_halt_reset``,
       ``top_rcfg_halt_lost_words``, ``top_rcfg_halt_overrun``
     - Commits of every change kind against the model with the change at
       the predicted dump, and the other channels bit-identical to a run
       without the commits; commits around the dump cycle; target periods
       in the last 80 samples of a block, with and without a chip-rate
       change; guarded commits that pass, roll back, are aborted by halts
       or are refused for want of a slot; pending commits and open guard
       windows ended by a sample reset, by lost sample words and by an
       overrun, and commits taken after the channels are started again
   * - Long runs
     - ``top_throughput``, ``top_throughput_two_bit`` (``make
       throughput``), ``top_throughput_fast`` (``make throughput-fast``),
       ``top_ordering_full`` (``make ordering-full``), ``top_iso_full``,
       ``top_iso_full_two_bit`` (``make isolation``)
     - 96 channels over 20 ms with engine busy and lag, every record of every
       channel against the model, mixed bands and rates or every channel at
       10.23 Mchip/s; latch on a dump sample under full load; isolation
       under change at 96 channels with a migration there and back. The
       ``_two_bit`` runs repeat the mixed-band throughput case and the
       isolation pair with both bands in two-bit mode, both gain loops
       automatic and input level steps of 6 dB, with the gain port words
       and ticks against the model
   * - Snapshots and handover
     - ``top_snap_restore``, ``top_snap_migrate``, ``top_snap_stall``
       (``make snap-stall``), ``top_handover``, ``top_acq_speed``
       (``make acq-speed``)
     - Snapshot records of tracking channels; restores into the same and
       into another channel 10 ms later; a restore refused while an engine
       change is pending and taken on the new engine after it, with a
       restore of a channel on that engine during the change; nine
       snapshot requests in a 5 ms AXI stall at 96 channels; capture,
       searches, handovers and tracking to phase lock on both bands; the
       search time of the acquisition target
   * - Engine and code generator
     - ``engine_model``, ``engine_period_edge``, ``engine_reset``,
       ``code_gen_model``, ``corr_engine_smoke``, ``code_gen_window``,
       ``code_gen_seek``, ``code_gen_regs``, ``code_gen_reduced``,
       ``engine_model_switch``, ``engine_switch_sweep``, ``engine_switch``,
       ``code_gen_switch``, ``code_gen_wrap_flip``
     - Every event and write-back against the model for every signal mode,
       spacing limit, both Doppler signs, period ends and secondary flips
       inside a group of eight; windows, seeks and registers; plain windows
       whose period starts on a chosen sample of the block, on lane 0 and
       inside a group, with and without a secondary flip; bank switches
       with a change of code, spacing, BOC flag and chip rate, with the
       switch dump at sample 0, mid-block and on each of the last 80
       samples, latches on and after it, boundary chips, LFSR and memory
       codes on either side and secondary codes of equal and different
       lengths; bank locks, copy requests and the code length query
   * - Loop processor
     - ``loop_model_exact``, ``loop_accuracy`` (``make accuracy``),
       ``loop_bank_flip``, ``loop_cn0_window``, ``loop_cn0_length``, ``loop_cordic_edge``,
       ``loop_proc_basic``, ``loop_proc_reduced``, ``loop_rate_change``,
       ``loop_rate_floor``, ``loop_guard``, ``loop_guard_20ms``,
       ``loop_integ_query``, ``loop_image``, ``loop_powerup_state``,
       ``loop_prompt_range``
     - Every update, retire and latch record against the model; the
       closed-loop carrier-phase accuracy against the float model's theory;
       integrator saturation, C/N0 range, bit sync, four events per 64
       cycles; every guard pulse against its dump, and guarded commits at the
       weakest 20 ms signals; chip-rate switch dumps
       up and down, with and without a complete integration, and going up
       with the code integrator below a tenth of its negative limit; integration
       queries for each bit source; image reads, full inits from read and
       random images, and a channel loaded with another's image that then
       tracks identically; writes refused while the banks are locked; bank
       flips to each integration length, each loop order and both
       components; channels started from power-up RAM contents that a
       stale read makes look like a complete integration far out of range
   * - Sequencer
     - ``meas_snap_soft``, ``meas_snap_guard``, ``meas_rollback``,
       ``meas_restore_full``, ``meas_handover``, ``meas_snap_drop``,
       ``meas_queue``, ``meas_seq_reset``, ``meas_start_prop``
     - Snapshot records, guard slots, rollbacks, starts and restores
       against a reference that the testbench builds from the
       specification (propagation in 128-bit arithmetic, the prompt two
       chips on from the base); queue order with a rollback overtaking, a
       cancel, a refused record and core resets in mid-request
   * - Scheduler and reconfiguration
     - ``chan_sched_commit``, ``chan_sched_commit_len``,
       ``chan_sched_commit_refuse``,
       ``chan_sched_commit_halt``, ``chan_sched_band_lost_commit``,
       ``chan_sched_band_lost_guard``, ``chan_sched_band_lost_prefetch``,
       ``chan_sched_commit_bit_start_ahead``, ``chan_sched_guard``,
       ``chan_sched_guard_reduced``, ``chan_sched_rcfg_regs``,
       ``chan_sched_reset``
     - The scheduler and the reconfiguration unit together, with stand-ins
       for the engines, window generators, loop processor and sequencer. The
       testbench keeps its own commit reference from the specification: B_eff
       of each stamp and the hold before it, p_t and its secondary index for
       random integration lengths (also lengths outside the legal set, for
       which the product replaces the least common multiple), bit starts and
       code and secondary lengths
       (including period starts one and two chips ahead of the base), the
       switch fields and converted code words of every burst, the move to the
       new engine at the switch dump, completion, flip and copy-forward;
       every refusal of a commit; halts before arming, armed and in a guard
       window, by stop, band lost and time lost; eight guarded commits with passes and rollbacks driven
       by the guard pulses, the ninth refused; every reconfiguration
       register, and a core reset with commits pending
   * - Acquisition handover
     - ``acq_handover``
     - Start images against a reference written in the case script from
       the handover table: a negative bin word, the code word clamped at 0
       and at 0x4400_0000 (once after a sum that wraps past 2^31), the
       largest shift, odd and even peak phases and every peak of the
       result; done and failed answers with the cause in ACQ_STATE; each
       refusal of the register section (before a result, a second request
       while one is with the sequencer, peak 3, a channel past the last, a
       stale snapshot, no result since the last capture) and a core reset
       while the request waits for ``ack``, which drops it without a report
   * - Other units
     - ``sample_in_*``, ``dma_*``, ``regs_*``, ``chan_sched_*``, ``meas_*``,
       ``time_*``, ``acq_*``, ``common_*``
     - Each unit on its own with behavioural neighbours, including errors,
       backpressure, resets in mid-traffic and the reduced build

The DMA's ``dma_reset`` resets the core four times in mid-traffic: once at
a random cycle, and once each with the bench memory holding the bus after an
address that no beat has followed, inside a burst's data, and after a last
beat whose response it holds back. After each reset the test checks that
every port stayed closed, that a register read and a unit offer in the first
cycle out of reset are answered (the offer is dropped and counted in
``DROPS``), that every ring register reads its reset value, that no burst
starts before a ring is enabled, and that the units published before the
reset and the beats the memory had not taken are unchanged. It then sets the
rings up again and runs traffic checked against the bench's expected
records.

Every top-level run also checks the invariant that a channel's dumps
equal the code periods it has passed. The model checks it at each latch of
its own run, counting the dumps from the first sample of the last start,
restore or rollback. A dump on that first sample marks the period the prompt
is already in and is not counted, and a dump on the latch sample is. On the
RTL side the testbench follows the event streams of both engines and the
context writes of the sequencer. Between two latches of a channel the
latched prompt period must move on by exactly the number of dumps seen, and
each dump must end the period after the one the previous dump ended. A
context write starts the count again, because a start, restore or rollback
moves the code position without dumps. Commits and migrations need no such
step, since the periods run on across them and the checker reads both
engines. The RTL check does not need the model, so it also holds in tests
that compare only headers.

We tried the check on two faulty copies of the design in ``top_one_channel``.
When the tenth dump of engine 0 named the period after the one it ended, the
check failed at that dump, at the next latch and at the dump after it. When
that dump never reached the loop processor, no record of the channel came
after it, most likely because its event count never returned to zero. The
record comparison failed on every later epoch, and the dump check stayed
silent because it saw no later latch, so a lost dump shows as a missing
record rather than as a wrong count.

The accuracy figure comes from a closed loop run in Python around the
bit-exact model, with correlator sums made by the float model from the
model's own NCO words. The testbench replays the same event stream into the
RTL and compares every update, so the RTL follows the same path and its
error is the model's.

The float sums cannot show what the wipe table does to the phase, so ``make
accuracy`` also closes the loop through the engine arithmetic itself
(``dv/tests/loop_accuracy/engine_loop.py``). One satellite at 45 dB-Hz with
data bits is made as one-bit samples, as the sample generator makes them,
with its Doppler held at 0, 2, 20, 60 and 120 Hz and at 1 kHz. The script
runs the wipe, code NCO, taps and dump split on those samples with the words
of the bit-exact loop model, each word from the block after its dump. At
every epoch tick it takes the carrier value a latch would carry and compares
it with the generator's true phase over 2,000 epochs after 1,000 of pull-in.
The arithmetic is vectorised over the samples between two loop updates, and
before the closed loops the script checks it dump by dump against the engine
model's bursts. The run takes about three minutes. ``make accuracy`` runs
it on seeds 1, 2 and 3 and fails when any Doppler of any seed goes above 1.3
times the jitter or slips. The table gives the RMS phase error as a multiple of
the thermal-noise jitter from the runs of ``make accuracy`` with the 32-phase
wipe at each seed, with no slip in any of them.

.. list-table::
   :header-rows: 1

   * - Seed
     - 0 Hz
     - 2 Hz
     - 20 Hz
     - 60 Hz
     - 120 Hz
     - 1 kHz
     - Result
   * - 1
     - 0.91
     - 0.99
     - 0.88
     - 0.93
     - 1.04
     - 1.01
     - Pass
   * - 2
     - 0.96
     - 0.92
     - 1.06
     - 0.96
     - 1.04
     - 1.05
     - Pass
   * - 3
     - 0.96
     - 1.19
     - 1.01
     - 0.86
     - 0.92
     - 0.92
     - Pass

Reconfiguration
---------------

The model places a commit from its stamp alone. At B_eff it fixes p0, the
target period and its secondary index from the context and loop state at
the start of that block, builds the windows of the pending bursts from both
banks, switches tap spacing, BOC and, for a chip-rate change, the code word
sample by sample, and flips the bank at the write-back named in the
specification. A guarded commit keeps the guard image taken at B_eff, loop
state included, and rolls back by propagating it to the block after the
deciding dump and loading the loop state with the full init. The
pytest suite checks each of these steps, including the worked example of the
target period and a sample-by-sample form of the switch burst that takes
every chip from its own bank's code rather than from the window.

Note that a commit changes the changed channel's records even when the new
bank equals the old one, because the first new-bank dump clears the FLL
history. The model tests show this, and the identical-commit cases there run
with the FLL gains at zero.

The testbench writes each commit while the ring writer is early in the block
before the planned B_eff (script command ``CB``), so the script knows the
stamp, and it checks STAMP_LO and STAMP_HI after the write. At the end of a
run the script reads STATUS (bits 0 to 14), STAMP, TARGET, RESULT,
DECIDE_PERIOD, ROLLBACK_LO, ROLLBACK_HI and RCFG_STATE of every changed
channel and compares them with the model. RESULT changes only when a commit
completes or ends, so a commit still pending at the end leaves the word of
the commit before it, and STATUS bit 6 is set from the acceptance of a
guarded commit, before its window opens.

An isolation pair is one test with two runs, ``with`` and ``without``, from
the same samples and script. Both runs write the same shadow banks, and only
the first issues the commits. Each run checks its records against the model
of that run and writes every unit it receives to ``records.txt`` (script
command ``RF``). The compare step, ``dv/tests/compare_records.py``, then
compares every epoch header and every record of every unchanged channel
between the two files. A missing file, a unit it cannot parse or a
comparison with no records fails it.

.. list-table::
   :header-rows: 1

   * - Test
     - Channels
     - Cases
   * - ``top_iso_small``
     - 6, 3 changed
     - Loop bandwidth 10 to 5 Hz, loop order 3 to 1, integration 1 to
       10 ms on a 10.23 Mchip/s data channel
   * - ``top_iso_modes``
     - 11, 8 changed
     - BPSK 1.023 to BOC(1,1), BPSK 10.23 data to pilot, 1,023 chips at
       1.023 to 10,230 chips at 10.23 Mchip/s and back, engine 0 to 1 and
       back, integration 1 to 20 ms on the bit boundaries, order 3 to 2 to 1
       to 3, and spacing, bandwidth, order, integration and engine in one
       commit
   * - ``top_iso_full``
     - 96, 9 changed
     - One channel of each kind above, and a migration from engine 0 to
       engine 1 and back with 48 channels on each engine
   * - ``top_iso_full_two_bit``
     - 96, 9 changed
     - The changes of ``top_iso_full`` with both bands in two-bit mode and
       both gain loops automatic from block 4, and input level steps of
       +6 dB on L1 at tick 120,000 and -6 dB on L5 at tick 160,000, so the
       gain words move while the channels change
   * - ``top_rcfg_commit_reduced``
     - 1, 1 changed
     - The reduced build, and the scenario of the gate-level commit run. A
       second-order 15 Hz PLL committed two blocks after the start, whose
       target period follows the partial dump, so the first loop update
       already uses the new gains. One epoch just after that update
   * - ``top_rcfg_cn0_length``
     - 1, 1 changed
     - A 45 dB-Hz channel restored into tracking with signal present and a
       C/N0 window of eight, committed from 1 to 2 ms. Signal present must
       be set in every record, and the last 1 ms estimate must hold until
       the first 2 ms window closes, 16 periods after the target period. The
       RTL from before the rule fails it on 15 records, which read
       40.95 dB-Hz where the model holds 49.25 dB-Hz
   * - ``top_rcfg_dump_cycle``
     - 3, 2 changed
     - 24 commits, each written in the block after one that holds a dump of
       the channel, with the acceptance moved in 8-cycle steps over the
       first 184 cycles of the block. Whether a given commit met the dump
       or its retirement in exactly one cycle is not visible at the ports
   * - ``top_rcfg_edge_switch``
     - 3, 2 changed
     - Code changes whose target period starts at samples 502, 462 and 511
       of a block, on 1.023 and 10.23 Mchip/s, each completing one burst
       after the switch dump
   * - ``top_rcfg_edge_rate``
     - 3, 2 changed
     - Chip-rate changes up and back down on one channel and down on
       another, with target periods starting at samples 497, 458 and 472
       of a block. Going up, the commit completes at the write-back of the
       switch burst, and going down one burst later
   * - ``top_rcfg_guard_pass``
     - 2, 1 changed
     - Two guarded commits on a channel restored into phase lock, each
       passing after four integrations, the second on the other engine in
       the slot the first freed
   * - ``top_rcfg_guard_rollback``
     - 3, 1 changed
     - A guarded commit to a wrong code that rolls back after three counted
       integrations and tracks on from the propagated guard image
   * - ``top_rcfg_guard_slots``
     - 9, 9 changed
     - Eight guard windows opened one or two periods after their stamps by
       bit starts on p0, a ninth guarded commit refused, a stop of each of
       the eight inside its window, and a guarded commit accepted afterwards
       on a channel restored into phase lock, which passes
   * - ``top_rcfg_halt_reset``, ``top_rcfg_halt_lost_words``,
       ``top_rcfg_halt_overrun``
     - 2, 2 changed
     - A plain commit accepted just before the halt and a guarded commit
       whose window is open at it, ended by a sample reset, by sample words
       lost while the core clock is held, or by an overrun while the core
       clock runs a hundred times slower. Both channels are then started
       again, each takes a plain commit that lands as the model predicts,
       and one then takes a guarded commit
   * - ``top_rcfg_guard_ring``
     - 2, 1 changed
     - A guarded commit with GUARD_CFG bit 8 set, whose guard snapshot also
       goes to the snapshot ring. The record is compared with the model's
       guard image

A guard snapshot that the sequencer cannot write (a seek error, or time
lost) aborts its commit with cause 5. The model has no sequencer errors, so
``chan_sched_guard_snap_fail`` checks this at the scheduler bench, whose
sequencer stand-in answers the guard snapshot with an error: the commit is
aborted with STATUS bit 12 and RESULT outcome 4, the guard slot is freed,
the bank stays the old one and unlocked, TARGET is not written, and a later
commit on the channel is accepted.

The scheduler bench drives band lost without time lost, which only a unit
bench can do. ``chan_sched_band_lost_commit`` ends a commit held before its
B_eff and then an armed one, each on band 0 while a commit on band 1 lands,
and ``chan_sched_band_lost_guard`` ends an open guard window while a second
window on band 1 stays open. Each checks RESULT cause 4, STATUS bits 10 and
12, the bank left active, the shadow, RCFG_STATE, the guard slot and the
bank lock, and the channels of the other band still tracking. The channel is
then started again and takes a commit that lands at the reference's target
period, and the freed slot is taken again by the next guarded commit. Both
tests end with time lost and band lost together, which must report cause 3.
``chan_sched_band_lost_prefetch`` places the halt of an armed commit while a
burst of the channel waits in the prefetch slot. The descriptor reaches the
engine after the halt with the switch it was issued with, and the
scheduler's checker allows a switch without ``armed`` only for a burst whose
channel halted after its issue.
``chan_sched_commit_bit_start_ahead`` commits with a bit start a few periods
ahead of p0, where the count from the bit start wraps modulo 2^32, and
checks that p_t is the bit start.

The halt tests stop the epoch grid before the halt, so that no epoch is
open when it comes and the records do not depend on how far each channel got.
The guarded commit integrates over 20 ms and takes a bit start on its p0, so
its window opens one period after the stamp and no integration of the new
bank completes before the halt. After the halt the script reads STATUS,
RESULT and RCFG_STATE of both channels against the model, the channel
pending bits, CHAN_STATUS, ERROR_STATUS and the channel and error interrupt
outputs, and writes a banked register of each channel, which must be taken.
The commit-done cause of the guarded channel is cleared before the halt, so
the interrupt comes from the halt alone. Each channel is then started into
its other bank, because the halt leaves the old bank active after a pending
commit and the new bank after an open window. A sample reset restarts
receiver time and the sample file from zero, while held words and an overrun
leave receiver time running.

The halt by lost words holds the core clock low for 2,000 sample clock
cycles, so both sample FIFOs fill and drop words. Both bands lose the same
words, so this halt is time lost. Band lost (abort cause 4) cannot be made
at the ports at all, because the ring writer pulses band lost only together
with time lost, which is the first cause. The overrun test keeps the core clock slow for 500
blocks, so each channel falls behind by more than the 158 blocks of the
overrun limit while the ring writer keeps up. A slow channel still moves on
through its blocks, only more slowly than the writer, so a plain
commit with p_t one period ahead is armed and completes before the overrun.
The plain commit of this test therefore also goes to 20 ms integration,
with a bit start that puts p_t 19 periods after p0, and it is armed and
still pending when the channel overruns.

The guarded tests use a lock indicator smoothed over four integrations
(LOCK_CFG = 2). Phase lock is set about 17 ms after a start, so the tests
restore the guarded channel at block 40, before the first epoch, from an
image whose NCO words follow the generator's truth there and whose loop
state is the one the model's own run of that channel holds at block 1500,
after lock. The channel holds phase lock from its first record, the guarded
commits are stamped from block 300 on, and each prepare step fails unless
the model gives the outcome the test is for.

A script writes a channel's next shadow bank only from the block the model
gives for the end of its previous commit plus two, because banked writes
answer PSLVERR from a commit's acceptance until it ends and is copied
forward.

In the two-bit runs at full load both bands are switched to two-bit mode and
both gain loops to automatic at block 4, before any channel is programmed, so
every channel starts on two-bit samples. The front end quantizes the level
files with the gain word at its port, and the model runs the same gain law
and quantizer on the same files. Each run's gain port log must equal the
model's words and ticks, and in the isolation pair the two runs must also
log the same changes.

Isolation under change is measured by the compare step of each pair. The
table gives the runs we made on the merged RTL, seed 1.

.. list-table::
   :header-rows: 1

   * - Pair
     - Make target
     - Records compared
     - Result
   * - ``top_iso_small``
     - ``make test``
     - 90 records of 3 unchanged channels over 30 epochs
     - Pass, none differ. The 3 changed channels match the model
   * - ``top_iso_modes``
     - ``make test``
     - 90 records of 3 unchanged channels over 30 epochs
     - Pass, none differ. The 8 changed channels match the model
   * - ``top_iso_full``
     - ``make isolation``
     - 845 records of 87 unchanged channels over 10 epochs
     - Pass, none differ. The 9 changed channels match the model
   * - ``top_iso_full_two_bit``
     - ``make isolation``
     - 845 records of 87 unchanged channels over 10 epochs
     - Pass, none differ. The 9 changed channels match the model, and both
       runs log the same 46 gain word changes as the model

Snapshots, restores and handover
--------------------------------

The model runs snapshots and restores inside its chain runner at the block
that each request is stamped for, so the records after a restore follow
from the snapshot image, the propagation and the loop state image exactly
as the specification states them. A software snapshot is stamped when the
sequencer serves it, which the script cannot fix to the block, so the model
writes a candidate record for every block the stamp may take. The testbench
accepts a record only when it equals one of its request's candidates, and
then checks the channel's STAMP against the block in that record. Records
of different requests are matched as a set.

In every model run the top-level tests also check the accumulator
invariant. At each latch of the model's run, the carrier phase and cycles
and the code position (period, chip and fraction taken as one count of
chips) must equal their value at the start or restore plus the sum of the
frequency words over the elapsed samples, which the model sums from its own
trace of words per block. The testbench then requires the RTL's observable
records to equal the model's, so the RTL's latched accumulators obey the
same invariant. The check starts over at each restore from the propagated
source image, which also checks the propagation.

The model has no acquisition engine. ``top_handover`` takes each expected
result record from the reference search that the acquisition tests use,
and before anything runs it checks that the best peak lies within one half
chip of the generator's true code phase and in the bin nearest the true
Doppler. The handover image of the acquisition section is built from that
result, and the model predicts the source-2 snapshot record and every
observable record of the started channel from it. The L5 search is a
1,024-phase window whose centre and Doppler come from the L1 result through
the aiding registers, with ratios chosen from the generator's truth for the
pair of satellites in the sample file. A 500 Hz bin leaves up to 250 Hz
of carrier error (about 170 Hz for the L1 satellite), which the default
10 Hz loops do not pull in within the test's 30 epochs. The script therefore starts the
L1 channel as software would, with a 50 Hz third-order PLL assisted by an
FLL (FLL_K1 from 60 Hz and FLL_K2 from 20 Hz), and the L5 channel, whose
aided window centre lands on the true Doppler, with the 50 Hz PLL alone.
Phase lock is set at 22.5 degrees of mean phase error and lost at 33.75.
In the model the L5 channel holds phase lock from epoch 20 and the L1
channel from epoch 27, and the prepare step fails unless both hold it at
the last epoch. The records that
the testbench compares carry the lock flags.

``top_snap_stall`` predicts its drops from staging space. Nothing leaves the
snapshot ring's 64-beat staging buffer during the stall, so six records at
once and a seventh (63 beats) are taken, and the eighth and ninth request
are dropped and counted in DROPS. The snapshot ring itself has room for all
of them.

.. list-table:: Measured targets
   :header-rows: 1

   * - Target
     - Requirement
     - Measured
     - Make target
   * - Full search of a 1,023-chip code, 2,046 phases by 21 bins of 500 Hz,
       1 ms coherent and 4 noncoherent, from the search command to the
       result interrupt, code fill included
     - 520,000 core cycles or fewer
     - 449,212 cycles (CYCLES reads 449,211), seed 1
     - ``make acq-speed``

The search reads a snapshot that a capture has stored before it. The
capture copies 4 ms of samples as the ring writer writes them, so it takes
about 1.8 million core cycles of receiver time whatever the design does,
and it is not part of the figure.

Two-bit samples and gain control
--------------------------------

The two-bit tests were written from the specification's section on two-bit
samples and gain control. The top-level ones were written without reading
the RTL bodies, against the transaction model, which applies the same front
end law and quantizer to the generator's level files as the testbench does.
The testbench front end reads ``band<b>_levels.hex`` and
``gain_threshold.hex``, quantizes each sample with the word that the gain
port held in the sample period before the capturing edge, and logs every
change of each gain port with its tick. A test without level files runs the
one-bit sample files as before, with the magnitudes low, so every one-bit
test is unchanged. The times are simulator runs on a loaded machine.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_two_bit_track``
     - Five channels on both bands in two-bit mode (data bits, BOC(1,1)
       with a 25-bit secondary code, L5 data and pilot with secondary
       codes), both gain loops automatic; eight epochs of records and every
       gain port change against the model
   * - ``top_iso_two_bit``
     - A bandwidth commit on one of five channels in two-bit mode with the
       gain loops running, run with and without the commit; the 32 records
       of the other four identical, both runs' records and gain words equal
       to the model
   * - ``top_agc_load``
     - Two channels against sixteen, gain words and their ticks identical
       between the runs and equal to the model
   * - ``top_agc_cfg_offsets``
     - Six stamped gain writes at different cycle offsets, two in a
       window's last word; stamps, port changes and 30 logged status, count
       and tick reads against the model
   * - ``top_width_switch``
     - Both bands one-bit to two-bit at block 720 and back at block 1,520,
       four channels including a 10 ms one; C/N0, lock and slips against
       the model, phase lock held with no slip on the 48 dB-Hz channel
   * - ``top_agc_reset_core``, ``top_agc_reset_smp``
     - Core resets of 4 and 3,000 cycles and sample resets of 4 and 200
       cycles in mid-traffic with the loops automatic; the port's word over
       time against the specification's Resets tables, and a read in the
       first cycle after each reset
   * - ``top_agc_step`` (``make agc``)
     - +6 dB and -6 dB steps at the default settings on both bands; the
       magnitude fraction of every 512-word interval against the target,
       the settling time and final fraction printed, every port word against
       the model
   * - ``top_agc_step_45`` (``make agc``), ``top_width_switch_45``
     - The steps of ``top_agc_step``, and both bands one-bit to two-bit at
       block 480 and back at block 1,280, with three 1 ms channels at
       45 dB-Hz (L1 C/A data, L5 data and L5 pilot). The prepare step fails
       unless the model shows phase lock before the first step or switch,
       held with no slip to the end, and every record and gain word is
       compared with the model
   * - ``top_iso_two_bit_engine``
     - Two-bit isolation with the gain loops running under commits that move
       the prefetch schedule: one channel changes engine, spacing, order,
       bandwidth and integration (1 to 2 ms) in one commit, another moves
       engine. The other five channels' 40 records are identical between
       the runs, and the gain logs are identical and equal to the model
   * - ``top_width_meet``
     - Band 0 switches to two-bit at the block for which a commit, a start
       and a snapshot are stamped, and band 1 switches at the block of a
       restore from a one-bit image. Records, snapshot records, every stamp
       and the gain words against the model
   * - ``top_agc_limits_l5``
     - Band 1 at MAX and then at MIN, with its status flags, ERROR_STATUS
       bit 7 (bit 6 clear), the interrupt and the W1C clears, while band 0
       stays inside its limits
   * - ``top_agc_reset_crossing_core``, ``top_agc_reset_crossing_smp``
     - Resets of each domain alone a few ticks after a window end whose new
       word differs from the port's, so that the word is crossing or waiting
       for its tick. The word is dropped and the port follows the Resets
       tables. Where the word is in the handshake at that moment is worked
       out from the bench's timing, not observed
   * - ``top_two_bit_gate_rtl``
     - The scenario of ``top_gate_two_bit`` on the RTL
   * - ``top_agc_modes``, ``top_agc_late``
     - The word at MAX and at MIN with the status flags and the error
       interrupt, frozen and manual modes, a manual word written in frozen
       mode; a core clock held for 220 sample cycles across a word's tick,
       with the late bit, GAIN_TICK and the port
   * - ``gain_auto``, ``gain_random``, ``gain_resets``, ``gain_late``,
       ``gain_burst``, ``gain_settle``
     - The gain block alone with both clocks at their real ratio and a
       front end model closing the loop: writes at offsets 0 to 3 of a
       block's last word, MIN and MAX, W1C clears, every PSLVERR case,
       random register traffic, each reset alone, a late word, windows of
       one word with queued words replaced, the settling steps. Every
       sample's port word and the registers after every window end are
       compared with the model
   * - ``sample_in_two_bit``, ``sample_in_width``,
       ``sample_in_width_switch``, ``sample_in_width_lost``,
       ``sample_in_width_resets``
     - 256-bit words with the magnitudes of two-bit blocks and zeros on
       one-bit blocks, the slot width on the read ports, the stamp of a
       WIDTH write including one in the cycle a block completes, every
       refused write, the 799-block rule at its edge, time lost with a
       write pending, each reset alone, against a reference of the rules in
       the bench
   * - ``engine_two_bit``, ``engine_two_bit_edge``,
       ``engine_two_bit_switch``, ``engine_two_bit_sat``
     - The engine's model tests on two-bit samples with widths switching
       every five blocks, parts of 204, and a two-bit input matched to
       the replica over a 10 ms period whose prompt sums sit at both limits
   * - ``engine_one_bit_sat``
     - The matched input of ``engine_two_bit_sat`` on one-bit samples, whose
       parts of 68 reach both limits about 123,000 samples into the period
   * - ``engine_long_period``
     - A 55 dB-Hz signal on a 10,230-chip code at 1.023 Mchip/s, tracked at
       its truth over a whole 10 ms period by one channel in each width,
       against the model. The prepare step also checks each period's prompt
       against the float model's mean, within five noise deviations, and
       that no sum reaches a limit. On seed 1 the prompts are 1,968,991
       (one-bit, float model 1,951,333) and 4,371,151 (two-bit, float model
       4,405,377)
   * - ``loop_cn0_restart``
     - The specification's example of a switch in period 101, a switch at
       each period of a 20-period integration with the moments read
       through the image, and image word 29 around a switch back to one-bit
       and a restore of a two-bit image
   * - ``loop_cn0_length``
     - Commits from 1 to 20 ms, 20 to 1 ms and 4 to 5 ms on a 45 dB-Hz
       signal in closed loop, with a latch on every dump. Signal present
       never clears, the estimate holds until the first window of the new
       length closes, and that estimate lies within 0.5 dB of the float
       moments formula on the same prompts and within 6 dB of the float
       model's figure (one estimate over 16 integrations deviates by about
       2 dB). The RTL from before the rule fails it, with estimates of 26.4
       and 28.8 dB-Hz and signal present clear after the lengthening commits
   * - ``loop_cn0_width``, ``loop_cn0_width_20ms`` (``make accuracy``)
     - The C/N0 of one signal in each width against the float model's
       figure for that width, replayed bit for bit on the loop processor,
       at 1 ms for 45 dB-Hz and 55 dB-Hz with 20 Hz of Doppler and 55 dB-Hz
       with 1 kHz, and at 20 ms for 55 dB-Hz with 2 Hz
   * - ``loop_prompt_range``
     - Strong signals in closed loop through the engine arithmetic, every
       latch record replayed bit for bit with its prompt scale: 60 dB-Hz
       with 20 ms integrations on two-bit samples with a 1 ms and a 10 ms
       code (scale 1) and on one-bit samples (scale 0), 60 dB-Hz on two-bit
       samples at 1 ms, and 69 dB-Hz on two-bit samples at 20 ms (scale 3).
       The prepare step checks that no record field or dump sum saturates,
       that each record has the scale of the float chain's mean prompt and,
       at 60 dB-Hz, is within 10% of it, that fields without the scale would
       have saturated, and that the C/N0 powers stay below 2^24 with the c
       of the specification's prompt range (at 1 ms c = 6 would saturate
       them)

The C/N0 runs of ``make accuracy`` with the 32-phase wipe and the
estimator that takes the noise from the variance of the power gave the
differences below from the float model's figure (seed 1, one-bit and
two-bit, against a limit of 0.5 dB). Every case ran without a slip, and
the loop processor matched the model on every event.

.. list-table::
   :header-rows: 1

   * - Case
     - Estimates
     - One-bit
     - Two-bit
     - Result
   * - 45 dB-Hz, 20 Hz, 1 ms
     - 125
     - +0.35 dB
     - +0.36 dB
     - Pass
   * - 55 dB-Hz, 20 Hz, 1 ms
     - 125
     - +0.27 dB
     - +0.25 dB
     - Pass
   * - 55 dB-Hz, 1 kHz, 1 ms
     - 125
     - +0.37 dB
     - +0.49 dB
     - Pass
   * - 55 dB-Hz, 2 Hz, 20 ms
     - 25
     - -0.21 dB
     - -0.28 dB
     - Pass

The eight-phase table read 0.89 and 1.18 dB low at 20 Hz, from its gain
ripple, and the 32-phase table removes that. The moments estimator over a
window of 16 integrations reads about 0.58 dB high on its own (a float
simulation of Gaussian prompts gives +0.58 dB at both 23 and 36 dB per
integration, with a deviation of 1.65 dB per estimate), which accounts for
most of the positive differences at 1 ms. The two-bit case at 1 kHz lies
0.01 dB inside the limit, so another seed can fail it.

At 20 ms the signal-to-noise ratio of one integration is 36 to 38 dB, so the
noise power is about 1/4,000 of the signal power. The earlier estimator took
the noise as the difference ``16 m2 - Pd`` of truncated means and a table
square root, and read 0.99 dB (one-bit) and 2.15 dB (two-bit) low here. The
present one takes it from the exact variance of the power sums, and the
model test checks it against the float moments formula on the same powers.

The rest of the 20 ms loss is a property of the test signal. Its code has
sharp chip edges and exactly 40 samples per chip, so every edge of the code
sits at the same place between two samples, and the prompt of the sampled
code drops by 2 x 520 / (40 x 1,023) = 2.5% when the local chip edge
passes the next sample instant. The DLL discriminator is flat while the
local edge stays between two sample instants, so the loop wanders onto that
step now and then. At 2 Hz of Doppler the code moves against the samples by
one sample in about 19 s, so the step stays in place for the whole run. The
float model's correlation is a continuous triangle and has no such step, and
a front end's filter would round the edges over a few samples. The script
``dv/tests/loop_cn0_width/code_steps.py`` follows each integration's prompt
against the sample grid (``--epochs 3000``, and ``--two-bit --epochs 5000``),
leaving out the first 50 integrations:

.. list-table::
   :header-rows: 1

   * - Width
     - Integrations
     - Past the step
     - Step
     - Amplitude deviation, one side / all
     - Estimate with the step levelled
   * - One-bit (3,000 epochs)
     - 99
     - 20%
     - 2.01%
     - 1.05% / 1.32%
     - +2.27 dB (6 windows)
   * - Two-bit (5,000 epochs)
     - 199
     - 11%
     - 2.00%
     - 0.99% / 1.17%
     - +1.12 dB (12 windows)

On one side of the step the amplitude deviates by the thermal 1.1% of a
36 dB integration, so the step is the whole excess. Over the test's 25
estimates the window's +0.58 dB and a loss of about 0.8 dB from the step
nearly cancel, and the case passes with that cancellation in its margin.

At 60 dB-Hz with 20 ms integrations ``loop_prompt_range`` (seed 1) reads the
C/N0 as 51.4 to 52.0 dB-Hz from three windows per channel, against the float
model's 58.0 dB-Hz (one-bit) and 59.5 dB-Hz (two-bit), while its powers stay
below their limit. The prompt's amplitude therefore spreads far more than
the thermal noise explains. We have not measured how much of that is the
code step above, so the test checks the estimate at 1 ms only, where it
reads 59.9 dB-Hz against 59.5 dB-Hz.

Many top-level tests of release 1.0 were moved to the reduced build or
shortened after the release to cut the cost of CI, so they are no longer
release 1.0's tests bit for bit. Six of them also run in release 1.0's form
at full size with both bands one-bit, as long runs outside CI:
``top_one_channel_r10``, ``top_multi_r10``, ``top_resets_r10`` (seeds 1
and 2), ``top_iso_small_r10``, ``top_snap_restore_r10`` and
``top_rcfg_guard_rollback_r10``. ``make first-release-forms`` runs the
six, and each passed once on the release 1.1 RTL when run on its own with
the test runner. The other edited tests have not been run in their earlier
form.

The carrier-phase accuracy through the engine arithmetic
(``engine_loop.py --two-bit`` in ``make accuracy``) quantizes the signal at
the threshold where the gain loop settles, so the magnitude bit is set on a
third of the samples. Its RMS phase error against the thermal jitter with
two-bit loss, for Doppler held at 0, 2, 20, 60, 120 Hz and 1 kHz:

.. list-table::
   :header-rows: 1

   * - Seed
     - 0 Hz
     - 2 Hz
     - 20 Hz
     - 60 Hz
     - 120 Hz
     - 1 kHz
   * - 1
     - 1.01
     - 0.99
     - 1.02
     - 0.96
     - 0.99
     - 1.01
   * - 2
     - 0.84
     - 0.85
     - 1.22
     - 0.88
     - 1.14
     - 1.11
   * - 3
     - 0.96
     - 1.21
     - 0.87
     - 0.84
     - 1.01
     - 1.03

``make accuracy`` was run as its steps: the target itself ran
``loop_accuracy``, and then the six runs of ``engine_loop.py``,
``loop_cn0_width`` and ``loop_cn0_width_20ms`` ran side by side with the
target's commands, because one run took 40 to 70 minutes on the loaded
machine.

At 0 Hz of Doppler the carrier stands still against the table, and the mean
of the latched phase error is the static error of the dithered wipe. The
runs above gave +0.00020, -0.00045 and +0.00048 cycles on one-bit and
-0.00033, -0.00030 and +0.00022 cycles on two-bit samples (seeds 1 to 3),
of the size of the noise in a mean over 2,000 epochs of a 10 Hz loop, against
the calculated bound of 0.0031 cycle for the 32-phase table.

Pilot phase lock
~~~~~~~~~~~~~~~~

Tests that start pilot channels from the generator's start image check that
those pilots reach phase lock where the span allows. ``check_pilot_lock`` in
``dv/tests/top_scenario.py`` stops the scenario before simulation unless the
model's records show bit 0 of the lock field set from some epoch to the last
record with no slip after it. The bench then compares every record, lock
field included, with the model's. Where the test is not about the lock
smoothing, the checked pilots use a faster smoothing (LOCK_CFG 1 or 2),
because at the reset smoothing a pilot needs about 25 integrations to reach
lock-on.

.. list-table::
   :header-rows: 1

   * - Test
     - Pilots checked
     - Not checked, and why
   * - ``top_two_bit_track``, ``top_iso_two_bit``, ``top_iso_two_bit_engine``
     - Channel 9 (L5)
     - Channel 3 (E1C), which gets two 4 ms integrations in the span
   * - ``top_ordering``
     - Channel 13 (L5), at light load
     - The full-load form
   * - ``top_agc_step``
     - Channel 10 (L5), through both steps
     -
   * - ``top_iso_small`` and its ``_r10`` form
     - All three pilots, in both runs
     -
   * - ``top_iso_modes``
     - Channel 12 in both runs, channel 5 in the run without commits
     - Channel 5 in the run where its commit moves it to an L1 code, and
       channel 10 (E1C), which sets no lock within 24 ms
   * - ``top_snap_restore``
     - Channel 12 (L5)
     - The ``_r10`` form, whose prepare step has not been run with the check
   * - ``top_rcfg_dump_cycle``
     - Channel 13 (L5), at LOCK_CFG 2, since it slips once at LOCK_CFG 1
     -
   * - ``top_rcfg_guard_rollback_r10``
     - Channel 62 (L5), checked in the model only
     - The simulator run
   * - ``top_tick_wrap``, ``top_multi``, ``top_agc_load``,
       ``top_rcfg_dump_cycle_reduced``
     -
     - Five or six epochs, too short for lock even at LOCK_CFG 1
   * - ``top_rcfg_edge_switch``, ``top_width_meet``
     -
     - A commit or a restore moves the pilot within the span
   * - The 96-channel runs
     -
     - Not changed, for their run time

Lock levels
~~~~~~~~~~~

The specification's tables of the weakest signal for each integration time
are checked in the model tests, one case per row and component. Each case
takes the row's coherent SNR, checks that it gives the row's mean of
``|e_p|``, and requires the chain at that SNR to reach lock-on in at least
99% of integrations with a false-loss rate of at most 1.4e-9. It then runs
the float model at the row's signal for 1,000 integrations after the
pull-in on seed 1, and requires no slip and a mean of ``pli`` within 0.0015
cycle of the row's. The float model's own count of integrations at or
below lock-on, also part of the rule, is taken from the 7,600 integrations
of ``python3 dv/model/lock_levels.py`` and is not checked in CI, because
1,000 integrations leave it about one point uncertain. The case at 45
dB-Hz and 1 ms keeps its own checks of the chain and of the float model.

``loop_guard_20ms`` replays a data channel at 34.5 dB-Hz and a pilot at
34.75 dB-Hz with 20 ms integrations and the reset lock levels into the loop
processor, with every sum from the float model closed around the loop
model. Each channel starts from a loop init with a third-order 2.5 Hz PLL
and no FLL, and after 100 integrations it commits to a 2 Hz PLL. The
prepare step fails unless the model shows phase lock after the pull-in and
in every one of the 20 integrations of the guard window, so the guard
passes, and held with no slip to the end. The bench compares every guard
pulse, phase lock included, with the model. Seeds 1 and 2 run in CI. The
same scenario with the table's 10 Hz FLL rolls the pilot back in two of
eight seeds, as the loop processor specification states under Lock,
slips and C/N0, so this test runs without it. The guard's own decision is in the reconfiguration unit, and
this bench shows only the pulses it decides from.

Core resets under AXI traffic
-----------------------------

Every top-level run has a checker on the AXI write channels
(``lfg_tb_axi_check``). It models the port's synchronized reset from
``rst_n`` with two flops of its own, as the specification places it, and
checks that:

* ``awvalid``, ``wvalid`` and ``bready`` are low while the master is in
  reset, ``bready`` is high out of reset, and neither valid rises on the
  first edge out of reset;
* each valid is held with its payload until its ready, except where that
  side is reset;
* no W beat goes beyond its burst's length and ``wlast`` marks the last,
  also for beats sent ahead of their address;
* no response comes without a burst whose beats are all sent, counted from
  the last reset;
* the memory drives ``awready``, ``wready`` and ``bvalid`` low in reset.

At the first edge of each reset it records which of the specification's
burst states the bus was in. ``top_reset_axi`` runs one channel at 1 kHz
and resets the core four times, each time on an event of the next epoch's
burst, seen on the bench's AXI signals: the address accepted, a beat other
than the last taken, the last beat taken while the memory holds the
response for 64 cycles, and the address offered while the memory takes no
address. The reset is driven in the time step of that edge, and the bench
fails unless the checker recorded that state at the reset. A write of
ring 0 BASE_LO goes out in the first cycle after each reset. It must be
answered without an error and read back, and every other ring register,
the interrupt status registers, the channel and the epoch grid must read
their reset values with every interrupt output low. The ring and the
channel are then set up again, and the records after each restart are
compared with the model (one epoch after each of the first three resets,
two after the last).

Halts against the switching burst
---------------------------------

``chan_sched_halt_switch`` places a stop, a time lost and a band lost one
cycle before, in, and one cycle after the cycle in which the switching
descriptor is issued, for plain and guarded commits and with the switch
dump in the last chips of a block. The bench checks that each halt landed on
its cycle, and then the bank, the shadow, the active bank's contents,
RESULT, STATUS, the commit state, the target, the guard slot and the lock
against its reference, and that the commit completed exactly where a
write-back of the switch dump was seen. ``chan_sched_halt_switch_overrun`` stalls
an engine so that an overrun meets the burst before the switching one, or
the switching burst itself, in the prefetch slot. ``chan_sched_halt_rollback``
stops a channel while its rollback is queued and while it is served, and
``chan_sched_halt_guard_snap`` while its guard snapshot is queued, taken, or
queued behind four software snapshots. ``chan_sched_halt_rollback_start``
halts a channel in each of those two rollback states and then asks for its
start stamp. The stamp must be refused two cycles after the request, and the
channel's STATUS, stamp, lag, active bank, membership and bursts must stay as
they were, with no flip and no halt report. The rollback then ends with its
usual outcome, and a start after it is accepted and the channel tracks. ``top_rcfg_halt_switch_reduced``
stops a channel just after its switching burst at the top level, snapshots
it and starts a channel from that snapshot, with every record and the
snapshot record against the model. Both the bench test and the top-level
test fail on the RTL from before the rule.

Many halts in one cycle
-----------------------

The scheduler checker owes a waiting channel the largest service bound seen
while it waits, and it takes readiness from the live ready vector, since the
registered copy stays set for a cycle after a halt. Two bench tests halt most
channels of an engine in one cycle while others wait.
``chan_sched_halt_many_overrun`` starts twenty channels of engine 0 in one
block and four more on that engine (0, 1, 8 and 16) about 20 blocks later, with
the writer faster than a round of the engine. Near the overrun lag the writer
is held until engine 0 comes round to channel 0, so the twenty lags are
equal, and blocks then follow every 8 cycles until all twenty halt together.
``chan_sched_halt_many_time_lost`` halts twelve channels, ten of them on
engine 0, with a time lost, and ``chan_sched_halt_many_time_lost_reduced``
runs it on the reduced build. From its own record of write-backs and window
requests the bench checks that a channel had waited past the bound of the
channels left (about 960 cycles against 472 for the overrun, over 400
against 200 for the time lost), and then checks STATUS, the halt reports
and that the channels left catch up. All three fail on the checker that
compared each wait with the bound of the current cycle and read the
registered ready vector.

Handover then narrowing
-----------------------

``top_handover_narrow`` and ``top_handover_narrow_l5`` (``make
handover-narrow``, full size, outside CI) capture 4 ms, search L1/E1 in
full or the L5/E5a pilot in a 1,024-phase window aided from the L1 result,
and hand the best peak over. The channel then follows the pull-in rule of
the loop processor's specification. It pulls in on a 50 Hz second-order PLL
with a 30 Hz first-order FLL, drops the FLL by a guarded commit after three
epochs of phase lock, and after 20 more narrows to a 10 Hz third-order PLL
without FLL by a second guarded commit, with 4 ms integration on L5 where
the secondary code is aligned. On L1 a third guarded commit lengthens the
integration to 20 ms once bit sync has the bit phase. The prepare step
fails before any simulation unless every guard passes in the model, phase
lock holds at every epoch from the narrowing guard's decision on, no cycle
slips, signal present is set in every record after each commit, and the run
covers at least 200 epochs at 1 kHz after that decision and, on L1, ten
integrations of 20 ms. The result records, the handover
snapshot, every observable record and the last commit's stamp, target and
outcome are compared with the reference search and the model. Both passed
in the simulator on the eight-phase wipe with no record mismatch:
``top_handover_narrow`` over epochs 0 to 377 (290 from the narrowing
guard's decision, and ten 20 ms integrations) in 3,988 s, and
``top_handover_narrow_l5`` over epochs 0 to 275 (203 from the decision) in
3,150 s. In the model alone the L1 scenario also passes its checks with
seed 2, and both pass them with the 32-phase wipe.

The rule replaces an earlier scenario that pulled in on a 50 Hz
third-order PLL with FLL_K1 from 60 Hz and FLL_K2 from 20 Hz, and narrowed
three epochs after phase lock. In the model that loop wound ``R`` up to
-1,310 Hz/s while it closed the 170 Hz error of the L1 handover, against a
true Doppler rate of -0.9 Hz/s. The narrow loop took ``R`` over at the flip
and moved ``F`` by 1.3 Hz every integration, from 1.9 Hz off the carrier at
the flip to 24 Hz off when it lost phase lock 20 ms later. Clearing ``R`` at
the flip, as a probe of the model alone, kept phase lock for 200 epochs,
and setting ``F`` to the truth with ``R`` kept did not. Left on the wide
loop without a commit, ``R`` swung on through +540 Hz/s, and the channel
lost phase lock there too. The 32-phase wipe leaves this as it was (``R`` at
-1,362 Hz/s at the flip and the same loss of lock in the model), so the
wipe's ripple plays no part. A second-order pull-in with FLL assist avoids
the wind-up, but narrowing straight from it failed as well, because ``F``
stood 10 Hz off the carrier at the flip while the FLL ran. Hence the
settling step.

Before the C/N0 window restarted on a change of integration length, a
commit that lengthened the integration left the window that was open at the
flip holding prompt powers of both lengths. After the L1 commit to 20 ms the
model's estimate read 28.5 dB-Hz for the 48 dB-Hz signal, so signal present
cleared from epoch 234 to the end of the run at epoch 377, while a window of
20 ms powers alone gives 47.3 dB-Hz from the same dumps. On L5 the narrowing
to 4 ms cleared signal present from epoch 89 to 152. With the restart, the
prepare steps of both tests (seed 1) find signal present set before each
commit and in every record after it: on L1 from epoch 63 after the first
commit and from epoch 174 after the 20 ms one, to epoch 377, and on L5 from
epoch 28 to epoch 271. Only the prepare steps were run under this rule. The
simulations of both tests, which take about an hour each, were not run
again.

``code_gen_fill`` times each fill alone and beside a seek in progress
against the code generator's figures, and ``top_acq_speed_seek`` (``make
acq-speed``) runs the full search with a channel start's seek in progress
at the code fill.

Gate-level runs
---------------

``make gate`` runs the reduced build's netlist in the top-level testbench,
with the platform's cell models, no timing and every flop starting
unknown. The bench is the RTL one, and a wrapper takes the place of the top
level, so the scripts, the AXI memory, the record checks and the model's
expectations are the same. The event trace and the dump count follow
internal streams, so both are left out of a gate-level build. A netlist
simulates many times slower than the RTL, and each tracking scenario is cut
to the fewest blocks that still show what it is for.

.. list-table::
   :header-rows: 1

   * - Run
     - Scenario
     - What it shows
   * - ``top_gate_regs``
     - ``top_regs_smoke``
     - Identity and reset values, PSLVERR on unmapped addresses, and every
       control output known once its domain has been through reset
   * - ``top_gate_windows``
     - ``top_regs_windows_reduced``
     - Every word of the channel windows above the last built channel
   * - ``top_gate_one_channel``
     - Its own, one L1 channel
     - Samples through the engine and loops to one observable record over
       AXI, against the model. The epoch falls in block 92, just after the
       first loop update, at tick 47,120
   * - ``top_gate_commit``
     - ``top_rcfg_commit_reduced``
     - A loop bandwidth commit stamped and armed at B_eff 10 on a tracking
       channel, its first loop update on the new gains, the record of the
       one epoch against the model, and STATUS, STAMP, TARGET and RESULT
       read back
   * - ``top_gate_two_bit``
     - Its own (``top_two_bit_gate_rtl`` on the RTL)
     - Both bands two-bit from block 4 with both gain loops automatic and
       input steps of +6 dB on L1 and -6 dB on L5 at tick 8,192. The record
       of one L1 channel's epoch at tick 47,120 against the model, and each
       gain port's words and ticks against the model (ten changes on each
       band, which differ between the bands)

The epoch grid places its first epoch at least one period after it is
armed, so with 1 kHz epochs no record can come before tick 40,920. In the
RTL bench both tracking scenarios end their scripts after 526,604 and
526,890 core cycles, against 947,508 for the two epochs ending at tick
85,920 that ``top_gate_one_channel`` carried before, 44% fewer.

We ran ``top_rcfg_commit_reduced`` once against the model's records of the
same script without the commit. It failed on the carrier phase and the
carrier frequency word of the record, so the check sees whether the new
gains were used.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with ``shuf`` on a
fixed seed across the units, half in control logic. They are deliberate test
bugs: ``make mutants`` applies each to a copy of the tree under
``build/mutants`` and runs the test named in its row, and a fault counts as
killed only when that test fails in simulation. At most two rows may be
waived, each with its reason in the table.

Later draws only add rows, and the table keeps each one's command on a
``# draw:`` line. A unit that joins later gets its part of the 30 in
proportion to its candidate lines, rounded up to an even number so that half
of its rows are control. The reconfiguration unit came to 2.85 and drew four.
The commit, switch, snapshot, restore and rollback lines that the scheduler,
code generator, engine, loop processor and sequencer grew were drawn with
``--since``, which takes only lines added or changed after the commit that
this work started from and names the tests of those features. Every one of
these parts came to less than two and drew one control and one datapath
row. A row whose line was rewritten leaves the table on a ``# removed:``
line and is replaced by a draw of the same unit and class. The acquisition
unit's handover lines were drawn the same way, one control and one datapath
row against ``acq_handover``.

The re-pipelining for the clock rewrote five drawn lines (m08, m37, m45,
m49 and m58). Those rows left the table on ``# removed:`` lines and were
replaced by draws of the same unit and class (m60 to m64), and the rows
whose lines only moved were re-anchored. The new abort of a commit whose
guard snapshot failed got its own row (m59), drawn with ``--since`` from
the lines of that change.

The lines that the timing work rewrote had no draw of their own, and no
draw had reached the code generator's fill path. A draw with ``--since``
from the commit before the timing work took one row from each of the nine
units it changed, five control and four datapath (m66 to m74), and a draw
limited with ``--files`` to the fill unit took one control and one datapath
row (m75 and m76). Two survived the tests they were drawn with. The
scheduler's busy counter fault (m68) is killed by ``chan_sched_regs``, and a
DMA apply flag that leaves reset set (m69) by ``dma_reset`` once that test
reads every ring register after its reset in mid-traffic. m76 changes the
register state of the fill's first window for a memory code, which the
window generator ignores, so the beats stay right and only the code
generator checker's assertion on that window's start state catches it.

The two-bit samples, the gain loop and the new halt rule got a draw with
``--since`` from the commit before that work, eight rows (m77 to m84): two
control and two datapath in the sample input unit (its width mode, gain loop
and output register, with the gain block's tests), one datapath row in the
engine and one control row each in the scheduler, the reconfiguration unit
and the loop processor. The table was committed before any of them ran. Two
survived their first tests and now run against tests seen to kill them: the
stamp guard left set out of reset (m80) by ``sample_in_width``, which writes
WIDTH before the first block completes, and the channel interrupt pulse left
set out of reset (m82) by ``chan_sched_overrun``, which checks which
channels raised an interrupt.

Each row runs against the cheapest test seen to kill it. ``python3
dv/mutants/run.py --find-cheaper ID`` tries a row against the cheaper tests
that read its file, and a row moves only once it has been seen killed
there. Six rows moved that way (m09, m13, m24, m56, m61, m62).

Some faults survived every test because the line they changed did nothing.
A borrow clear was always overwritten before the borrow was read, the lag
lookup's default was never reached by a caller's channel, the engine's end
fraction select had a term under which both choices were equal, and the bit
sync histogram's bound was one that mod_len never exceeds. We removed that
logic instead of keeping it, so those rows left the table on ``# removed:``
lines, and the replacement draws are killed.

Two rows stay waived. The read enable of loop bank B (m36) only saves power,
because every read the design asks for is used in the next cycle, and we
keep it for that. The bank field of a handover entry in the sequencer's
queue (m51) is never read, because only a rollback uses an entry's bank.
Neither fault is equivalent at its own module's outputs, so a proof would
take the whole loop processor or the queue together with the sequencer, and
no eqy run was made for them.

Coverage
--------

``make coverage`` runs every test of ``make test`` in Verilator with line,
branch and user coverage, then prints the figures of each unit. Tests that
share a top module and file list share one Verilator binary, so the suite
needs one build per testbench configuration (32 at present) rather than one
per test and seed. The runs are spread over ``JOBS`` workers (all cores by
default), and the longest tests start first. The bound checkers are active as
in ``make test``, and a run passes only as it does there: exit code zero and
a ``TEST PASSED`` line. Every run writes its own data file into
``build/coverage/data``, and a test with several runs writes one per run.

The builds pass ``--timescale 1ns/1ps``, the simulator's default, because
Verilator's own default of 1 ps would round a clock of ``#1.111`` to 1 ps and
a bench's two clocks would lose their ratio. Every variable starts at zero
(``+verilator+rand+reset+0``), because random two-state values at time zero
trip the checkers' guards against unknown enables before the first reset
edge. Tests can be run again by name with ``dv/run.py --coverage --reuse
NAME ...``, which replaces only their data and keeps a binary whose build
began after its sources last changed. ``dv/coverage_report.py`` then reports
on everything in ``build/coverage/data``.

``dv/coverage_report.py`` merges the data files with ``verilator_coverage``
and counts, per folder under ``rtl/``, the files of that unit. Checkers,
binds and the macros' simulation models are not counted, and neither is
anything under ``dv/``. The interfaces under ``rtl/if`` hold no assertion
code and are counted as their own unit. A line counts as reached when one of
Verilator's line points that spans it was hit in any instance and any test.
A branch is one arm of an ``if``, ``case`` or conditional operator at one
place in the source, summed over instances. The merged data, an lcov file,
Verilator's annotated sources and a list of every line and branch never
reached (``uncovered.txt``) are left in ``build/coverage``.

The target fails on a test that does not build or pass, on a missing or
unreadable data file, on a unit without data, on a unit under 90% of lines or
branches, and on a cover point never hit. Two lists soften that, each a test
or cover point name and a reason on one line, separated by a tab.
``dv/tests/not_under_coverage.txt`` names tests that are not run in
Verilator, and ``dv/tests/known_uncovered.txt`` names cover points that no
test reaches yet. Both are known issues of the release.

Code that can never be reached is kept out of the count with Verilator's
``// verilator coverage_off`` and ``// verilator coverage_on`` comments, with
the reason beside them. Reachable logic is never excluded.

Note that Verilator never counts a ``case`` arm or ``if`` branch whose
statement is a ``return`` inside a function, although the function runs.
``read_reg`` in ``lfg_loop_cfg.sv`` was entered 9.2 million times in the
suite with every arm at zero, and a small function with three ``return``
arms, called in turn with each selector, shows the same. Such arms are
listed among the lines never reached, and the figures below count them as
missed.

Cover points
~~~~~~~~~~~~

The cover points are SVA cover properties in the bound checkers, so they
count in every testbench that binds the unit. The report prints each one's
hits summed over the suite.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker
     - Hit when
   * - ``c_commit_on_dump``
     - Scheduler
     - A commit is accepted in the cycle the write-back of a burst holding
       the channel's dump lands
   * - ``c_commit_in_dump_burst``
     - Scheduler
     - A commit is accepted while the burst holding the channel's dump is
       on an engine
   * - ``c_period_end_sec_flip_in_group``
     - Code generator
     - A window wraps to the next code period off the first sample of an
       eight-sample group, and the secondary code bit changes there
   * - ``c_wrap_sec_flip``, ``c_period_end_mid_group``,
       ``c_switch_mid_group``
     - Code generator, engine
     - The same without the group position, a period end inside a group,
       and a bank switch inside a group
   * - ``c_rate_switch_mid_group``, ``c_spacing_boc_switch_mid_group``
     - Engine
     - A chip-rate change whose switch sample lies inside a group, and a
       bank switch inside a group that changes both the spacing and the BOC
       flag
   * - ``c_change_bandwidth``, ``c_change_order_1`` to ``_3``,
       ``c_change_integ_1ms`` to ``_20ms``, ``c_change_component``,
       ``c_change_several_loop``
     - Loop processor
     - The first dump of a channel in its other bank finds the loop
       coefficients, the order (to 1, 2 or 3), the integration length (to
       each of the six), the component, or two or more of these changed
   * - ``c_prompt_scaled``
     - Loop processor
     - A complete dump stores its record prompt with a scale above 0. The
       same checker asserts at every complete dump that the stored fields
       are the sums in the smallest scale that holds both, and saturate only
       at scale 3
   * - ``c_change_mode_bpsk1``, ``_boc11``, ``_bpsk10``,
       ``c_change_engine_0_to_1``, ``_1_to_0``, ``c_change_spacing``,
       ``c_change_several_sched``
     - Scheduler
     - A commit completes with a new signal mode, engine or tap spacing, or
       two or more of these
   * - ``c_guard_pass``, ``c_guard_rollback``, ``c_guarded_accept``
     - Reconfiguration
     - A guard window passes, a rollback is decided, a guarded commit is
       accepted
   * - ``c_halt_in_guard``
     - Reconfiguration
     - A channel halts while its guard window is open
   * - ``c_restore_during_migration``
     - Scheduler
     - A restore writes its context while another channel is armed for a
       move to the other engine
   * - ``c_drop_obs``, ``c_drop_snap``, ``c_drop_acq``,
       ``c_error_response``
     - DMA
     - A whole unit is refused for lack of space on each ring, and an error
       response arrives
   * - ``c_epoch_1khz``, ``c_epoch_1hz``, ``c_epoch_slots_full``
     - Measurement
     - Two consecutive epochs 40,920 or 40,920,000 ticks apart (one tick
       either way), and an epoch reached with every slot in use
   * - ``c_tick_wrap``, ``c_time_lost``
     - Sample input
     - The 48-bit tick wraps between two words, and time is lost
   * - ``c_overrun``
     - Scheduler
     - A channel halts as overrun. The halt clears the lag in the cycle the
       lag reaches the limit, so the point watches the halt's cause
   * - ``c_fill_done``, ``c_fill_short_tail``, ``c_fill_refused``,
       ``c_fill_during_seek``, ``c_fill_reset_open``, ``c_fill_after_reset``
     - Code generator
     - A fill ends, ends on a code length that is not a multiple of eight,
       or is refused, a beat goes out while a seek runs, a reset comes while
       a fill is open, and a fill is accepted in the second cycle after reset
   * - ``c_code_fill_done``
     - Acquisition
     - The code buffer fill of a search completes
   * - ``c_pslverr``, ``c_irq_epoch``, ``c_irq_snapshot``, ``c_irq_acq``,
       ``c_irq_channel``, ``c_irq_time``, ``c_irq_error``
     - Registers
     - An APB access answers PSLVERR, and each of the six interrupt
       outputs rises

Note that the loop processor's change points compare the entries that two
dumps used, and a rollback begins the channel afresh with its restore, so a
rollback's return to the old bank is not counted as a change.

Top-level tests
~~~~~~~~~~~~~~~

The full-size top-level bench runs at about 2,000 core cycles per CPU second
in the ``make coverage`` build (200,000 cycles of ``top_multi`` took 97 s of
CPU time), and its build takes about nine minutes. The simulator ran the
whole of ``top_multi`` (about 2.8 million cycles) in 103 s, its preparation
and compilation included, where Verilator would need some 23 minutes of CPU
time for the cycles alone.

A profile of that run with ``perf`` on the coverage build, and again on a
build with ``--prof-cfuncs`` to name each function by its source, shows that
the bench is not the cause. Its processes, the clock loops and every timing
wait of its tasks took about 1% of the time together. The rest is the design
and its checkers, which Verilator evaluates in full on every clock edge:

.. list-table::
   :header-rows: 1

   * - Share of the run
     - Where
   * - 11% (21% with ``--prof-cfuncs``)
     - Verilator's query, made by every concurrent assertion on every clock,
       whether assertions of that kind are enabled. The runtime answers it
       with a loop over a 32-bit mask.
   * - 25%
     - The checkers' assertion expressions, evaluated in Verilator's active
       region. The scheduler checker's per-channel assertions lead, with
       their copies of wide structures.
   * - 9 to 13%
     - The acquisition array's 128 rows of eight lanes, clocked and counted
       on every cycle whether a search runs or not
   * - 5%
     - The write model of ``fakeregfile_128x64``, which loops over the 64
       mask bits of every write
   * - The rest
     - The units' own logic, led by the scheduler's control and commit
       logic, the reconfiguration unit and the code generator

We tried two changes to the build. Verilator's runtime library built with
``-O2`` instead of ``-Os`` did not make the assertion query faster (110 s
against 97 s for the same 200,000 cycles), so the builds keep their flags.
The reduced size cuts the channel loops and the array by six and eight, and
it is where a top-level test runs under coverage when it does not need the
full size. There the bench ran about 4,500 cycles per CPU second
(``top_rcfg_dump_cycle_reduced``, 2.3 million cycles in 923 s on a machine
at a load of about 45, which the simulator ran in 116 s). Two traffic tests
run at the reduced size under coverage, ``top_rcfg_commit_reduced`` and
``top_rcfg_dump_cycle_reduced``.

``top_rcfg_dump_cycle_reduced`` exists for ``c_commit_on_dump``. The bench's
``CW`` script command watches the scheduler's burst and acceptance ports,
learns the length of the channel's burst and the latency of a commit write,
and starts the write of a commit stamped for block B so that its acceptance
lands in the write-back cycle of the burst of block B - 2, which holds the
dump. The first commit of the test has no latency to go by and misses by
five cycles, and each later one lands in the write-back cycle, three of four
in the simulator and in Verilator alike, where ``c_commit_on_dump`` counted
3 hits. The records and the stamps are checked against the model as for any
other commit.

The other top-level traffic tests run for millions of core cycles, and most
of them need the full size (channels above 15, all 96 channels, or the
1,024-lane search). ``dv/tests/not_under_coverage.txt`` gives each one's
watchdog limit and what that means in Verilator at the rates above, from 25
minutes to over four hours per test. These times are projected from the two
measured rates, and none of these tests was run to its end in Verilator.

Results
~~~~~~~

The figures below come from the ``make coverage`` of one ``.ci/run`` on a
clean clone (two jobs, 3,771 s), which passed. They cover 211 runs of the
tests that are run under coverage, each with a data file, and every one of
those runs passed. They include ``top_rcfg_commit_reduced`` and
``top_rcfg_dump_cycle_reduced`` at the top level (Top-level tests, above),
and the 24 traffic tests in ``dv/tests/not_under_coverage.txt`` are left
out. All 56 cover points were hit, ``c_commit_on_dump`` three times.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - acq
     - 522 of 548 (95.3%)
     - 335 of 348 (96.3%)
   * - chan_sched
     - 528 of 530 (99.6%)
     - 290 of 294 (98.6%)
   * - code_gen
     - 399 of 401 (99.5%)
     - 348 of 354 (98.3%)
   * - common
     - 50 of 50 (100%)
     - 47 of 48 (97.9%)
   * - corr_engine
     - 325 of 325 (100%)
     - 132 of 132 (100%)
   * - dma
     - 181 of 183 (98.9%)
     - 142 of 144 (98.6%)
   * - loop_proc
     - 1,035 of 1,089 (95.0%)
     - 220 of 236 (93.2%)
   * - meas
     - 418 of 427 (97.9%)
     - 265 of 274 (96.7%)
   * - reconfig
     - 288 of 302 (95.4%)
     - 177 of 186 (95.2%)
   * - regs
     - 81 of 81 (100%)
     - 47 of 48 (97.9%)
   * - sample_in
     - 106 of 107 (99.1%)
     - 68 of 68 (100%)
   * - time
     - 92 of 93 (98.9%)
     - 56 of 56 (100%)
   * - top
     - 15 of 15 (100%)
     - none

Every unit meets the 90% target. The register block stood at 87.7% of
lines and 86.7% of branches in an earlier run, because seven of its missed
lines were the ``return`` arms of its address decode function. The function
now assigns its answer and returns once at the end, and its state machine's
default arm, which no state value reaches, is left out of the count. In the
loop processor 49 of the 54 missed lines are still ``return`` arms, in the
register read and legality functions of ``lfg_loop_cfg.sv`` and the length
functions of ``lfg_loop_pkg.sv``.

Five cover points had no hit in an earlier complete run. We ran their tests again on their
own with the two steps of ``make coverage`` (``python3 dv/run.py --coverage
TEST``, then ``python3 dv/coverage_report.py``), on the seeds of each
``test.cfg``, and every one of the five is now hit:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
     - Hits
     - Why the partial run missed it
   * - ``c_change_integ_2ms``
     - ``loop_bank_flip``
     - 2
     - No test changed a channel to 2 ms. ``loop_bank_flip`` now has a
       channel that does, twice
   * - ``c_epoch_1khz``
     - ``meas_grid_1khz``
     - 18 on each seed
     - Only ``meas_grid_1hz`` had measurement data
   * - ``c_epoch_1khz``
     - ``meas_stall_long``
     - 19
     - The same
   * - ``c_epoch_slots_full``
     - ``meas_stall_long``
     - 7
     - The same
   * - ``c_period_end_sec_flip_in_group``
     - ``code_gen_wrap_flip``
     - 57 and 59, equal to the testbench's own count of those windows
     - The engine tests reach it but fail in Verilator (below), and the
       other code generator benches send no code word with a plain window
   * - ``c_overrun``
     - ``chan_sched_overrun``
     - 1 on each seed
     - The point watched for a lag of 158, which the lag never holds

The loop processor's change points also counted wrong before. The checker's
copy of the configuration banks held bank 1 of channel c at 96 + c, while
the RAM holds it at 128 + c, so the points compared entries of the wrong
bank or channel. In ``loop_bank_flip`` a channel that flipped between equal
configurations counted a bandwidth and an integration change at every flip,
and the partial run's hits of these points cannot be trusted. With the copy
addressed as the RAM is, ``loop_bank_flip`` alone hits every loop change
point, and each count equals the changes in its stimulus: 13 bandwidth
changes, 4 order changes (two to order 1), 12 integration changes (four to 1
ms, one each to 4 and 10 ms and two to each of the others), 2 component
changes and 14 flips that change two or more of these.

The simulator does not report cover hits. To see the points in the engine
tests before they ran in Verilator, we ran ``engine_model`` on a copy of the
tree whose checkers print a line at each hit.
``c_period_end_sec_flip_in_group`` was hit 4, 6 and 6 times on seeds 1, 2
and 3.

One piece of code carries an exclusion comment: the default arm of the
register block's state machine (``lfg_regs.sv``), which no state value
reaches because the state register is reset and only assigned its named
states. The default arms of 16 other state machines are the same case and
are still counted as missed: ``lfg_acq_aid``, ``_ctrl``, ``_handover``,
``_issue``, ``_select``, ``_snapshot`` and ``_wipe``,
``lfg_code_gen_advance``, ``lfg_dma_plan`` and ``lfg_dma_ring``,
``lfg_meas_epoch``, ``_mul``, ``_seq`` and ``_slots``, ``lfg_reconfig_arm``
and ``lfg_sample_writer``.

Logic that no test reaches, apart from the two groups above, is listed
below. Each line can be found in ``build/coverage/uncovered.txt`` after a
run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Not reached
   * - acq
     - The abort of a search on a code fill error, and of a capture on time
       lost. A read of the snapshot tick's high word. Saturation of the
       drain's power below its floor and of a lane sum, and of the wipe
       below -4. A window whose first phase or count lies past the code.
       Results with no peak, and a record beat held off by the DMA
   * - chan_sched
     - A restore stamp for a channel that is not counting. A context read
       of a channel above the last. The prefetch slot wrap, and a negative
       lag read as zero
   * - code_gen
     - A register copy-forward read and a window's second pass that wait
       for the configuration RAM (``cfg_rd_gnt`` low), and the fill unit's
       completion with a response already valid (``chip.rsp_valid``)
   * - common
     - A RAM read past the depth of the array
   * - dma
     - The admission answer held (``adm_hold``), and the drop count taken
       from the merged sum (``apply_drops_q`` set)
   * - loop_proc
     - Saturation of the discriminator reciprocal, of the C/N0 estimate,
       of the lock counter and of a bit-sync histogram bin. A status query
       for a channel above the last
   * - meas
     - A seek error in a start or restore, time lost during a request, a
       record beat or a seek held off, a request for a channel above the
       last, and a ``SEQ_CMD`` write with strobe bit 0 clear
   * - reconfig
     - A halt while a decided rollback or a guard snapshot is with the
       sequencer (a case still planned, below), a guard snapshot cancelled
       while its request waits, and commit lengths of zero
   * - regs
     - A transfer whose access phase is not seen in the done state
   * - sample_in
     - The wrap of the ring slot counter
   * - time
     - The default arm of the register write decode

Every cover point was hit at least twice but one, ``c_commit_on_dump``,
which is listed in ``dv/tests/known_uncovered.txt``: only
``top_rcfg_dump_cycle`` aims at it, and that test is not run under
coverage. ``c_change_integ_2ms``, ``c_change_integ_10ms`` and ``c_overrun``
had no hit in an earlier run and are hit now, after the fixes to the loop
processor checker and the overrun point and the new channels of
``loop_bank_flip`` described above. The report fails on any other cover
point never hit and on a listed one that is absent from the data, and it
notes a listed point that is hit.

Some tests needed their testbench changed before they ran in Verilator. Each
changed test passes in the simulator as before.

* Verilator's default time unit was taken for the benches without a
  ``timescale``, so every clock ran at 2 ps. The builds now pass the
  simulator's default.
* Verilator commits two nonblocking writes of one signal, made by one
  process in one time step inside a loop, in the order of the statements
  rather than of execution. A request cleared at the end of one handshake
  and set again by the next in the same step was lost, which stopped
  ``loop_model_exact``, ``code_gen_reduced``, ``code_gen_regs``,
  ``meas_queue_full`` and every top-level test. The
  APB master, the code generator register and window benches and the
  measurement bench now end a taken request on the falling edge unless the
  next one began on the same rising edge, which the design sees cycle for
  cycle as before. The code generator model bench clears its request only
  where the port goes idle, and the loop replay bench waits a cycle between
  inits under Verilator only.
* A modport taken from an interface port and passed on to the code
  generator left the ready of its windows unseen by the bench, which
  stopped ``code_gen_model`` and every ``tb_engine`` test. The bench host
  now passes the interface whole.
* Verilator's ``$sscanf`` returns -1 for a line with fewer fields than its
  format, so the top-level bench ignored the optional strobe and mask of a
  script line. The bench now counts the fields itself.

Cases still planned
-------------------

These cases are written into the specification and have no test yet, or
only part of one.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
   * - Isolation under change with 1 and with 48 other channels on the
       engine
     - The same commit at both loads, the changed channel's records
       identical between the two

Formal proofs
-------------

The proofs run in SymbiYosys at four channels, each on a harness in
``dv/formal`` that drives the unit's inputs freely and keeps its own view of
what the specification allows. ``make formal`` runs every ``.sby`` file
there, two at a time (``FORMAL_JOBS``), and fails unless every task of every
file passes. The run times in the table come from one ``make formal`` on a
shared machine with a load average of 55 to 95 on 8 cores, which slowed
every run several times over (``corr_prompt.sby`` took 9 min against 40 s on
a quiet machine). In that run the cover task of ``chan_sched_commit.sby``
hit its 20-minute time-out with one cover reached, and passed in 17.8 min
when run again alone. The DMA proof, then set to 40 steps, had
passed 38 steps after 13.5 min when we stopped it. It is now bounded at 38,
so the whole target has not yet been run to its end at these settings.
The rows of ``corr_switch.sby`` and ``corr_setup.sby`` come from runs of sby
on those files alone at a load average of about 45, and ``make formal`` runs
the three tasks of ``corr_switch.sby`` at once. ``corr_prompt.sby`` passed
in 5.2 min in the same conditions.

An unbounded proof is complete and holds for runs of any length. Ours are
k-induction proofs, in which every property and invariant is assumed for k
steps in a row and proved for the step after. A bounded proof holds only
for runs up to the depth given, counted in steps from the first cycle. The
ring writer, the service bound, the epoch latch and stream, the scheduler
half of the bank switch, and the engine's choice of each sample's
configuration with the constants it chooses from are complete. The sample
FIFO, the DMA and the engine's prompt walk are bounded.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Engine
     - Depth
     - Result
     - Run time
   * - ``async_fifo.sby``
     - Asynchronous FIFO at depth 8 with free clocks of any ratio. Words
       are read in the order written and the FIFO never overflows, through
       resets of either side or both
     - abc bmc3
     - Bounded, 32 steps
     - Pass
     - 1.8 min
   * - ``sample_in_fifo.sby``
     - Ring writer behind the sample FIFOs: ring addresses, block
       boundaries and the tick of every word written
     - smtbmc yices, k-induction
     - Unbounded, k = 12
     - Pass
     - 6 s
   * - ``chan_sched_service.sby``
     - A channel is never in flight on both engines. A ready channel issues
       within N (67 + 2 N) cycles, with N channels on its engine, which is
       below the specification's N x 68 + 200 cycles
     - smtbmc yices, k-induction
     - Unbounded, k = 6
     - Pass
     - 4.5 min
   * - ``meas_latch.sby``, task ``latch``
     - An epoch is offered only when every expected channel has latched or
       halted, with the tick, index, channel mask and count of that epoch,
       and never twice. A latch and a halt of one channel in one cycle keep
       the latch
     - smtbmc yices, k-induction
     - Unbounded, k = 2. The epoch compare that the slots now register as
       a latch record arrives needs one more step than k = 1
     - Pass
     - Under 1 min on a quiet machine
   * - ``meas_latch.sby``, task ``stream``
     - The published unit streams the header and then one record per
       latched channel in ascending order, each record carrying the epoch
       index it was latched for
     - smtbmc bitwuzla, k-induction
     - Unbounded, k = 2
     - Pass
     - 3.6 min
   * - ``corr_switch.sby``
     - Correlator engine with its arithmetic cut out, over whole bursts
       back to back. Every sample takes the code word, spacing, BOC flag
       and boundary chips of its own bank from its own burst's slot, the
       dump sums exactly the samples on the old side of the prompt's
       compare with the period start, and the events carry the bank and
       code word of their sample
     - smtbmc bitwuzla, k-induction
     - Unbounded: task ``select`` k = 2, tasks ``taps`` and ``replica``
       k = 1 on the invariants that ``select`` proves
     - Pass
     - 6.4 min for the three tasks one after another (2.3, 2.2
       and 1.9 min)
   * - ``corr_setup.sby``
     - Setup stage of the correlator engine. Each bank's taps, lane offsets
       and group steps come from that bank's fields alone, and the lanes of
       the mixed group up to the switch lane from the old code word alone.
       The taps, the offset of lane 1 and the dump flag have their values
     - smtbmc bitwuzla, k-induction
     - Unbounded, k = 2
     - Pass
     - 0.7 min
   * - ``corr_prompt.sby``
     - Whole correlator engine across a bank switch, without a chip-rate
       change. Every sample's prompt is P(n), it takes the new bank exactly
       when it lies in the target period or later, and the switch dump sums
       exactly the samples before the period start
     - smtbmc yices, bmc
     - Bounded, 11 steps
     - Pass
     - 9 min
   * - ``chan_sched_commit.sby``, task ``prove``
     - Scheduler across the bursts of a commit. A burst issued while its
       channel's commit is armed and not complete carries the old bank and
       the switch to the new bank at p_t with its secondary index, and no
       other burst carries a switch. The active bank flips once per commit,
       in the cycle after the completing write-back, and otherwise only at a
       rollback's release or a start. From the switch dump on the channel is
       issued only to the new bank's engine, and it is never in flight on
       both engines. Every burst under the commit therefore ends before p_t
       in the old bank, carries the switch, or starts in p_t or later in the
       new bank
     - smtbmc yices, k-induction
     - Unbounded, k = 8
     - Pass
     - 8.9 min
   * - ``chan_sched_commit.sby``, task ``cover``
     - The same harness reaches a completed commit with its bank flip, and
       a channel issued to the new bank's engine after a switch dump that
       did not complete its commit
     - smtbmc yices, cover
     - 30 steps, reached at 26 and 29
     - Pass when run alone, time-out in the ``make formal`` run
     - 17.8 min alone
   * - ``dma_no_loss.sby``
     - DMA with all three rings. Every accepted unit is in flight,
       published or dropped, and counted once. A publish moves the write
       pointer over exactly the oldest unit after all its beats were
       written. No beat of a unit is written twice, and the AXI rules of
       at most 8 bursts outstanding, 16 beats a burst and no 4 KB crossing
       hold
     - abc bmc3
     - Bounded, 38 steps
     - Pass
     - 13.5 min
   * - ``dma_no_loss_cover.sby``
     - The same harness reaches a publish of the chosen unit, an error that
       drops two units and a burst split at the 4 KB page
     - smtbmc yices, cover
     - 40 steps
     - Pass
     - 2.3 min

The rule that a dump never mixes old and new configuration fields is proved
in two halves. The engine half (``corr_switch.sby`` with ``corr_setup.sby``)
takes a descriptor and shows without a bound that every sample of every
burst takes the code word, spacing, BOC flag and boundary chips of its own
bank, and that the dump sums the samples before the period start. That the
period start and the switch sample fall on one sample is proved for the
first groups of a burst only (``corr_prompt.sby``). The scheduler half
(``chan_sched_commit.sby``) shows, without a bound, that every descriptor of
a commit carries the bank and switch that make this come out right. The prefetch between the two is not in either
proof, and the checker compares its descriptors with the commit state in
every simulation.

Sample FIFO
~~~~~~~~~~~

The harness drives ``lfg_async_fifo`` at width 4 and depth 8 with both
clocks free, so the solver picks any interleaving of the two clocks' edges.
Reset lengths are counted in rounds. A round is an edge of the write clock,
then one of the read clock, then one of the write clock again, and a
periodic pair of clocks makes at least one round in two cycles of the
slower clock. The specification's 16 cycles therefore give 8 rounds, and
the harness assumes only 4 for each reset and for each interval between two
resets of one side. Counting the edges of each clock separately does not
work at a free ratio, because the solver then runs one clock for the whole
reset and the other after it, which stable clocks never do. With 2 rounds
the solver finds a read from an empty FIFO after the power-up reset, so the
limit matters.

The writer sends a running count, and a word read must be the next count
expected. While the read side is not live the expected count follows the
write count, which is how a reset drops the words still stored.

The proof is bounded at 32 steps. A clock needs two steps a cycle and a
round at least two, so 32 steps can hold the power-up reset, traffic, and a
second reset of either side at the shortest lengths. We tried three
unbounded runs with abc pdr: the running count with 8 rounds and with 4,
and a single marked word with 4 rounds. None had converged when we stopped
them after 12, 9 and 18 minutes. The invariant they would need relates the Gray pointers in every
stage of both synchronizers and the stored words through the reset
exchange.

DMA
~~~

The harness sets up all three rings through the register bus: ring 0 with
96 bytes at 0xfd0, across the page at 0x1000, and rings 1 and 2 at base
zero with 64 and 80 bytes. Producers and the AXI slave are free, the slave
answers only bursts whose data is complete, and each beat carries its ring
and a 4-bit unit tag. One unit is chosen freely at reset and its beats are
counted on the write data channel.

The proof is bounded at 38 cycles. The seven register writes take the
first 23, so rings 1 and 2 see only about 22 and 16 cycles of traffic. An
unbounded run with abc pdr proved 3 of the 24 assertions and no more in 13
minutes, and no k-induction was tried, as it would need invariants that tie
each ring's reservation, staging and unit queues to the flight queue and the
harness's own trackers.

Measurement unit
~~~~~~~~~~~~~~~~

The harness instantiates the epoch slots with four channels and all eight
slots. The grid is replaced by free reaches whose indices count up from zero
and free ticks, and every latch carries its epoch index as a tag in the
carrier cycle field. Indices and ticks are only copied and compared by the
slots, so we keep them to 5 and 4 significant bits. That limits each run to
31 epochs after a reset, in which the ring of slots wraps three times.
Resets are free after the first cycle. One
epoch W, one slot and one channel are chosen freely at every reset. Our view
of W follows the specification's rules for membership, latches, halts and
time lost, and the slot RAM model stores only the watched entry, so a record
read from the wrong slot or channel shows a wrong tag.

One thing is assumed of the inputs. A latch for an epoch never arrives in
the cycle in which the writer reaches the epoch tick, because it comes from
the burst that holds that tick. A latch and a halt of one channel in one
cycle are free in both tasks. The ``latch`` task shows that the latch is
kept, as the specification orders it, because our view counts the latch
ahead of the halt and the offered epoch must list exactly the channels in
our view.

Bank switch in the engine
~~~~~~~~~~~~~~~~~~~~~~~~~

Three proofs cover the engine half. ``corr_switch.sby`` shows without a
bound that every sample gets the configuration of its own bank, on the
engine with its arithmetic cut out. ``corr_setup.sby`` shows that the
per-burst constants this relies on are formed from the right descriptor
fields. ``corr_prompt.sby`` walks the prompt of the first samples of a burst
on the whole engine, bounded at 11 steps.

The ``corr_switch.sby`` harness drives one engine with free descriptors,
with no assumption on their fields, and resets free after the first cycle.
Its script cuts three parts of the datapath into free values that change in
every cycle: the setup stage's
constants, the code position of each sample entering stage 3, and the tap
positions entering stage 4. The carrier, wipe and adder trees drop out
because no check reads them. What stays is every part of the engine that
chooses a value for a sample: the two slots, the burst issue, the stage
tags, the bank flag of each sample, the lane set of each group, the spacing,
BOC and boundary chip selects, the dump split and the event fields. The cut
cannot hide a mix-up, because an adder has no select input and only combines
values that were already chosen for the same sample. Any choice of the wrong
bank, slot, group or lane shows up for some value of the free datapath, and
a free value covers whatever the real arithmetic makes.

The harness keeps its own copy of each accepted descriptor and of the
constants the setup stage writes for it, and follows every group through the
stages with its slot and group number. The bank of sample n is taken from
the index alone: new when the window is switched and n is at or after the
switch sample. For every sample of every burst it checks:

* the slot, tag and group of every stage, and that a slot keeps its
  descriptor and constants from accept to write-back;
* the code word: the lane offsets and the group step are the old word's
  before the group of the switch sample, the mixed ones in that group and
  the second word's after it, in a burst that makes the switch dump of a
  chip-rate change, and the old word's otherwise;
* the spacing: each tap's offset is the sample's own bank's;
* each tap's chip, boundary chip and BOC flag, for any tap position;
* the dump split: the first group with a sample past the period start
  dumps, its samples from there on and every later group go to the
  restarted sums, and the dump side follows the burst's dump flag;
* the bank, switch mark and chip-rate change of the dump event, and the bank
  and code word of the latch event.

The ``select`` task proves all but the two tap checks by k-induction at
k = 2, with the invariants that the stages hold consecutive groups of one
burst or the tail of one and the head of the next, a burst starts at least
one cycle after the last group of the one before, slots are written, started
and freed in turn, and the engine's slot, issue and stage registers equal
our own. The ``taps`` and ``replica`` tasks assume those properties, which
the ``select`` task has proved for every reachable state, and check each
tap's offset and each replica chip by induction at k = 1. Together with the
selection checks in one task the solver had no answer after 7 minutes,
because it must then prove two 33-bit adders equal whose inputs are only
shown equal by the invariants. In a copy of the engine with a planted fault
the proof no longer closes: with the old bank's BOC flag on the new bank's
samples the ``replica`` task fails, and with the old code word's group step
after the switch group the ``select`` task fails.

``corr_setup.sby`` drives three copies of the setup stage with free inputs.
The second copy gets other values for the old bank's code word and spacing,
the third for the new bank's. The proof shows that the old bank's lane
offsets and taps and the dump flag do not move when only the new bank's
fields move, that the new bank's offsets and taps do not move when only the
old bank's fields move, and that the lanes of the mixed group up to the
switch lane move at the old word alone. It also checks by value the taps
k x d x 2^16 of each spacing, the offset of lane 1 of each lane set, and the
dump flag, which is set when the prompt of the sample before the block lies
before the period start. The other multiples of the code words were checked
by value against sums worked out sample by sample, but the solver had no
answer for the first checked step after 2 minutes, because it must prove
adders of different shapes equal. The checker's ``a_sample_code_word`` checks every
lane offset and group step by value in every simulation.

One link is left to arithmetic. That the dump side, a compare of the prompt
with the period start, agrees with the bank flag rests on the prompt being
P(n) and on the switch sample being the first sample whose prompt reaches
the period start. ``corr_prompt.sby`` proves the prompt and this agreement
for the first three groups of a burst on the whole engine, with the switch
sample assumed as the code generator makes it, and without a chip-rate
change. Its depth of 11 steps takes a reset, the first group through every
stage, the second through the bank flag and the third through the prompt.
Each further step took the solver minutes. The engine checker asserts the
agreement (``a_bank_split``) and the switch sample (``a_switch_window``) in
every simulation, and the engine tests compare the prompt with the model.

The checker also asserts the per-sample properties of ``corr_switch.sby`` in
every simulation, against values it works out from the descriptor with real
arithmetic: the lane offsets and group step (``a_sample_code_word``), the tap
offsets of each sample's spacing (``a_sample_spacing``) and each replica
chip with its boundary chip and BOC flag (``a_sample_replica``). The cover
points ``c_rate_switch_mid_group`` and ``c_spacing_boc_switch_mid_group``
show that the engine tests reach a chip-rate change and a change of spacing
and BOC flag whose switch sample lies inside a group.

Channel scheduler
~~~~~~~~~~~~~~~~~

The harness holds the control fields and both round-robin pickers at four
channels, with the engine choice chosen freely at each reset and resets
free after the first cycle. Prefetch and engine are abstract: a burst takes
at most 64 cycles and a prefetch at most 51, either may end early, and the
engine always accepts a finished descriptor. The loop processor retires each
event within 4 cycles, and stamps, starts and releases are free.

The bound is built in three steps that are proved together. Each engine
makes its next pick within 66 cycles of its last issue, plus 2 cycles for
every pick cancelled because its channel had just halted for overrun, and a
channel cancels at most once in that time. Round robin lets at most the
other channels of the engine issue ahead of a waiting channel. A turn
therefore costs at most 67 cycles and 2 more per cancelled pick, and at four
channels on one engine a ready channel issues within 300 cycles, against
472 for the specification's bound. The prefetch limit matters, because a
prefetch longer than a burst would lengthen every turn.

Commits in the scheduler
~~~~~~~~~~~~~~~~~~~~~~~~

The harness holds the control fields, both pickers and the commit tracker
(switch tables, burst queues and switched flags) at four channels, with
resets free after the first cycle. The prefetch is cut down to what it takes
from the scheduler, the bank and the switch flag at the issue and the switch
table's answer in the next cycle. Each engine runs one burst and takes one
ahead, writes back in order, and the context write of a write-back lands in
the next cycle, which is the earliest the context RAM allows. The
reconfiguration unit is cut down to its pending, armed, guard window and
rollback flags as the link shows them, and the loop processor is the one of
the service proof. Each bank's engine choice is free at reset, and the
shadow bank's can change whenever the channel has no commit, guard window or
rollback.

We keep our own view of each commit and check the scheduler against it: the
bank active at acceptance, p_t and its secondary index from the arming, and
whether the switch dump and the completing write-back have been seen. The
completing write-back is found from the harness's own burst queue and p_t,
not from the commit tracker. The view ends at a halt, at a rollback hold and
at the first write-back after completion. Bursts issued between acceptance
and arming are shown to carry the old bank and no switch. That they end
before p_t is not proved here, as it follows from the arming rule that the
first assumption below states.

These assumptions are taken from the specification:

* The reconfiguration unit arms only a channel with a commit pending that
  stands at B_eff (``commit_parked``). p_t then lies 1 to 21 periods after
  the window base at B_eff, because p0 is one or two periods after that base
  and p_t at most 19 after p0.
* A rollback hold comes only in an open guard window, and its release only
  for a parked channel, since the sequencer writes the context first.
* The sequencer writes a start only into a parked channel, releases only
  holds of its own stamps, and sends no stamp or start for a channel whose
  rollback it is serving.
* Within a commit a burst moves the window base on by at most 3 periods.
  The engine marks the switch dump only in a burst that carries the switch,
  once per commit, in a burst that starts before p_t and whose next base is
  p_t - 1 or later. The first burst whose next base reaches p_t holds it if
  no earlier burst did. This is what the engine half guarantees, seen from
  the write-back.

Some paths are tied off. The sequencer's context lock, band lost, lock lost
and cause clears are held low, and a restore's context write is not
modelled, so the window base moves only by write-backs. Restores of a channel
with a commit pending are refused anyway, and the view ends before a
rollback writes its context. Time lost, stops, stamps, releases, commits,
guarded commits and their refusals are free.

The induction closes at k = 8 with invariants that tie the abstract bursts
to the in-flight flags, event counts and commit tracker queues, the switch
tables to the armed targets, and every burst's fields to our view of its
commit. The cover task makes sure the assumptions leave the interesting
cases reachable. The checker asserts the same properties in every
simulation: the switch fields of each descriptor against the arming, a
burst with the switch starting before p_t, the first burst after completion
starting in p_t or later without the switch, the bank flips, and the engine
of every issue of an armed channel against the bank registers.

CPU time of CI
--------------

``make check`` runs the proofs, the coverage builds and runs, the simulator
runs, the planted faults, lint and elaboration side by side under one make
jobserver with one slot per core (``CHECK_JOBS``, by default what ``nproc``
gives, so ``taskset`` lowers it). Every runner takes a slot for each job it
starts and gives it back at the end, so the check never runs more jobs at
once than there are cores, on two cores as on eight. Two kinds of job use a
little more than their core for part of their time: a coverage build runs
two compilers, and the simulator compiles in a second thread while a run
reaches code that no earlier run of its build had reached. Each runner starts
its longest jobs first: the proof tasks named in ``FORMAL_FIRST``, the
simulator and coverage runs by their test timeouts with the coverage builds
ahead of their runs, and the planted faults of a test as soon as that test
has passed unmutated. The one exception is the first simulator run of each
build, which is its cheapest and goes ahead of the rest (below).

The simulator runs with one thread for its build and one for the run
(``SIM_THREADS`` in ``tools/tools.mk``). By default it starts a thread per
core for each, which cost twice the CPU time on a unit run with its build
ready (below). Runs of one top module and file list share one build. The
simulator keys its cache by the command line, so the runner hands every run
of a build the same file list in ``build/sim-cache/lists``, and the cheapest
run of each build goes first, so that the others find the build ready. The
cache checks the contents of every source, and an edited file is always
rebuilt. The compiled code in the cache grows as runs of other tests reach
more of the design, and ``chan_sched_throughput`` took 39 s in ``make test``
as a later test of its build, against 11.5 s for a second run of its own, so
sharing saves the build itself but not all of the compiling. A planted
fault is applied to its own copy of the tree and cannot share the unmutated
build, but the seeds of one fault share one.

Every job writes its CPU time into ``build/cpu/jobs.tsv``, as user plus
system seconds over the job and all the processes it waited for (``wait4``).
``make check`` ends with the total over all its processes, the time by
class and the ten largest jobs, and ``python3 dv/jobs.py report`` prints the
same for the ledger as it stands. A job cut at its time-out reports what its
processes had used up to the cut, and a job whose time could not be read is
listed as ``CPU NOT READ``, never as zero. CPU time depends far less on the
load of the machine than wall time, so the figures below can be compared
between runs. Most of them were taken on a machine at a load of 30 to 50 on
8 cores.

The requirements aim at half an hour for CI on 8 cores, and CI has 120
minutes on a runner that may have only two cores. We hold ``.ci/run`` to 35
minutes on 8 cores and 100 minutes on two (``taskset -c 0,1``) on a clean
clone, with room left for the tests of a third band. Two cores run the check
at about two CPU seconds per second, so 100 minutes allow about 3.3
CPU-hours.

CI and release lists
~~~~~~~~~~~~~~~~~~~~

Every test folder under ``dv/tests`` is in exactly one of two lists.
``dv/tests/ci_tests.txt`` holds the tests of ``make test`` and ``make
coverage``, and ``dv/tests/release_tests.txt`` holds those of ``make
release-regression``, each with its reason. A run of a whole list first
checks both lists, and it fails, naming the test, on a folder that is in
neither list or in both, on a listed name without a folder, on a CI test
without a ``test.cfg`` and on a test of ``not_under_coverage.txt`` that is not
in the CI list. A new test therefore fails the check until it is put in one
list. ``make mutants`` fails a planted fault whose test is not in the CI
list.

``make release-regression`` runs every test of the release list in full,
each from its ``long.cfg`` where it has one, and then prints the lines of
the runs that measure a target (engine busy, isolation, snapshot records,
acquisition speed, gain ports and C/N0). It is run at every release closure
on a clean clone, after ``make pnr``, because the five gate-level tests read
the routed netlist and fail without it. Its results go into the README with
the release. The targets that run a few of these tests (``make throughput``,
``make isolation`` and the others) stay as they were.

The release list holds the long runs that were already outside CI (the
96-channel runs, release 1.0's forms, the handover then narrowing pair, the
gate-level runs and ``loop_cn0_width``) and six top-level tests that moved
there from CI for their run time. Each of the six keeps its checks in CI
through other tests. None of them ran under coverage or is the test of a
planted fault, so the coverage figures and ``make mutants`` do not change.
The CPU times are of one run each with ``python3 dv/run.py -j 2 NAMES``,
preparation and comparison included, on a machine at a load of about 20 on
8 cores. ``top_handover`` was stopped before its end there, and its figure
is from the two-core run of release 1.1 (Two cores, below), which took
368 s for ``top_axi_stress`` against 441 s here.

.. list-table::
   :header-rows: 1

   * - Test
     - CPU s
     - Where its checks stay in CI
   * - ``top_iso_small``
     - 454
     - Its bandwidth, order and integration commits are among those of
       ``top_iso_modes``
   * - ``top_handover``
     - 341
     - The handover in ``acq_handover`` and ``meas_handover``, the full
       search at the top level in ``top_acq_smoke`` and ``top_acq_speed``
   * - ``top_axi_stress``
     - 441
     - The 5 ms stall and the error response in ``dma_stall_5ms``,
       ``meas_stall_5ms`` and ``dma_error``
   * - ``top_agc_step``
     - 221
     - ``top_agc_step_45`` makes the same level steps with the same
       settling checks, under 45 dB-Hz channels
   * - ``top_rcfg_dump_cycle``
     - 241
     - ``top_rcfg_dump_cycle_reduced`` places commits on the write-back
       cycle of the dump burst
   * - ``top_width_switch_45``
     - 208
     - ``top_width_switch`` makes the same width switches, and
       ``top_agc_step_45`` holds 45 dB-Hz lock through level steps

Many top-level tests were moved to the reduced size or shortened in
release 1.1, and the spans we read have little slack left. The prepare
script of ``top_snap_restore`` refuses fewer than its 24 epochs, which run
600 blocks past the second restore. ``top_width_switch`` ends about one
epoch later than its own check of four epochs after the second switch
requires, about 4% of its span, which we did not cut.
``top_rcfg_dump_cycle_reduced`` runs five epochs with two commits on each
of two channels, and the first commit of a channel cannot land on the
write-back cycle. Tests of
one bench and size already share one simulator build and one coverage
build. The exception is ``top_tick_wrap``, whose tick counter starts near
the wrap by a define, because its reset value is a parameter of the RTL.

Before a test under coverage leaves the CI list, ``python3
dv/coverage_report.py --without NAME --sole`` after a ``make coverage``
gives the figures without that test's data and names the cover points that
one test alone hits.

The coverage build of the full-size top-level bench served only the three
register tests at that size (``regs_header_top``, ``top_regs_smoke`` and
``top_regs_windows``), which make register accesses and nothing else. We ran
``make coverage JOBS=2`` on this tree, and it passed with 254 runs in 3,694 s
of wall clock and 7,393 CPU seconds at a load of about 20. The full-size
build took 706 CPU seconds of that and the three tests' runs 15 s. Without
their data every unit still meets 90% of lines and branches and every cover
point is hit, and the only change is one branch of ``lfg_meas_regs.sv``
(line 239) that no other test takes, so meas goes from 265 to 264 of its
274 branches (96.4%). The three tests therefore stay in CI in the simulator
and leave coverage (``not_under_coverage.txt``). The same run names the
tests that alone hit a cover point: ``chan_sched_commit``, ``code_gen_fill``,
``dma_error``, ``engine_two_bit_sat``, ``gain_burst``, ``loop_bank_flip``,
``meas_grid_1hz``, ``meas_stall_long``, ``sample_in_wrap`` and
``top_rcfg_dump_cycle_reduced``, which must stay in CI under coverage.

Before and after
~~~~~~~~~~~~~~~~

Each pair below is the same run of the same test on this tree, before with
the simulator's default threads and no cache, after with the settings of
``make test``.

.. list-table::
   :header-rows: 1

   * - Run
     - Before (CPU s)
     - After (CPU s)
   * - ``chan_sched_throughput``, one unit run
     - 42.7
     - 38.6 as the first run of its build, 11.5 with the build ready
       (23.1 with the default threads and the build ready)
   * - ``sample_in_stream``, three seeds with the runner
     - 3.6
     - 1.7
   * - ``top_rcfg_commit_reduced``, preparation and run
     - 37.0
     - 24.9
   * - ``top_rcfg_dump_cycle_reduced``, the run alone
     - 69.5
     - 59.4

The unit runs gain most, because their builds are large against their
runs. A long top-level run gains much less, because its cost is mostly the
simulation itself.

By class
~~~~~~~~

``make check`` on a clean clone of the merged tree, as ``.ci/run`` runs it
on 8 cores, took 1,768 s of wall clock and 10,826 CPU seconds (3.01 hours)
over all its processes, of which 10,761 s were reported by its 1,055 jobs
and 65 s were spent in make and the runners outside any job.

.. list-table::
   :header-rows: 1

   * - Class
     - Jobs
     - CPU s
     - Share
   * - Coverage (``make coverage``)
     - 349
     - 5,538
     - 51.5%
   * - Simulator runs (``make test``)
     - 402
     - 4,327
     - 40.2%
   * - Planted faults (``make mutants``)
     - 286
     - 453
     - 4.2%
   * - Proofs (``make formal``)
     - 15
     - 383
     - 3.6%
   * - Model tests (pytest)
     - 1
     - 40
     - 0.4%
   * - Lint
     - 1
     - 17
     - 0.2%
   * - Elaboration
     - 1
     - 2
     - 0.0%

.. list-table::
   :header-rows: 1

   * - Ten largest jobs
     - Class
     - CPU s
   * - Build of ``lfg_tb_top``, reduced
     - coverage
     - 451
   * - Build of ``lfg_tb_top``, full size
     - coverage
     - 449
   * - ``top_rcfg_dump_cycle_reduced``, run ``with``
     - coverage
     - 442
   * - Build of ``lfg_tb_chan_sched``, reduced
     - coverage
     - 404
   * - ``top_handover``
     - test
     - 395
   * - ``top_axi_stress``
     - test
     - 364
   * - Build of ``lfg_tb_chan_sched``, full size
     - coverage
     - 281
   * - ``chan_sched_commit.cover``
     - formal
     - 194
   * - ``chan_sched_commit_len`` seed 2
     - coverage
     - 166
   * - ``chan_sched_throughput``
     - coverage
     - 163

The total was within 0.3% of the 3 CPU-hours we then aimed at, with the
two-bit tests included. A second run of the whole check, made while a full-size synthesis
ran on two more threads of the same machine, took 16,658 CPU seconds (4.63
hours) for the same 1,055 jobs, so CPU time on a shared machine also grows
with the load, by more than half here. Before the top-level tests moved to the reduced size and the
runners were changed, the same check was projected at 4.2 to 5.1 CPU-hours
from the figures measured class by class.

Coverage builds
~~~~~~~~~~~~~~~

Verilator turns a bench's initial blocks, with every task they call inlined,
into one coroutine in the generated C++. In the scheduler's bench that
coroutine is 175,000 lines long, and at ``-Os`` the compiler spent most of
the build on the one file that holds it. The runner therefore lets Verilator
write the C++ first and then runs its make itself. A file with a coroutine
over 20,000 lines is taken out of its compile group and compiled at ``-O0``
without the precompiled header, which was built at ``-Os`` and is refused at
any other level. We do this only where such files hold at least a third of
the bench's fast code, because the same files hold the eval functions that
run on every time step. That is true of 11 of the 34 builds (the scheduler,
measurement, register, sample-input, time and engine smoke benches and the
code generator's switch bench, at the sizes they are built), and not of the
top-level bench, where the coroutine is about a tenth of the code. The runs
wrote the same coverage data, byte for byte, as before.

The figures below are builds and runs of ``make coverage``, taken one bench
at a time with the runner's own build step after the change and the earlier
build command before it. The full-size pairs were built and run side by side
on the same machine.

.. list-table::
   :header-rows: 1

   * - Job
     - Before (CPU s)
     - After (CPU s)
   * - Build of ``lfg_tb_chan_sched``, full size
     - 374.5
     - 132.3
   * - ``chan_sched_throughput`` on that build
     - 153.8
     - 153.3
   * - ``chan_sched_commit_len`` seed 2 on that build
     - 161.1
     - 172.7
   * - Build of ``lfg_tb_meas``, full size
     - 119.8
     - 64.8
   * - The 36 runs of that build in ``make coverage``
     - 9.8
     - 16.0
   * - Build of ``lfg_tb_chan_sched``, reduced
     - 509.2
     - 162.9 for the compile alone, 148.1 later by the runner
   * - ``chan_sched_reduced`` and ``chan_sched_guard_reduced``
     - 33.9
     - 34.0
   * - Build of ``lfg_tb_meas``, reduced
     - 106.7
     - 47.5
   * - ``meas_grid_1hz`` on that build
     - 54.5
     - 74.6

The reduced scheduler build after the change was first compiled by hand from
the C++ of the build before it, a few minutes later, so that figure leaves
out Verilator's own run, which took another 12.4 s for this bench. The
reduced pairs were taken one after the other, and the later runner build of
the scheduler also took the shared runtime library described below. The measurement bench's runs
are slower, since its stimulus does run in the coroutine. At full size its
36 runs took 6.2 s more and the build saved 55 s, and at the reduced size its
one run took 20 s more and the build saved 59 s. The two pairs of scheduler runs differ by 7% and 0%, and
we have not measured the rest of that bench's 42 runs.

Every build used to compile Verilator's runtime library (``verilated.cpp``
and four more files) for itself, with the same commands each time. The first
build of a ``make coverage`` run now compiles it and leaves a copy in
``build/coverage/bin``, keyed by those commands, and the other builds take
the copy. The five objects took 14.8 s to compile for the reduced scheduler
bench. The register bench then built in 35.2 s with the copy, against
45.7 s in an earlier run in which it compiled the library itself, and the
time bench, built beside it, compiled the library in 43.7 s. Over the 34
builds we project a saving of 33 times the 10 to 15 s that the library
takes.

Together the two changes are projected, not measured, to take 1,050 to
1,450 CPU seconds off the 10,826 s of the check above, which would bring it
to 2.6 to 2.7 CPU-hours. The range scales the measured ratios to that run's
build figures, counts the five builds we did not pair at 40 to 65 s each,
net of slower runs, and allows up to 7% slower runs on the scheduler bench.
The run on two cores below measured the check with them.

We tried three other settings and kept none of them.

.. list-table::
   :header-rows: 1

   * - Setting
     - Measured
     - Why it was not kept
   * - ``OPT_FAST=-O0`` on every bench
     - The loop processor's bench built in 56 s instead of 156 s, and its
       run took 7.6 s instead of 1.0 s
     - Benches with many runs lose what the build gains
   * - ``OPT_FAST=-O1`` and ``OPT_GLOBAL=-O1``
     - Reduced scheduler build 436 s against 509 s, its two runs 35.7 s
       against 33.9 s
     - It saved less than ``-O0`` on the one file, and the runs were slower
   * - ``-O0`` on the long coroutine of the reduced top-level bench
     - Build 705 s for the compile alone against 774 s with Verilator's
       own run, ``top_rcfg_dump_cycle_reduced`` 540 s against 459 s,
       ``top_rcfg_commit_reduced`` 112 s against 118 s
     - The file also holds the bench's eval functions, and the build saved
       less than one slower run could cost

Two cores
~~~~~~~~~

``.ci/run`` ran once on a clean clone of the release 1.1 tree under
``taskset -c 0,1``, with nothing else running on the machine, and passed in
5,875 s (97.9 minutes) of wall clock, against the 110 minutes it is allowed
on two cores. ``make check`` took 11,679 CPU seconds (3.24 hours), of which
11,584 s were reported by its 1,083 jobs:

.. list-table::
   :header-rows: 1

   * - Class
     - Jobs
     - CPU s, two cores
     - CPU s, eight cores before
   * - Simulator runs (``make test``)
     - 427
     - 5,288
     - 4,327
   * - Coverage (``make coverage``)
     - 352
     - 4,962
     - 5,538
   * - Planted faults (``make mutants``)
     - 286
     - 690
     - 453
   * - Proofs (``make formal``)
     - 15
     - 560
     - 383
   * - Model tests (pytest)
     - 1
     - 60
     - 40
   * - Lint and elaboration
     - 2
     - 25
     - 19

The check took 8% more than the 3 CPU-hours we then aimed at, after 3.01
hours in the run before. Two things moved the figure. The tree now holds
the 45 dB-Hz lock tests, the two-bit tests of engine-moving commits, width
writes beside commits, band 1 limits, resets while a gain word crosses and
the RTL twin of the two-bit gate run, about 600 CPU seconds in the
simulator alone. The machine also ran unchanged work slower: the proofs,
whose tasks did not change, took 46% more CPU time, the model tests 50% more
and the longest proof task 276 s against 194 s. Coverage, where the two
runner changes above apply, fell by 10% in spite of that, from 5,538 s to
4,962 s, with one more run. The largest jobs were the coverage builds of
the top-level bench (668 s reduced and 444 s at full size), the coverage
run of ``top_rcfg_dump_cycle_reduced`` (397 s), ``top_axi_stress`` (368 s)
and ``top_handover`` (341 s) in the simulator, and the scheduler commit
proof's cover task (276 s).

After the lists
~~~~~~~~~~~~~~~

We have not run ``make check`` or ``.ci/run`` on the tree with the release
regression list, so the figures below are an estimate. They start from the
two-core run of release 1.1 above and take off the six tests that left CI,
at their CPU times in the table of CI and release lists, and the full-size
coverage build with the three runs on it, at 444 s and 15 s. The lower
saving of the simulator runs scales the five tests measured here by
368/441, the ratio of the two measurements of ``top_axi_stress``, to allow
for the heavier load of our machine.

.. list-table::
   :header-rows: 1

   * - Class
     - Release 1.1, two cores (CPU s)
     - Estimate (CPU s)
   * - Simulator runs (``make test``)
     - 5,288
     - 3,380 to 3,640
   * - Coverage (``make coverage``)
     - 4,962
     - 4,500
   * - Planted faults, proofs, model tests, lint and elaboration
     - 1,335
     - 1,335
   * - Make and the runners outside any job
     - 95
     - 95
   * - Total
     - 11,679 (3.24 h)
     - 9,310 to 9,570 (2.59 to 2.66 h)

Release 1.1 took 5,875 s of wall clock on two cores for its 11,679 CPU
seconds, and an earlier tree took 1,768 s on 8 cores for 10,826. At those
ratios the estimate comes to 78 to 80 minutes on two cores and about 26
minutes on 8 cores, which leaves 20 minutes on two cores, about 2,400 CPU
seconds, for the tests of a third band. The longest chain of jobs on 8
cores is the coverage build of the reduced top-level bench and then the
coverage run of ``top_rcfg_dump_cycle_reduced``, 668 s and 397 s in the
two-core run, well inside that. The coverage run on this tree took 49% more
CPU time than the same class in the two-core run (7,393 s against 4,962 s,
the reduced top-level build 1,212 s against 668 s) on a machine at a load
of about 20, so on a loaded runner the check will take longer than the
estimate.

This tree
~~~~~~~~~

``.ci/run`` ran on two clean clones of commit fe332eb, one after the other,
with nothing else running on the machine. Both passed.

.. list-table::
   :header-rows: 1

   * - Class
     - Jobs
     - CPU s, 8 cores
     - CPU s, two cores
   * - Simulator runs (``make test``)
     - 440
     - 3,566
     - 4,377
   * - Coverage (``make coverage``)
     - 367
     - 3,966
     - 4,029
   * - Planted faults (``make mutants``)
     - 319
     - 530
     - 505
   * - Proofs (``make formal``)
     - 15
     - 391
     - 453
   * - Model tests (pytest)
     - 1
     - 153
     - 96
   * - Lint and elaboration
     - 2
     - 18
     - 17
   * - Total, with make and the runners
     - 1,144
     - 8,691 (2.41 h)
     - 9,547 (2.65 h)
   * - Wall clock
     -
     - 1,126 s (18.8 minutes)
     - 4,808 s (80.1 minutes)

The check came in at the estimate above, and the 20,082 CPU seconds of
the run before were taken beside other work. The largest jobs on 8 cores
were the coverage build of the reduced top-level bench (480 s) and the
coverage run of ``top_rcfg_dump_cycle_reduced`` (382 s). The top-level
C/N0 length test runs in the simulator only (127 s), because its 14.5
million cycles would take about 54 minutes under coverage.

# Llanfyllin-GNSS

Llanfyllin-GNSS is a dual-band, 96-channel GNSS baseband IP block in
SystemVerilog for ASAP7, with a 450 MHz core clock and a 40.92 MHz sample
clock. It takes one-bit or two-bit complex samples from an L1/E1 and an
L5/E5a front end and closes a gain-control loop through each front end,
tracks channels on two time-shared correlator engines with a shared loop
processor, and writes carrier-phase observables of every channel, latched on
one common sample tick, into memory rings over AXI4. Software controls it
over APB4.

```
   L1 i/q sign and magnitude, L5 i/q (smp_clk)               APB4
        |        ^ l1_gain, l5_gain                             |
  lfg_sample_in: packers, async FIFOs, 2 ms rings, tick,   lfg_regs, interrupts
                 width mode, gain loops
        |                      |
        |                 lfg_acq: snapshot, wipe, 1,024-lane array, peaks
        |                                                 ^ code fill
  lfg_chan_sched: 96 contexts, lag counters, prefetch <--> lfg_code_gen: LFSR
        |            ^      ^                                   and memory codes
        |            |    lfg_reconfig: commits, guard slots, rollback
  lfg_corr_engine x2 | loop words
        |  events    |
  lfg_loop_proc: CORDIC PLL/FLL/DLL, lock, C/N0, bit sync
        |  latches
  lfg_meas: epochs, slots, snapshot and restore    lfg_time: PPS in/out
            sequencer
        |  epochs
  lfg_dma: three rings --> AXI4 128-bit master
```

## Features

These work and are tested (see `doc/verification.rst`):

- Two complex sample ports with sign and magnitude bits, asynchronous FIFOs
  into the core clock, 2 ms sample rings of 256-bit words and a 48-bit
  receiver time that wraps without effect.
- One-bit or two-bit samples per band, switched by a width mode whose writes
  are stamped with a block like commits. The engines weight a sample by 3
  when its magnitude bit is set, with 9-bit products, 12-bit group sums and
  24-bit accumulators that saturate, and each channel's C/N0 window restarts
  after a width switch. A one-bit band's records do not depend on the
  magnitude inputs.
- A gain loop per band that counts the set magnitude bits over windows of
  2^N words and drives an 8-bit gain word output, in manual, automatic or
  frozen mode. Each word reaches its port at exactly the tick that the core
  stamped on it, so records depend only on ticks and register writes.
- Two correlator engines at eight samples per cycle, a carrier wipe with 32
  phases and a dither of one bin, five taps with spacing from 0.05 to 0.5
  chip, BPSK 1.023, BOC(1,1) and BPSK 10.23, dumps at each channel's own code
  period, split exactly at the dump sample.
- Codes from two programmable LFSRs (Fibonacci or Galois, degree up to 14,
  with reset lengths) or from a 256 Kbit code RAM, secondary codes up to 100
  bits.
- A loop processor with a 16-iteration CORDIC (Costas or PLL), FLL assist,
  PLL of order one to three, carrier-aided DLL, lock indicators with reset
  levels that hold lock on the weakest supported signal, slip count, a moments
  C/N0 estimate formed from the exact variance of the prompt power, and bit
  sync.
- Epochs at 1 Hz to 1 kHz with every channel latched on one tick, eight epoch
  slots, whole epochs written to memory or dropped and counted.
- Starting or restoring a channel from a state image that software writes or
  a snapshot recorded, loop state included, propagated to the block where it
  takes effect.
- Snapshots of a tracking channel at a stamped block, written to the
  snapshot ring as whole records or dropped and counted under backpressure.
- Changing a tracking channel: commits of a shadow bank at the target period
  (loop bandwidth and order, integration time, signal mode, code and chip
  rate, engine), with no effect on any other channel's records, and guarded
  commits that watch phase lock and roll back in hardware. A guard snapshot
  can also go to the snapshot ring, and one that fails aborts its commit.
- A DMA with three rings, bursts of up to 16 beats and eight outstanding,
  that publishes only whole units, stops cleanly on an error response and
  abandons its bursts cleanly on a core reset, with the memory side reset
  alongside.
- PPS input stamping and a scheduled PPS output with a signed offset.
- Acquisition: a two-band snapshot, carrier wipe, decimation, a 1,024-lane
  correlator array with noncoherent accumulation and the top three peaks,
  with the code buffer filled by the code generator, aiding from the other
  band and handover of a peak into a tracking channel.

The design is explained in `doc/design.rst`. Everything seen at the ports
and registers, with the arithmetic a bit-exact model needs, is in
`doc/interface.rst`. The C register header is `include/lfg_regs.h`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make check
```

It runs the proofs, coverage, the simulator runs, the planted faults, lint
and elaboration side by side under one make jobserver with one slot per core
(`CHECK_JOBS`, by default what `nproc` gives), and fails if any of them
fails. It ends with the CPU time of the whole check, by class and of the ten
largest jobs (`doc/verification.rst`, CPU time of CI). Every test folder is
in exactly one of two lists: `dv/tests/ci_tests.txt`, run by the check, and
`dv/tests/release_tests.txt`, run in full by `make release-regression` at a
release closure. A test in neither list, or in both, fails the check. On a
clean clone of this tree (fe332eb), with nothing else running, `.ci/run`
passed in 18.8 minutes (1,126 s of wall clock) and 8,691 CPU seconds (2.41
hours) on 8 cores, and in 80.1 minutes (4,808 s) and 9,547 CPU seconds
(2.65 hours) on two (`taskset -c 0,1`), against the 120 minutes CI has.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds |
| `make test` | Every self-checking test of `dv/tests/ci_tests.txt` in the simulator, and the model's own tests |
| `make release-regression` | Every test of `dv/tests/release_tests.txt` in full, with the figures of the runs that measure a target, at each release closure on a clean clone after `make pnr` (outside CI) |
| `make elab` | Synthesis reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs in `dv/formal`, one job per task, the longest first |
| `make mutants` | Each planted fault of `dv/mutants/mutants.tsv` (deliberate test bugs) applied to a copy of the tree and run against its test; `python3 dv/mutants/run.py --find-cheaper ID` tries a row against cheaper tests |
| `make coverage` | The suite in Verilator with line, branch and cover-point counts per unit, failing on a unit under 90% of lines or branches and on a cover point never hit |
| `make throughput` | The 96-channel, 20 ms throughput runs, on one-bit samples and in two-bit mode with the gain loops automatic (outside CI) |
| `make throughput-fast` | The same with every channel at 10.23 Mchip/s (outside CI) |
| `make ordering-full` | The ordering scenario at 96 channels (outside CI) |
| `make accuracy` | The carrier-phase accuracy runs, the loop processor's (also part of `make test`) and the one through the engine arithmetic on one-bit and on two-bit samples on seeds 1, 2 and 3, then the C/N0 of one signal in both widths against the float model (`loop_cn0_width`, and `loop_cn0_width_20ms` with 20 ms integrations) |
| `make agc` | The gain loop's +6 dB and -6 dB steps at the default settings, with the settling time and final magnitude fraction of each band, alone and with 45 dB-Hz channels holding phase lock (`top_agc_step_45` also part of `make test`, `top_agc_step` in the release regression) |
| `make acq-speed` | The full 1,023-chip search at the top level, alone and with a channel start's code seek in progress at the code fill (the second outside `make test`) |
| `make isolation` | Isolation under change at 96 channels, on one-bit samples and in two-bit mode with the gain loops automatic (outside CI) |
| `make first-release-forms` | Release 1.0's form of six top-level tests that were later moved to the reduced size or shortened, at full size with both bands one-bit (outside CI) |
| `make handover-narrow` | A search, a handover onto wide loops, pull-in and a guarded commit that narrows them, on L1/E1 and on an aided L5/E5a pilot, at full size (outside CI) |
| `make synth` | Full-size synthesis with timing at the slow corner |
| `make synth-reduced` | The reduced build's synthesis, for its figures and for layout |
| `make synth-units` | Cells, registers and macro area by unit at both sizes |
| `make synth-unit UNIT=acq` | One unit synthesized on its own at full size |
| `make pnr` | The reduced build through synthesis, placement, clock tree, routing and the equivalence check, with the sign-off figures (outside CI) |
| `make synth-pnr`, `make layout`, `make layout-report`, `make equivalence` | The steps of `make pnr` one at a time. The reduced build is synthesized as eleven units, each alone with its own stages and border budgets, and the glue, then assembled, so that the equivalence check proves each unit netlist that the layout takes |
| `make pnr-full` | The same flow once on the full build (outside CI) |
| `make gate` | The routed reduced netlist in the top-level testbench from unknown values (outside CI) |

The tools used for each step, with their versions, are listed in
`tools/README.rst`. Python 3 with NumPy and pytest is needed for the model
and the sample generator.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `lfg_full.f` and `lfg_reduced.f` |
| `dv/model/` | Bit-exact Python transaction model and the floating-point loop model |
| `dv/gen/` | NumPy sample generator, one-bit files and multi-bit level files |
| `dv/tb/`, `dv/tests/` | Testbench parts and tests |
| `dv/formal/` | Proof harnesses |
| `dv/mutants/` | Planted-fault table and runner |
| `doc/` | Design, interface specification, review and verification notes |
| `syn/` | Constraints, synthesis notes and the cell count by unit |
| `syn/pnr/` | Layout settings, constraints and the sign-off report |
| `tools/` | Tool-specific make include and synthesis script |

## Release 1.0

Release 1.0 is commit 7e3377a of `main`, tagged `v1.0`. It holds every unit
and feature listed above, in RTL and tested at the top level against the
transaction model, and the ID register reads version 1.0. Its reduced
build passes every step of `make pnr`:
the netlist assembled from units synthesized alone was routed with no DRC
violation and no negative setup slack at WC or hold slack at BC, and the
equivalence chain from the routed netlist to the RTL is closed, with every
one of the twelve unit instances, the glue and the routing proved. The full
build meets 450 MHz by the synthesis estimate.

Since the release before, the paths that missed the clock were
re-pipelined in most units, a guard snapshot that fails aborts its commit,
and the layout, equivalence, gate-level and coverage targets are new.
Coverage now runs in CI, the cover point of a commit on a dump cycle is
hit by a reduced top-level test, band lost as a halt of a pending commit is
tested at the scheduler bench, the engine's half of the proof that no dump
mixes configurations is unbounded on an abstraction of its selection
logic, and the code generator's fill path carries checker assertions and
planted faults. Release 1.0's runs outside CI were made on the released
RTL, in a tree that differed from the release only in comments, checker
modules and benches.

Release 1.0 does not close every check. The full build's layout was
stopped in the clock tree step, coverage still leaves out 24 top-level
traffic tests, two proofs and one engine proof stay bounded, and CI with
coverage took longer than its 60-minute aim. Two faults were found in 1.0
after the layout and are fixed after the tag: a commit whose bit
start lies a few periods ahead of its first period was armed four periods
late where the period count wraps, and the scheduler's checker flagged a
burst that was issued before a halt and kept its switch. On the release
their two tests are listed as known failures. Release 1.1 carries both
fixes and has been through `make pnr`.

## Release 1.1

Release 1.1 is tagged `v1.1` on `main`. It adds two-bit samples with a
gain-control output, the first of the requirements' later features, in
every unit it touches (sample input, engines, scheduler, loop processor,
registers and the top level), and the ID register and the C header read
version 1.1. Its reduced build passes every step of `make pnr` in one call
on a clean clone: the assembled netlist routes with no DRC violation and no
negative setup slack at WC or hold slack at BC, and the equivalence chain
from the routed netlist to the RTL is closed. `make gate` runs the routed
netlist, a two-bit run with both gain loops among its scenarios.

New in release 1.1:

- Magnitude inputs and 8-bit gain outputs at the top, 256-bit sample words
  and rings of 1,280 x 256 per band, and a width mode per band stamped at a
  block, with the 799-block rule between switches.
- A gain loop per band, with manual, automatic and frozen modes, stamped
  writes, and each word crossing to the sample domain with the tick at
  which the port changes.
- Engines weighing a sample 1 or 3, saturating 24-bit sums, and in the
  loop processor the C/N0 window restarting at a channel's first dump in a
  new width.
- A halt no longer aborts a commit once the burst that carries its switch
  has issued, so a halted channel's active bank, context and records agree.
  Halts while the sequencer holds a rollback or a guard snapshot are
  tested.
- The code fill's time beside a seek is measured and stated in both
  specifications, and handover followed by a narrowing commit has its own
  runs (`make handover-narrow`).
- The fault of release 1.0 in arming a commit whose bit start lies a few
  periods ahead is fixed, and so is the scheduler checker's rule for a
  burst issued before a halt.

With both bands in two-bit mode and the gain loops running, 96 channels
keep engine busy at 55% with no overrun (`make throughput`) and a commit
leaves the other channels' records bit-identical (`make isolation`). Every
test with both bands in one-bit mode still matches the model bit for bit,
and six of release 1.0's top-level tests pass in their release 1.0 form
(`make first-release-forms`), while the suite now runs many top-level tests
at the reduced size to cut the cost of CI. Release 1.1 does not close every target. Synthesis misses 450 MHz by
the layout estimate by 13 ps at full size and 2 ps reduced after two
attempts, the C/N0 comparison misses at 55 dB-Hz with 20 Hz of Doppler, and
the full build has not been laid out. These and the release's other misses
are in the known issues.

## Since release 1.1

`main` carries the work planned for release 1.2. It is not tagged yet,
because the rest of the release's closure (`make gate`, `make
release-regression` and the full-load runs) has not been made on this RTL.
`make pnr` with equivalence has, with the crossings bounded. Every record
changed with the new wipe table, so the figures of the other runs in the
table below are still release 1.1's, and each such row says so.

- The engines wipe the carrier with 32 phases instead of eight, from a
  table of integer pairs near 48 times the cosine and sine of each bin's
  centre, with a dither of one bin. The gain of the wipe now ripples by
  0.19% rms against the carrier phase instead of 2.4%, which was what made
  the C/N0 estimate read low on strong signals. Products are 9 bits and
  group sums 12 bits, and the specification states where the 24-bit sums
  can saturate and rechecks every width of the loop processor at the new
  scale.
- The C/N0 estimate takes the noise from the exact variance of the prompt
  power, so a 55 dB-Hz signal at 20 ms integrations reads within the 0.5 dB
  limit on both widths.
- The reset lock levels are 1/32 cycle on and 1/16 cycle off. The
  specification states, for data and pilot at each integration time, the
  weakest signal at which they reach lock-on in 99% of integrations with a
  false-loss rate of at most 1.4e-9 per integration, from 45.25 dB-Hz at
  1 ms to 34.5 (data) and 34.75 dB-Hz (pilot) at 20 ms. 45 dB-Hz channels
  at 1 ms hold lock at the reset levels through gain steps, width switches
  and a guarded commit (`top_agc_step_45`, `top_width_switch_45`,
  `top_rcfg_guard_45`), and a guarded commit at the weakest 20 ms signals
  passes its guard at the loop processor's bench (`loop_guard_20ms`).
- A change of a channel's integration length, by a commit or by bit sync
  found, restarts its C/N0 window at the first integration of the new
  length, so the estimate and signal present hold their last values instead
  of reading 15 to 20 dB low for a window (`loop_cn0_length`,
  `top_rcfg_cn0_length`).
- Observable records carry prompt I and Q in a block scale, with the shift
  in beat 0 bits 31:30, so they stay unsaturated on every signal the block
  supports. The specification states the strongest as 60.6 dB-Hz, set by
  the 24-bit dump of a 10 ms code period on a two-bit band
  (`loop_prompt_range`).
- Every path between `clk` and `smp_clk` is bounded to one core period in
  the constraints, in place of an asynchronous clock group, and the layout
  report lists each crossing with its slack at WC and BC.
- Two bound checkers no longer fire on legal runs: the loop processor's
  range assertions judge only a valid dump at the front's output
  (`loop_powerup_state` starts channels from power-up garbage in every RAM
  of the unit), and the scheduler's service bound compares each wait with
  the bound owed when it began (`chan_sched_halt_many_overrun`,
  `chan_sched_halt_many_time_lost`).
- The interface specification no longer states reset values that the
  design does not promise, gives the ID and the acquisition record of this
  RTL, describes the third band only in its own section, and settles seven
  cases it left open.
- The specification gives the rule by which software pulls a handed-over
  channel in and narrows its loops. The slip seen after narrowing in release
  1.1 came from the third-order pull-in winding up its frequency-rate
  integrator, which the narrow loop inherited.
- The specification says what the DMA does on a core reset in every state of
  a burst and what the memory side's reset must do. `top_reset_axi` resets
  the core on an offered address, an accepted address, part-sent beats and
  an outstanding response, with an AXI checker in every top-level run.
- The width mode's block count, the rings' slot-width select, the engines'
  code-word multiples and ready, and the DMA's admission check were
  re-pipelined for 450 MHz.
- The generator's start image includes the quarter cycle of a pilot
  component, and CI runs from an explicit test list, with the longest
  top-level runs in a release regression list.

The third band (E5b), the next of the requirements' later features, is
specified (`doc/interface/third_band.rst`), reviewed (`doc/design_review.rst`,
Third band) and carried through the transaction model and the sample
generator, but its RTL and top-level tests are not built yet, and the block
has two bands.

## Measured results

Each figure was measured by the make target named beside it, on the full
build unless the row says otherwise. Every test of `make test` passes on
`main`. Rows that name release 1.1 were measured on that release and have
not been repeated on the 32-phase wipe.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Engine busy, 96 channels (48 per engine, bands mixed, 1 ms, 1 kHz epochs) | 70% or less, no overrun over 20 ms | Release 1.1: 55% on each engine, maximum lag 1 block, no overrun, all 22 epochs of every channel equal to the model | `make throughput` |
| Same, every channel at 10.23 Mchip/s (data and pilot) | 70% or less, no overrun over 20 ms | Release 1.1: 55% on each engine, maximum lag 1 block, no overrun, all 22 epochs of every channel bit-identical to the model | `make throughput-fast` |
| Engine busy, 96 channels as above, both bands in two-bit mode, gain loops automatic through input steps of 6 dB | 70% or less, no overrun over 20 ms | Release 1.1: 55% on each engine (5,074,944 of 9,302,006 cycles), maximum lag 1 block, no overrun, all 22 epochs of every channel equal to the model, and the 111 gain word changes at the ports equal to the model's in word and tick | `make throughput` |
| Latch on a dump sample and on the next sample, 96 channels | Records bit-identical to the model | Release 1.1: all 6 epochs identical, every record, and the dumps of every channel equal to its code periods at 572 latches | `make ordering-full` |
| Isolation under change, both bands two-bit with the gain loops running | Other channels bit-identical, no slip, gain words independent of load | `top_iso_two_bit`: a bandwidth commit on one of five channels, 32 records of the other four identical to the run without it. `top_agc_load`: gain words and ticks identical with 2 and with 16 channels and equal to the model's | `make test` |
| Full search of a 1,023-chip code, 2,046 half-chip phases by 21 bins, 1 ms x 4 | 520,000 cycles or fewer | 449,212 cycles at the top level from the search command to the result interrupt, code fill included, and 449,123 cycles in the acquisition unit's own test (`acq_search`); the 4 ms capture before it lasts 4 ms of receiver time by its nature and is not counted. With a channel start's code seek in progress when the search's code fill begins, 449,213 cycles, the fill taking 219 cycles as it does alone (`top_acq_speed_seek`) | `make test`, `make acq-speed` |
| Handover, pull-in, then guarded commits to a 10 Hz third-order PLL without FLL | Guards pass, change at the predicted dump, no slip, records equal to the model | Following the specification's pull-in rule (a 50 Hz second-order PLL with a first-order FLL, the FLL dropped after 3 epochs of phase lock, the narrow loop after 20 more). L1/E1: 378 epochs equal to the model, 290 of them after the narrowing guard, then a commit to 20 ms integrations once the bit phase was known and ten 20 ms integrations, no slip, lock held (3,988 s). Aided L5/E5a pilot at 4 ms: 276 epochs, 203 after the guard, no slip (3,150 s). Both at full size, measured with the eight-phase wipe; on the 32-phase model both scenarios hold lock with no slip, but the simulator runs were not repeated | `make handover-narrow` |
| Gain loop, +6 dB and -6 dB input steps at the default settings, both bands two-bit | Magnitude fraction within 2 points of its target within 10 ms, and channels at 45 dB-Hz keep phase lock through the step with no slip | Settled 2.40 ms after each step on each band, final fractions 33.12% to 33.42% against 33.33% (`top_agc_step`). With three 1 ms channels at 45 dB-Hz (L1 C/A data, L5 data and pilot) settled 2.40 ms after each step, final fractions 33.23% to 33.44%, phase lock held with no slip through both steps at the reset lock levels (`top_agc_step_45`) | `make agc` |
| Carrier-phase RMS error, 45 dB-Hz, 10 Hz PLL, 1 ms, 2,000 epochs | 1.3 times the thermal jitter with one-bit loss (0.00467 cycles) | 0.00328 and 0.00354 cycles (0.91 and 0.99 times the jitter), seeds 1 and 2, after 3,000 epochs of pull-in | `make accuracy`, `make test` |
| Same, through the engine arithmetic on one-bit samples, latched phase against the true phase, Doppler held at 0, 2, 20, 60, 120 Hz and 1 kHz | 1.3 times the jitter | With the 32-phase wipe, worst of the six Doppler cases 1.04, 1.06 and 1.19 times the jitter for seeds 1, 2 and 3, no slip, after 1,000 epochs of pull-in (every figure in `doc/verification.rst`). Mean phase error at 0 Hz of Doppler 0.00048 cycle or less | `make accuracy` |
| Same, through the engine arithmetic on two-bit samples, the magnitude bit set on a third of the samples | 1.3 times the jitter with two-bit loss (0.00395 cycles) | With the 32-phase wipe, worst of the six Doppler cases 1.02, 1.22 and 1.21 times the jitter for seeds 1, 2 and 3, no slip. Mean phase error at 0 Hz of Doppler 0.00033 cycle or less | `make accuracy` |
| C/N0 of one signal, two-bit against one-bit | Each width within 0.5 dB of the float model's figure for it | With the 32-phase wipe and the variance form of the estimator, seed 1: 45 dB-Hz at 20 Hz, +0.35 dB one-bit and +0.36 dB two-bit. 55 dB-Hz at 20 Hz, +0.27 and +0.25 dB. 55 dB-Hz at 1 kHz, +0.37 and +0.49 dB. 55 dB-Hz at 2 Hz with 20 ms integrations, -0.21 and -0.28 dB. All within the limit, with thin margins (known issues) | `make accuracy` (`loop_cn0_width`, `loop_cn0_width_20ms`) |
| Isolation under change | Other channels bit-identical, no slip | `top_iso_modes` (11 channels, 8 changing) in `make test` and `top_iso_small` (6 channels, 3 changing) in the release regression: every record of the other channels identical, the changed channels equal to the model. Release 1.1: at 96 channels with 9 changing, 845 records of the 87 other channels identical | `make test`, `make release-regression`, `make isolation` |
| Isolation under change, both bands in two-bit mode, gain loops automatic | Other channels bit-identical, no slip | Release 1.1: at 96 channels with 9 changing and input steps of +6 dB on L1 and -6 dB on L5 among the commits, 845 records of the 87 other channels identical and the changed channels equal to the model. The 46 gain word changes at the ports are the same in both runs and equal to the model's in word and tick | `make isolation` |
| Core clock 450 MHz, full size, slow corner | Timing met | Met by the layout estimate with 52 ps to spare (958,798 cells, 206,267 registers), with every crossing between `clk` and `smp_clk` bounded to one core period; -136.6 ps in the ideal-clock report (1,367 endpoints below zero, unbuffered fan-out), the worst from the scheduler's pick register into the reconfiguration unit's target store | `make synth` |
| Same, reduced build | Timing met | Met by the layout estimate with 40 ps to spare (588,339 cells, 138,511 registers); -165.7 ps in the ideal-clock report | `make synth-reduced` |
| Size | | Full build 958,798 cells and 206,267 registers; reduced build 588,339 cells and 138,511 registers (release 1.1: 946,776 and 583,016 cells). By unit in `syn/README.rst` | `make synth`, `make synth-reduced`, `make synth-units` |
| Layout, reduced build, 450 MHz | Every net routed, no DRC violation, no negative setup slack at WC or hold slack at BC | Netlist assembled from units synthesized alone (585,529 cells, 139,618 registers): routed with 0 DRC violations, setup +145.9 ps at WC (no negative slack), hold +1.3 ps at BC, 664,622 cells with fill and taps, 103 macros, core 358,827 um2 at 41.6%, clock tree skew 32.9 ps on `clk` (132,418 sinks) and 4.9 ps on `smp_clk`, GDS merged. One call of `make pnr` on a clean clone of this tree's RTL and constraints, about 25 minutes on eight cores beside a simulator run (release 1.1: +51.2 ps and +7.6 ps) | `make pnr` |
| Crossings between `clk` and `smp_clk` | Every path bounded, no negative slack, every exception with its reason | Every path bounded to one core period without clock latency: 200 endpoints from `clk` to `smp_clk` (synchronizer first flops and handshake data registers), worst slack +2,064.7 ps at WC and +2,150.1 ps at BC, and 675 from `smp_clk` to `clk` (synchronizer first flops, handshake data and the sample FIFOs' read-side registers), worst +1,892.9 ps at WC and +2,065.2 ps at BC; no crossing endpoint unbounded or of an unknown kind | `make pnr` (`make layout-report`) |
| Layout, full build | Run once, outside CI | Stopped after 90 minutes in the clock tree step (floorplan, placement and its repair done), no routed figures, see the known issues | `make pnr-full` |
| Equivalence, routed reduced netlist against the RTL | Proved, unit by unit where needed | Proved as a chain in the same call of `make pnr`: each of the twelve unit instances of the assembled netlist against its RTL with its own synthesis stages (1 s for the time unit to 43 s for the loop processor), the glue with the units as boxes, and the routed netlist against the assembled one, 194 s of checks in all. Table in `syn/README.rst` | `make pnr` (`make equivalence`) |
| Gate level, routed reduced netlist from unknown values | One top-level test passes, every control output known after reset | Routed release 1.1 netlist, assembled from units: `top_gate_regs` (identity, reset values, PSLVERR on unmapped addresses, every control output known after reset), `top_gate_windows` (every word of the windows above the last built channel), `top_gate_one_channel` (one channel from the sample port to an epoch record over AXI, against the model, 1,350 s), `top_gate_commit` (a loop bandwidth commit on one tracking channel, the record after it against the model, 1,357 s) and `top_gate_two_bit` (one channel on two-bit bands with both gain loops running and input steps, its record and both gain ports' words and ticks against the model, 1,387 s) pass | `make gate` |
| Snapshots in a 5 ms AXI stall, 96 channels at 1 kHz | No overrun, drops counted, observable ring whole | Release 1.1: nine requests, seven records written, two dropped and counted as the model predicts, no overrun, every epoch whole | `make snap-stall` |
| Coverage, every unit | 90% of lines and of branches, every cover point hit | Lines 95.3% (acquisition and loop processor) to 100%, branches 93.5% (loop processor) to 100%, in every unit, over 265 runs in CI (`.ci/run` on this tree); all 76 cover points hit, the restart of an open C/N0 window by a length change and a record prompt scale above 0 among them. 39 top-level traffic tests and the three full-size register tests are not run under coverage (known issues) | `make coverage` |
| Planted faults | Each killed by its test, at most two waived | 80 rows across every unit: 78 killed by their tests, 2 waived with their reasons (m36, m51), in `.ci/run` on this tree. m97, on the line that empties the C/N0 window on a change of integration length, is killed by `loop_cn0_length`; it was placed on that line, with its fault picked by the drawing script's rule for the line. Twelve rows were drawn since release 1.1, each committed before any run. Four survived their first test: m86 and m91 are killed by new checks (the width status read before the first block, a DMA answer held while the read pointer moves) and m93 by the bit-exact loop run, while the line of m85 was a dead write, which was removed, so m85 left the table with its line | `make mutants` |
| Proofs | Complete where possible, a bounded proof states its depth | Complete by k-induction: the ring writer with its word tick and restart outputs (k = 12), the width mode against a cycle-level mirror of its rules (k = 4), the scheduler service bound (k = 6) and commit state with the halt rule (k = 8), the epoch latch with halts (k = 2) and its record stream (k = 2), the engine half of "no dump mixes configurations" on the engine's selection logic with its arithmetic cut out, chip-rate changes, spacing and BOC included (k = 2, taps and replicas at k = 1 on its invariants), and the engine's setup constants from each bank's own fields (k = 2). Bounded: the sample FIFO at any clock ratio (32 steps), DMA records neither lost nor duplicated with three rings (38 cycles), the engine's prompt walk over the first three groups of a burst (11 steps). Every proof passes at its depth | `make formal` |

Bit-exact agreement with the transaction model is checked end to end in the
top-level tests, which compare the records written over AXI with the model's
prediction: `top_one_channel`, `top_multi`, `top_ordering`, `top_tick_wrap`
and `top_axi_stress` for tracking, the `top_iso_*` and `top_rcfg_*` tests for
commits, guarded commits, rollbacks and halts, and `top_snap_restore`,
`top_snap_migrate` and `top_handover` for snapshots, restores and handover.
The top-level bench also checks at every latch that each channel's dumps
equal the code periods it has moved through.

## Known issues

Failing checks and misses:

- Synthesis timing on release 1.0: both builds met 450 MHz by the layout
  estimate (29 ps to spare at full size on the released RTL, 29 ps reduced), but the
  ideal-clock report of the full build still shows -212.4 ps worst slack
  and -8,305.6 ps in total (`make synth`; -594.3 ps and -430,940 ps before
  the re-pipelining). The 14 endpoints worse than -100 ps in this run are
  all in the engines' setup stage: the select of the switch lane's
  multiples behind a select register with many loads, and one add of two
  small multiples. Each holds one add or select, and `syn/README.rst`
  (Full-size runs) gives their reasons. The margins by
  the estimate are small, the ideal-clock report moves by up to 260 ps from
  run to run, and the full build's layout did not finish (below).
- Units synthesized alone for layout (`make synth-pnr`, each with its
  border budgets) miss their own estimate: the code generator by 121 ps and
  the loop processor by 41 ps, at port paths under their border budgets, as
  on release 1.1. The engines meet with 65 ps to spare. The assembled netlist of release 1.1 met every
  layout target all the same, because the budgets at the borders are a
  split of the period and not the paths' real delays.
- Layout: the reduced build's hold margin at BC is thin, +1.3 ps after
  route on this tree (+7.6 ps on release 1.1, +8.0 ps on release 1.0, `make
  pnr`). Setup at WC has +145.9 ps. A first layout with the crossing
  bounds, on the tree before the loop processor's two changes, gave +120.4
  ps and +10.4 ps.
- The full build does not route cleanly. `make pnr-full` on release 1.1
  (954,153 cells, 204,599 registers, flat, 586,038 um2 of core at 40%
  utilization) went through placement, the clock tree (197,763 sinks on
  `clk`, skew 24.4 ps) and global route in about 27 minutes of stages on
  four cores, but detailed routing left 5,602 violations after its four
  rounds, nearly all spacing and shorts on M4, and the final report
  stopped on the shorts, so there are no sign-off figures. A second run at
  30% utilization was started and stopped in the clock tree step to keep
  the machine quiet for the two-core CI measurement, so the full layout has
  had one attempt on release 1.1. On release 1.0 it was stopped in the
  clock tree step (`syn/README.rst`, Full build).
- Gate level: the dump-count check of the top-level bench reads signals
  inside the design and is left out of gate-level builds. The gate runs
  take about 36 minutes each for one epoch of one channel on a loaded
  machine, so they stay outside CI.
- Coverage: 39 top-level traffic tests stay out of `make coverage`
  (`dv/tests/not_under_coverage.txt`, each with its reason), the two-bit
  and halt tests among them. A profile of the coverage build found about 1%
  of the time in the bench and the rest in the design and its checkers,
  which Verilator evaluates every cycle: about 2,000 core cycles per CPU
  second at full size and 4,500 at reduced size, so each of these tests
  would take from 6 minutes (`top_agc_late`) to about two and a half hours
  (`top_handover`, full size). Every top-level test that does not need 96
  channels, the 1,024-lane array or the 4 ms snapshot now runs at the
  reduced size, and only `top_handover`, `top_axi_stress` and the three
  acquisition tests stay at full size. Their times in the list are projected from those rates and the
  tests' cycle limits, not measured to the end. The coverage figures rest on
  the unit benches, the top-level register tests and the two reduced
  top-level commit tests. Verilator does not count `return` arms inside
  functions, so 49 lines of the loop processor's register functions count
  as missed although they run, and the default arms of 16 state machines
  that no state reaches count as missed too.
- CI cost: the 44.9 minutes and 20,082 CPU seconds measured on the tree
  before this one were taken beside other work on the machine. On a quiet
  machine `.ci/run` took 18.8 minutes and 2.41 CPU-hours on 8 cores and
  80.1 minutes and 2.65 CPU-hours on two, within CI's 120 minutes. At the
  top level, the 96-channel AXI stall and error response (`top_axi_stress`)
  and the full-size handover through tracking (`top_handover`) run only in
  `make release-regression`, which has not been run on this tree.
- Proofs: the sample FIFO proof (32 steps, PDR did not converge in 18
  minutes), the DMA no-loss proof with three rings (38 cycles) and the
  engine's prompt walk (11 steps) stay bounded. The engine half of "no dump
  mixes configurations" is unbounded on the selection logic, but the
  prompt compare falling on the switch sample rests on the NCO arithmetic
  and is proved only by the prompt walk over a burst's first three groups
  without a chip-rate change, and asserted in simulation (`a_bank_split`).
  The setup stage's code-word multiples beyond lane 1 are checked by value
  in simulation only (`a_sample_code_word`).
- The scheduler commit proof's cover task needs about 18 minutes alone and
  ran past 20 minutes beside the coverage and simulator runs, so its limit
  is 40 minutes.
- Release 1.0 arms a commit four periods late when its bit start lies 1 to
  15 periods (20-period integrations) or 1 to 5 periods (10-period) ahead of
  its first period and the count from the bit start wraps modulo 2^32
  before the target (`chan_sched_commit_bit_start_ahead`, a known failure on
  that release). Fixed in release 1.1, whose RTL has been through `make
  pnr`.
- Synthesis at 450 MHz: on this tree the layout estimate leaves 52 ps at
  full size and 40 ps reduced (`make synth`, `make synth-reduced`), above
  the 25 ps margin aimed for, but the margin moves between runs: the same
  constraints on the tree before the loop processor's two changes gave 37
  ps and 7 ps. Two earlier attempts at the margin (a block count formed a
  cycle ahead, the rings' slot width indexed and the engines' multiples
  picked after their adds, then the engines' adds split over two stages)
  gave 3 to 21 ps at full size and -18 to +54 ps reduced. The ideal-clock
  report, with unbuffered fan-out, shows -136.6 ps at full size on 1,367
  endpoints and moves by up to 260 ps from run to run.
- The engine synthesized alone (`make synth-unit UNIT=corr_engine`) meets
  its estimate with 60 ps to spare (61,963 cells), but its ideal-clock report
  shows -117.5 ps, from the fan-out of the setup's code-word register.
- Lock levels: the weakest signals of the specification (45.25 dB-Hz at
  1 ms down to 34.5 dB-Hz data and 34.75 dB-Hz pilot at 20 ms) come from
  two seeds of the float model and are good to about one 0.25 dB step. At
  20 ms the float model's indicator spreads 5% (data) and 13% (pilot) more
  than the Markov chain's, so the chain's false-loss rates there are
  probably optimistic. The float model's own lock-on count is taken from
  the sweep (`python3 dv/model/lock_levels.py`, outside CI), because the
  1,000 integrations a model test can afford are too noisy to check it.
  The 45 dB-Hz case of the accuracy target reaches lock-on in 98.9% (data)
  and 98.8% (pilot) of integrations, just short of the 99% rule, and holds
  lock. The pull-in rule of the specification uses levels of 1/16 and 3/32
  cycle rather than the reset levels.
- A guarded commit of an FLL-assisted pilot at 34.75 dB-Hz on 20 ms
  integrations lost lock in its guard window on 2 of 8 seeds in the model,
  also with a flip to an unchanged bank, probably because the flip clears
  the FLL history while the rate integrator holds a large noisy value. The
  specification tells software to commit such channels with the FLL off,
  and `loop_guard_20ms` does so.
- C/N0 against the float model passes with thin margins: 55 dB-Hz at 1 kHz
  reads +0.49 dB on two-bit samples against the 0.5 dB limit, and the
  16-integration moments window reads about +0.58 dB high on its own. At
  20 ms and 2 Hz the test signal's chips end on sample instants, so the
  prompt drops by a 2.5% step whenever the code loop wanders past one, which
  costs about 0.8 dB that the float model leaves out; the two effects nearly
  cancel in `loop_cn0_width_20ms` (-0.21 and -0.28 dB).
- At 60 dB-Hz with 20 ms integrations and c = 11 the C/N0 estimate reads
  51.4 to 52.0 dB-Hz against the float model's 58.0 (one-bit) and 59.45
  dB-Hz (two-bit) in `loop_prompt_range`, with the power below its
  saturation. The prompt's amplitude spreads more than thermal noise
  explains there, and whether the test signal's code step at the sample
  grid causes it has not been measured. That test checks the estimate at
  1 ms only (59.9 against 59.45 dB-Hz) and reports the 20 ms figures.
- The carrier-phase accuracy cases with the 32-phase wipe pass with a worst
  case of 1.22 times the jitter (two-bit, seed 2, 20 Hz) against 1.3 (`make
  accuracy`).

Weaknesses found by review or by running the model:

- Nine top-level tests check the phase lock of the pilots they start from
  the generator's image, and the others cannot within their spans or were
  not changed for their run time (`doc/verification.rst`, Pilot phase
  lock). The check accepts lock that begins as late as the last record, and
  an L5 pilot near 42 dB-Hz slips once when its lock is smoothed over two
  integrations only.
- Several two-bit requests that meet are placed by block or by sample
  count at the top level, not on an exact cycle, because the bench places
  APB writes one at a time and cannot see the ring writer: `top_width_meet`
  stamps its width switch and its commit, start, snapshot and restore for
  one block, `top_agc_cfg_offsets` places its writes by the front end's
  sample count, and the crossing resets of
  `top_agc_reset_crossing_core` and `_smp` are placed where the word is
  worked out to be in the handshake. A WIDTH write in the cycle a block
  completes and gain writes at exact offsets are placed only in the unit
  benches (`sample_in_width_switch`, `gain_auto`, `gain_random`).
- `top_reset_axi` places each core reset on one burst of a single channel's
  epoch. A reset with several bursts outstanding is not tested at the top
  level, and an offer in the first cycle after a reset only at the DMA's
  bench (`dma_reset`).
- Many release 1.0 top-level tests were moved to the reduced size or
  shortened for the cost of CI. Six of them also run in their release 1.0
  form (`make first-release-forms`), and the others have not been run in
  that form since.
- `top_gate_two_bit` carries one L1 channel, so L5 samples through the
  engine are not checked at gate level, only the L5 gain loop.
- The gain checker's new cover points read the gain loop's and register
  block's internal signals by name, and the one for a write in a window's
  last word assumes the count pipeline's three cycles.

- The register block has no time-out on a unit's acknowledge; a unit that
  never answers would hang APB. Only a checker assertion catches it.
- The scheduler places a latch only while its epoch is among the four newest
  fixed epochs, which holds for the specification's epoch rates.
- Raw resets must last at least 16 cycles of the slower clock with both
  clocks running; the reset synchronizers are synchronous only.
- Commits are armed one at a time, lowest channel first, so many commits
  stamped for one block delay each other's channels by the arming time.
- The banked registers stay locked for 64 cycles after the last
  copy-forward pulse, a margin rather than a report from the units. Each
  unit also refuses writes to a channel while its own copy is pending.
- The sequencer serves requests in order, with only rollbacks ahead. Many
  software snapshots queued ahead of a guard snapshot delay the commit's
  channel, which is held meanwhile. A halt of such a channel is tested
  (`chan_sched_halt_guard_snap`, four software snapshots ahead), but the
  delay itself is not measured.
- Band lost (abort cause 4) cannot be made at the ports, because the ring
  writer pulses band lost only together with time lost, which is the first
  cause. The scheduler bench drives it alone (`chan_sched_band_lost_commit`,
  `chan_sched_band_lost_guard`, `chan_sched_band_lost_prefetch`). The failed guard snapshot is tested at the scheduler bench only, because
  the model has no sequencer errors.
- The scheduler bench forces stops onto the control input to place them on
  a cycle, and an overrun cannot fall in or one cycle after the channel's
  own issue, so its "one cycle before" case is an overrun while the burst
  before the switching one waits in the prefetch slot. The top-level test
  of a stop against the switching burst places the stop with a block wait
  and a register write, not on an exact cycle.
- `top_rcfg_dump_cycle_reduced` places the first of its commits 5 cycles
  from the dump write-back while the bench learns the latency; the other
  three land on it.
- A lost dump shows up in the top-level bench as missing records, not as a
  wrong dump count, because the dump-count check runs at the next latch and
  a channel that lost a dump delivers none.
- The C/N0 window restarts when a dump's integration length N changes, not
  when a commit changes the code period at the same N (for example a 1 ms
  code replaced by a 4 ms one at N = 1). Such a window mixes the powers of
  both periods until it closes.
- `loop_cn0_length` holds the first estimate after each length change
  within 0.5 dB of the floating-point moments formula on the same prompts
  (within 0.03 dB), and within 6 dB of the float model's mean figure,
  because one 16-integration estimate spreads by about 1.6 to 2.1 dB. The
  three first estimates read +0.07, +0.49 and -0.71 dB from the float
  model's 43.04 dB-Hz, so the last is outside 0.5 dB of the mean figure.
- With the scheduler's round-robin pointer frozen in a copy of the tree,
  `chan_sched_basic` still passes; `chan_sched_halt_many_time_lost` fails.
  No test isolates the one cycle for which the registered ready vector
  stays set after a halt, which the scheduler checker no longer reads.
- The handover-then-narrowing tests were run in the simulator with the
  eight-phase wipe; with the 32-phase model both scenarios hold lock with no
  slip, but the simulator runs were not repeated. The L5 window search
  misses the truth at the reduced 1 ms snapshot, so both run at full size,
  and L1 has not been tried at the reduced size.
- `top_handover` holds its lock check at the last of its 30 epochs with a
  small margin (L1 locked from epoch 27). The guarded-commit tests restore
  their channel into phase lock from an image instead of pulling in, so
  only `top_handover` pulls in at the top level.
- At 0 Hz of Doppler the 32-phase dithered wipe leaves a static
  carrier-phase error of up to 0.0031 cycle by calculation, which depends on
  the carrier phase. The measured mean errors at 0 Hz are 0.00048 cycle or
  less (`make accuracy`).
- An engine's `desc_ready` comes from a register, so it can still be high in
  the first cycle of a core reset. The scheduler is reset on the same edge
  and offers nothing then, and the engine checker asserts the ready low from
  the second cycle of a reset.
- The full-load runs (`make throughput`, `make throughput-fast`,
  `make ordering-full`, `make isolation`, `make snap-stall`,
  `make acq-speed`) take from 4 to 33 minutes each on a loaded machine and
  run outside CI.
- Rows of the planted-fault table are anchored by line number, so after an
  RTL edit `python3 dv/mutants/draw.py --reanchor` must run before `make
  mutants`. Row m76 on the fill path is killed only by a checker assertion
  on the first window's start state, not by anything seen at the fill
  port.
- The platform's fast-corner libraries have no timing arcs from A to Y for
  the XOR2 and XNOR2 cells, so hold through those pins is not timed at BC.

# Llanfyllin-GNSS

Llanfyllin-GNSS is a dual-band, 96-channel GNSS baseband IP block in
SystemVerilog for ASAP7, with a 450 MHz core clock and a 40.92 MHz sample
clock. It takes one-bit complex samples from an L1/E1 and an L5/E5a front end,
tracks channels on two time-shared correlator engines with a shared loop
processor, and writes carrier-phase observables of every channel, latched on
one common sample tick, into memory rings over AXI4. Software controls it
over APB4.

```
   L1 i/q, L5 i/q (smp_clk)                                   APB4
        |                                                       |
  lfg_sample_in: packers, async FIFOs, 2 ms rings, tick    lfg_regs, interrupts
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

- Two one-bit complex sample ports, asynchronous FIFOs into the core clock,
  2 ms sample rings and a 48-bit receiver time that wraps without effect.
- Two correlator engines at eight samples per cycle, five taps with spacing
  from 0.05 to 0.5 chip, BPSK 1.023, BOC(1,1) and BPSK 10.23, dumps at each
  channel's own code period, split exactly at the dump sample.
- Codes from two programmable LFSRs (Fibonacci or Galois, degree up to 14,
  with reset lengths) or from a 256 Kbit code RAM, secondary codes up to 100
  bits.
- A loop processor with a 16-iteration CORDIC (Costas or PLL), FLL assist,
  PLL of order one to three, carrier-aided DLL, lock indicators, slip count,
  moments C/N0 and bit sync.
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
  that publishes only whole units and stops cleanly on an error response.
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

It runs `make lint test elab mutants` in that order beside `make formal`
and `make coverage`, each with its share of the cores, and fails if any of
them fails.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds |
| `make test` | Every self-checking test under `dv/tests` in the simulator, and the model's own tests |
| `make elab` | Synthesis reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs in `dv/formal`, two at a time |
| `make mutants` | Each planted fault of `dv/mutants/mutants.tsv` (deliberate test bugs) applied to a copy of the tree and run against its test |
| `make coverage` | The suite in Verilator with line, branch and cover-point counts per unit, failing on a unit under 90% of lines or branches and on a cover point never hit |
| `make throughput` | The 96-channel, 20 ms throughput run (outside CI) |
| `make throughput-fast` | The same with every channel at 10.23 Mchip/s (outside CI) |
| `make ordering-full` | The ordering scenario at 96 channels (outside CI) |
| `make accuracy` | The carrier-phase accuracy runs, the loop processor's (also part of `make test`) and the one through the engine arithmetic on seeds 1, 2 and 3 |
| `make synth` | Full-size synthesis with timing at the slow corner |
| `make synth-reduced` | The reduced build's synthesis, for its figures and for layout |
| `make synth-units` | Cells, registers and macro area by unit at both sizes |
| `make synth-unit UNIT=acq` | One unit synthesized on its own at full size |
| `make pnr` | The reduced build through synthesis, placement, clock tree, routing and the equivalence check, with the sign-off figures (outside CI) |
| `make synth-pnr`, `make layout`, `make layout-report`, `make equivalence` | The steps of `make pnr` one at a time (the synthesis for layout keeps the unit borders of the reduced build, so the equivalence check can go unit by unit) |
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
| `dv/gen/` | NumPy one-bit sample generator |
| `dv/tb/`, `dv/tests/` | Testbench parts and tests |
| `dv/formal/` | Proof harnesses |
| `dv/mutants/` | Planted-fault table and runner |
| `doc/` | Design, interface specification, review and verification notes |
| `syn/` | Constraints, synthesis notes and the cell count by unit |
| `syn/pnr/` | Layout settings, constraints and the sign-off report |
| `tools/` | Tool-specific make include and synthesis script |

## Release 1.0

Release 1.0 holds every unit and feature listed above, in RTL and tested at
the top level against the transaction model, and the ID register reads
version 1.0. Since the release before, the paths that missed the clock
were re-pipelined in the measurement and reconfiguration units, the loop
processor, the engines and code generator, and the scheduler, DMA,
registers and acquisition unit. A guard snapshot that fails now aborts its
commit. The layout flow, the equivalence and gate-level targets and the
coverage target are new, and new tests cover halts with a commit pending,
every target offset of a code change at the end of a block, the guard
snapshot to the ring and the dump count of every channel.

The released reduced build has been through layout and meets every
target there, its routed netlist passes the gate-level runs, a commit
included, and every unit meets the coverage target. Release 1.0 does not
close every check. The full build meets 450 MHz only by the synthesis
estimate and its layout was stopped in the clock tree step, the
equivalence chain from the routed netlist to the RTL is proved for the
routing, the glue and four units but not for the eight largest unit
instances, coverage leaves out the top-level traffic tests, and three
proofs stay bounded. Each is listed with its figures in the known issues.

## Measured results

Each figure was measured by the make target named beside it, on the full
build unless the row says otherwise. Every test of `make test` passes on
the released tree. The runs outside CI, the layout and the gate-level runs
were made on the released RTL before its last change, a rewrite of the
register block's address decode into one return for line coverage, which
keeps every answer and after which the register tests and `make coverage`
passed.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Engine busy, 96 channels (48 per engine, bands mixed, 1 ms, 1 kHz epochs) | 70% or less, no overrun over 20 ms | 55% on each engine, maximum lag 1 block, no overrun, all 22 epochs of every channel equal to the model | `make throughput` |
| Same, every channel at 10.23 Mchip/s (data and pilot) | 70% or less, no overrun over 20 ms | 55% on each engine, maximum lag 1 block, no overrun, all 22 epochs of every channel bit-identical to the model | `make throughput-fast` |
| Latch on a dump sample and on the next sample, 96 channels | Records bit-identical to the model | All 6 epochs identical, every record, and the dumps of every channel equal to its code periods at 572 latches | `make ordering-full` |
| Full search of a 1,023-chip code, 2,046 half-chip phases by 21 bins, 1 ms x 4 | 520,000 cycles or fewer | 449,212 cycles at the top level from the search command to the result interrupt, code fill included, and 449,123 cycles in the acquisition unit's own test (`acq_search`); the 4 ms capture before it lasts 4 ms of receiver time by its nature and is not counted | `make test`, `make acq-speed` |
| Carrier-phase RMS error, 45 dB-Hz, 10 Hz PLL, 1 ms, 2,000 epochs | 1.3 times the thermal jitter with one-bit loss (0.00467 cycles) | 0.00328 and 0.00354 cycles (0.91 and 0.99 times the jitter), seeds 1 and 2, after 3,000 epochs of pull-in | `make accuracy`, `make test` |
| Same, through the engine arithmetic on one-bit samples, latched phase against the true phase, Doppler held at 0, 2, 20, 60, 120 Hz and 1 kHz | 1.3 times the jitter | Worst of the six Doppler cases 1.14, 1.13 and 1.20 times the jitter for seeds 1, 2 and 3, no slip, after 1,000 epochs of pull-in (every figure in `doc/verification.rst`) | `make accuracy` |
| Isolation under change | Other channels bit-identical, no slip | `top_iso_small` (6 channels, 3 changing) and `top_iso_modes` (11 channels, 8 changing): every record of the other channels identical, the changed channels equal to the model. At 96 channels with 9 changing, 845 records of the 87 other channels identical | `make test`, `make isolation` |
| Core clock 450 MHz, full size, slow corner | Timing met | Met by the layout estimate with 12 ps to spare (490 ps short before the re-pipelining). The ideal-clock report shows -274.8 ps, at paths whose reasons are listed in `syn/README.rst` | `make synth` |
| Same, reduced build | Timing met | Met by the layout estimate with 29 ps to spare; -200.3 ps in the ideal-clock report | `make synth-reduced` |
| Size | | Full build 901,959 cells and 191,550 registers, 211,766 um2 with macros. Reduced build 535,374 cells and 124,722 registers. By unit in `syn/README.rst` | `make synth`, `make synth-reduced`, `make synth-units` |
| Layout, reduced build, 450 MHz | Every net routed, no DRC violation, no negative setup slack at WC or hold slack at BC | Released netlist with the unit borders kept (539,404 cells): routed with 0 DRC violations, setup +202.1 ps at WC (no negative slack), hold +7.5 ps at BC, 616,650 cells with fill and taps, 103 macros, core 306,123 um2 at 41.7%, clock tree skew 26.9 ps on `clk`, GDS merged | `make pnr` (`make layout-report`) |
| Layout, full build | Run once, outside CI | Stopped after 90 minutes in the clock tree step (floorplan, placement and its repair done), no routed figures, see the known issues | `make pnr-full` |
| Equivalence, routed reduced netlist against the RTL | Proved, unit by unit where needed | Proved: the routed netlist against the synthesized one, the top-level glue with the units as boxes, and the sample input, time, DMA and register units. No answer within 1,200 s for six units, two not run, so not proved as a whole (known issues) | `make equivalence` |
| Gate level, routed reduced netlist from unknown values | One top-level test passes, every control output known after reset | Routed released netlist: `top_gate_regs` (identity, reset values, PSLVERR on unmapped addresses, every control output known after reset), `top_gate_one_channel` (one channel from the sample port to an epoch record over AXI, against the model, 2,161 s), `top_gate_commit` (a loop bandwidth commit on one tracking channel, the record after it against the model, 2,159 s) and `top_gate_windows` (every word of the windows above the last built channel) pass | `make gate` |
| Snapshots in a 5 ms AXI stall, 96 channels at 1 kHz | No overrun, drops counted, observable ring whole | Nine requests, seven records written, two dropped and counted as the model predicts, no overrun, every epoch whole | `make snap-stall` |
| Coverage, every unit | 90% of lines and of branches, every cover point hit | Lines 95.0% (loop processor) to 100%, branches 93.2% (loop processor) to 100%, in every unit, over 201 runs; 46 of 47 cover points hit, the 47th listed (known issues). The top-level traffic tests are not run under coverage | `make coverage` |
| Planted faults | Each killed by its test, at most two waived | 51 rows across every unit: 49 killed by their tests, 2 waived with their reasons (m36, m51). Five rows whose lines the timing work rewrote were removed and redrawn, three new rows that survived their first test were set to a stronger test or met a new check, and one whose fault could not change the result left with its rewritten line | `make mutants` |
| Proofs | Complete where possible, a bounded proof states its depth | Complete by k-induction: the ring writer (k = 12), the scheduler service bound (k = 6) and commit state (k = 8), the epoch latch with halts (k = 2) and its record stream (k = 2). Bounded: the sample FIFO at any clock ratio (32 steps), DMA records neither lost nor duplicated with three rings (38 cycles), the engine half of "no dump mixes configurations" (11 steps). Every proof passes at its depth | `make formal` |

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

- Synthesis timing: both builds now meet 450 MHz by the layout estimate
  (12 ps to spare at full size, 29 ps reduced), but the ideal-clock report
  of the full build still shows -274.8 ps worst slack and -179,961 ps in
  total over 2,457 endpoints (`make synth`; -594.3 ps, -430,940 ps and 4,089
  before). Four groups of paths are worse than -100 ps there: the engines'
  select of the switch lane's multiples behind a select register with 35
  loads, one add of two small multiples in the engine setup, one multiply in
  the loop processor's status, and the decoded write address of a flop
  array in the reconfiguration unit. Each holds one add, multiply or select,
  and `syn/README.rst` (Full-size runs) gives their reasons. The margins by
  the estimate are small, the ideal-clock report moves by up to 260 ps from
  run to run, and the full build's layout did not finish (below).
- Units synthesized alone (`make synth-unit`) meet the estimate except the
  scheduler (99 ps short, the combinational read port of the context
  interface, which the unit constraints leave 20% of the period) and the
  code generator (102 ps short, paths from the reset input straight to the
  ready and acknowledge outputs). In the whole block these ports meet other
  units, and there the estimate, which times them in place, is met.
- Layout: the reduced build's hold margin at BC is thin (+7.5 ps after
  route, `make pnr`). The full build's layout (`make pnr-full`, on the flat
  full-size netlist of 903,493 cells) was stopped after 90 minutes on a
  loaded machine, in the clock tree step, with the floorplan (23 min),
  global placement (29 min) and placement repair (17 min) done and the
  clock tree's setup repair at +46.6 ps. It has no routed figures
  (`syn/README.rst`, Full build). The full-size synthesis made for it
  missed the layout estimate by 27 ps, where `make synth` had met it with
  12 ps to spare, so the full build's margin by the estimate lies within
  the spread between runs.
- Equivalence: the chain from the routed reduced netlist to the RTL is not
  closed, after the whole-netlist check and this unit-by-unit chain. Proved
  by `make equivalence`: the routed netlist against the synthesized one
  (registers paired by name), the top-level glue with the units as boxes,
  and the sample input, time, DMA and register units. The checker gave no
  answer within its 1,200 s budget for the measurement, reconfiguration,
  scheduler and acquisition units and both engines. It found no run on
  which the two sides differ, but could not pair the registers without the
  synthesis hints, which are too large for it on the whole block. The loop
  processor and code generator, the two largest units, were not run for
  time. An open answer counts as a failure, so `make equivalence` fails
  (`syn/README.rst`, Layout).
- Gate level: the dump-count check of the top-level bench reads signals
  inside the design and is left out of gate-level builds. The gate runs
  take about 36 minutes each for one epoch of one channel on a loaded
  machine, so they stay outside CI.
- Coverage: the 25 top-level traffic tests listed in
  `dv/tests/not_under_coverage.txt` are not run under `make coverage`,
  because the top-level bench runs at least eight times slower in
  Verilator than in the simulator and they pass their time limits there.
  The figures rest on the unit benches and the top-level register tests.
  The cover point `c_commit_on_dump` is aimed at only by one of those
  tests (`top_rcfg_dump_cycle`) and has no hit under coverage. Verilator
  does not count `return` arms inside functions, so 49 lines of the loop
  processor's register functions count as missed although they run, and
  the default arms of 16 state machines that no state reaches count as
  missed too. `make coverage` is not in CI because of its run time.
- Proofs: three stay bounded after two attempts each. The sample FIFO proof
  now takes free clocks of any ratio but is bounded at 32 steps (PDR did
  not converge in 18 minutes). The DMA no-loss proof now has all three
  rings and is bounded at 38 cycles. The engine half of the proof that no
  dump mixes configurations is still bounded at 11 steps and leaves out
  chip-rate changes and each tap's spacing and BOC flag, because its
  k-induction over a whole burst gave no answer in 14 minutes. The latch
  with halts is now unbounded.
- The scheduler commit proof's cover task needs about 18 minutes on a
  loaded machine, close to its 20-minute limit.

Weaknesses found by review or by running the model:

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
  channel, which is held meanwhile (by reasoning, not tested).
- Band lost as the halt of a pending commit (abort cause 4) cannot be made
  at the ports and has no test, and neither has a halt while a rollback or
  a guard snapshot is with the sequencer. The failed guard snapshot is
  tested at the scheduler bench only, because the model has no sequencer
  errors.
- A lost dump shows up in the top-level bench as missing records, not as a
  wrong dump count, because the dump-count check runs at the next latch and
  a channel that lost a dump delivers none.
- After a handover the test starts the loops with a 50 Hz PLL and FLL assist
  to pull in the error of a 500 Hz bin. Narrowing the loops by a commit once
  locked is not tested.
- At 0 Hz of Doppler the dithered wipe leaves a static carrier-phase error of
  up to 0.0025 cycles, by calculation.
- The full-load runs (`make throughput`, `make throughput-fast`,
  `make ordering-full`, `make isolation`, `make snap-stall`,
  `make acq-speed`) take from 3 to 22 minutes each and run outside CI.
- Rows of the planted-fault table are anchored by line number, so after an
  RTL edit `python3 dv/mutants/draw.py --reanchor` must run before `make
  mutants`. The re-pipelined logic has had no draw of its own, and the code
  generator's fill path has no checker assertions and no planted faults.
- The platform's fast-corner libraries have no timing arcs from A to Y for
  the XOR2 and XNOR2 cells, so hold through those pins is not timed at BC.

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
  commits that watch phase lock and roll back in hardware.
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
make lint test elab mutants formal
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds |
| `make test` | Every self-checking test under `dv/tests` in the simulator, and the model's own tests |
| `make elab` | Synthesis reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make mutants` | Each planted fault of `dv/mutants/mutants.tsv` (deliberate test bugs) applied to a copy of the tree and run against its test |
| `make throughput` | The 96-channel, 20 ms throughput run (outside CI) |
| `make throughput-fast` | The same with every channel at 10.23 Mchip/s (outside CI) |
| `make ordering-full` | The ordering scenario at 96 channels (outside CI) |
| `make accuracy` | The carrier-phase accuracy runs, the loop processor's (also part of `make test`) and the one through the engine arithmetic |
| `make synth` | Full-size synthesis with timing at the slow corner |
| `make synth-unit UNIT=acq` | One unit synthesized on its own at full size |
| `make coverage` | The tests in Verilator with line and branch coverage |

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
| `syn/` | Constraints and synthesis notes |
| `tools/` | Tool-specific make include and synthesis script |

## Measured results

Each figure was measured by the make target named beside it, on the full
build unless the row says otherwise. The runs outside CI (`make throughput`,
`make throughput-fast`, `make ordering-full`, `make isolation`, `make
snap-stall`, `make acq-speed` and the synthesis runs) were made on the
design before its last merges and have not been repeated on this tree, while
everything in `make test` ran on it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Engine busy, 96 channels (48 per engine, bands mixed, 1 ms, 1 kHz epochs) | 70% or less, no overrun over 20 ms | 55% on each engine, maximum lag 1 block, no overrun, over 20.7 ms of signal; all 22 epochs and 2,084 records bit-identical to the model | `make throughput` |
| Same, every channel at 10.23 Mchip/s (data and pilot) | 70% or less, no overrun over 20 ms | 55% on each engine, maximum lag 1 block, no overrun; all 22 epochs and 2,084 records bit-identical to the model | `make throughput-fast` |
| Latch on a dump sample and on the next sample, 96 channels | Records bit-identical to the model | All 6 epochs identical, every record; engine busy 54.6% on each engine, largest lag 1 block | `make ordering-full` |
| Full search of a 1,023-chip code, 2,046 half-chip phases by 21 bins, 1 ms x 4 | 520,000 cycles or fewer | 449,212 cycles at the top level from the search command to the result interrupt, code fill included, seed 1; the 4 ms capture before it is not counted, because it lasts 4 ms of receiver time (about 1.8 million cycles) by its nature. 449,122 cycles in the acquisition unit's own test (`acq_search`, `make test`) | `make acq-speed` |
| Carrier-phase RMS error, 45 dB-Hz, 10 Hz PLL, 1 ms, 2,000 epochs | 1.3 times the thermal jitter with one-bit loss (0.00467 cycles) | 0.00328 and 0.00354 cycles (0.91 and 0.99 times the jitter), seeds 1 and 2, measured after 3,000 epochs of pull-in with the specification's third-order coefficients | `make accuracy` |
| Same, through the engine arithmetic on one-bit samples, latched phase against the true phase, Doppler held at 0, 2, 20, 60, 120 Hz and 1 kHz | 0.00467 cycles | 0.00410, 0.00386, 0.00340, 0.00382, 0.00401 and 0.00382 cycles (1.14, 1.08, 0.95, 1.06, 1.12 and 1.06 times the jitter), no slip, seed 1, after 1,000 epochs of pull-in. Seeds 2 and 3 (`python3 dv/tests/loop_accuracy/engine_loop.py --seed N`, which `make accuracy` does not run) give 0.99 to 1.13 and 0.84 to 1.20 times the jitter, no slip. The earlier undithered table gave 0.0242 cycles at 0 Hz and 0.0267 at 2 Hz | `make accuracy` |
| Isolation under change | Other channels bit-identical, no slip | 96 channels, 9 changing (one of each change kind, and a migration from engine 0 to engine 1 and back with 48 channels on each engine): 845 records of the 87 other channels over 10 epochs identical with and without the commits, and the changed channels' records equal to the model | `make isolation` |
| Same, smaller pairs | Other channels bit-identical, no slip | `top_iso_small` (6 channels, 3 changing) and `top_iso_modes` (11 channels, 8 changing): every record of the other channels identical, the changed channels equal to the model | `make test` |
| Core clock 450 MHz, full size, slow corner | Timing met | Not met: the layout estimate misses by 50 ps, and the ideal-clock report shows -274.8 ps (engine 1's new switch paths in the front and setup, -274.8 ps, and the loop processor's CORDIC, -264.0 ps); loop processor runs and worst paths in `syn/README.rst` | `make synth` |
| Same, reduced build | Timing met | Met by the layout estimate with 2 ps to spare; the ideal-clock report shows -267.4 ps. 523,858 cells, 122,276 registers | `make synth-reduced` |
| Size, full build | | 900,821 cells, 189,379 registers, 211,193 um2 with macros | `make synth` |
| Snapshots in a 5 ms AXI stall, 96 channels at 1 kHz | No overrun, drops counted, observable ring whole | Nine requests: seven records written, two dropped and counted in DROPS as the model predicts, no overrun, every epoch whole | `make snap-stall` |
| Core clock, acquisition unit alone | Timing met | Met by the layout estimate with 11 ps to spare, latest path in the wipe unit; every broadcast register drives at most 16 others. Before the broadcast fix: 0 ps to spare through one merged register driving 128 rows. 282,572 cells, 52,730 registers (278,034 and 51,242 before). The ideal-clock report shows -131 ps at the register bus inputs, which carry 40% of the period as input delay when the unit stands alone, and -100 ps inside the drain's sums (-146 and -133 ps before) | `make synth-unit UNIT=acq` |

Bit-exact agreement with the transaction model is checked end to end in the
top-level tests, which compare the records written over AXI with the model's
prediction: `top_one_channel`, `top_multi`, `top_ordering`, `top_tick_wrap`
and `top_axi_stress` for tracking, the `top_iso_*` and `top_rcfg_*` tests for
commits, guarded commits and rollbacks, and `top_snap_restore`,
`top_snap_migrate` and `top_handover` for snapshots, restores and handover.

## Known issues

Features not built yet:

- Layout: `make pnr` (router, equivalence check, gate-level run) is not set
  up and has not been run.
- Line and branch coverage has not been measured over the suite, and the
  test plan's cover points are not written.

Failing checks and misses:

- Synthesis timing: the full build misses the 450 MHz clock by 50 ps by the
  layout estimate, and the ideal-clock report shows -274.8 ps (`make
  synth`). The worst paths are new ones in the engines (the switch lanes of
  the setup stage and the replica select of the front) and the loop
  processor's CORDIC iterations, which stayed at about -200 to -264 ps after
  two re-pipelining attempts on the loop processor (`syn/README.rst`).
  Nothing has been through layout, and hold is not timed.
- Size: the full build is 900,821 cells. The figure this table gave before,
  363,461 cells, was measured before the acquisition unit joined the top
  level (about 283,000 cells on its own). Synthesized alone with the unit
  constraints (`make synth-unit`), the units that commits and snapshots
  changed grew from the previous design as follows: engine 36,756 to 48,196
  cells (two instances), loop processor 94,002 to 119,526, code generator
  73,901 to 112,791 and scheduler 86,343 to 123,378. The rest of the growth
  has not been broken down.

Weaknesses found by review or by running the model:

- The register block has no time-out on a unit's acknowledge; a unit that
  never answers would hang APB. Only a checker assertion catches it.
- The sample FIFO proof is bounded at 48 steps and the DMA no-loss proof at
  40 cycles with one ring. The FIFO proof assumes a clock ratio of 3 or less;
  the real 450 to 40.92 MHz ratio is covered in simulation only.
- The proof that no dump mixes configurations has two halves. The engine
  half (`corr_switch.sby`) is bounded at 11 steps (the first three groups of
  a burst) and leaves out chip-rate changes and the spacing and BOC flag of
  each tap. The scheduler half (`chan_sched_commit.sby`) is unbounded but
  abstracts the prefetch, engines and reconfiguration unit, and does not
  model a restore's context write.
- The scheduler places a latch only while its epoch is among the four newest
  fixed epochs, which holds for the specification's epoch rates.
- Raw resets must last at least 16 cycles of the slower clock with both
  clocks running; the reset synchronizers are synchronous only.
- Commits are armed one at a time, lowest channel first, so many commits
  stamped for one block delay each other's channels by the arming time.
- A guard snapshot that the sequencer reports as failed still lets its
  commit arm, so a later rollback of that commit would restore an image
  that was never written. The failure needs a seek error or time lost, and
  time lost also aborts the commit.
- The banked registers stay locked for 64 cycles after the last
  copy-forward pulse, a margin rather than a report from the units. Each
  unit also refuses writes to a channel while its own copy is pending.
- The sequencer serves requests in order, with only rollbacks ahead. Many
  software snapshots queued ahead of a guard snapshot delay the commit's
  channel, which is held meanwhile (by reasoning, not tested).
- Reconfiguration tests do not cover halts by sample-domain reset, overrun
  or band loss with a commit pending, every target offset in the last 80
  samples of a block (three are tested), or GUARD_CFG bit 8.
- After a handover the test starts the loops with a 50 Hz PLL and FLL assist
  to pull in the error of a 500 Hz bin. Narrowing the loops by a commit once
  locked is not tested.
- At 0 Hz of Doppler the dithered wipe leaves a static carrier-phase error of
  up to 0.0025 cycles, by calculation. `make accuracy` runs seed 1; seeds 2
  and 3 were run by hand.
- The full-load runs (`make throughput`, `make throughput-fast`,
  `make ordering-full`, `make isolation`, `make snap-stall`) take several
  minutes each and run outside CI.
- Rows of the planted-fault table are anchored by line number, so after an
  RTL edit `python3 dv/mutants/draw.py --reanchor` must run before `make
  mutants`. The first draw was run before it was first committed.
- The code generator's fill path has no checker assertions and no planted
  faults yet.

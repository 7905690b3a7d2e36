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
        |            ^                                          and memory codes
  lfg_corr_engine x2 | loop words
        |  events    |
  lfg_loop_proc: CORDIC PLL/FLL/DLL, lock, C/N0, bit sync
        |  latches
  lfg_meas: epochs, slots, start sequencer    lfg_time: PPS in/out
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
- Starting a channel from a state software writes, propagated to the block
  where it takes effect.
- Changing a tracking channel: commits of a shadow bank at the target period,
  with engine migration and chip-rate changes, and guarded commits that watch
  phase lock and roll back in hardware.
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
| `make accuracy` | The carrier-phase accuracy run (also part of `make test`) |
| `make synth` | Full-size synthesis with timing at the slow corner |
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
| `syn/` | Constraints |
| `tools/` | Tool-specific make include and synthesis script |

## Measured results

Each figure was measured by the make target named beside it, on the full
build unless the row says otherwise.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Engine busy, 96 channels (48 per engine, bands mixed, 1 ms, 1 kHz epochs) | 70% or less, no overrun over 20 ms | 55% on each engine, maximum lag 1 block, no overrun, over 20.7 ms of signal | `make throughput` |
| Full search of a 1,023-chip code, 2,046 half-chip phases by 21 bins, 1 ms x 4 | 520,000 cycles or fewer | 449,122 cycles, acquisition unit on its own (test `acq_search`) | `make test` |
| Carrier-phase RMS error, 45 dB-Hz, 10 Hz PLL, 1 ms, 2,000 epochs | 1.3 times the thermal jitter with one-bit loss (0.00467 cycles) | 0.00328 and 0.00354 cycles (0.91 and 0.99 times the jitter), seeds 1 and 2, measured after 3,000 epochs of pull-in with the specification's third-order coefficients | `make accuracy` |
| Isolation under change | Other channels bit-identical, no slip | Six channels, three of them committing bandwidth, order and integration time changes: every record equal to the model in both runs, and the other channels' records identical with and without the commits (test `top_iso_small`) | `make test` |
| Core clock 450 MHz, full size, slow corner | Timing met | Met by the synthesis layout estimate with 26 ps to spare after a 111 ps margin; the ideal-clock report before repair still shows -447 ps, mostly in the loop processor | `make synth` |
| Same, reduced build | Timing met | Met by the estimate with 13 ps to spare; ideal-clock report -260 ps | `make synth-reduced` |
| Size, full build | | 363,461 cells, 84,498 registers, 98,922 um2 with macros | `make synth` |

Bit-exact agreement with the transaction model is checked end to end in the
top-level tests (`top_one_channel`, `top_multi`, `top_ordering`,
`top_tick_wrap`, `top_axi_stress`), which compare every observable record
written over AXI with the model's prediction (every record in the first
three, selected channels in the last two).

## Known issues

Features not built yet:

- Snapshots to the snapshot ring and restores of a tracking channel. A start
  works; the loop state is re-initialised rather than restored.
- Layout: `make pnr` (router, equivalence check, gate-level run) is not set
  up and has not been run.
- Line and branch coverage has not been measured over the suite, and the
  test plan's cover points are not written.

Failing checks and misses:

- Top-level reconfiguration tests listed in `dv/tests/known_failures.txt`
  fail for the reasons given there. Three of their scripts write the next
  commit's shadow bank while the previous commit is still pending, which the
  specification refuses, and in the rollback test the model and the
  sequencer start the loop state differently after the rollback.

- Synthesis timing: the full build meets the clock only by the tool's layout
  estimate. Its ideal-clock report before repair shows -447 ps worst slack,
  mostly in loop processor stages (CORDIC iterations, normalisation,
  16x16 multiply stages) that already hold one add or one multiply each.
  Nothing has been through layout, and hold is not timed.
- The acquisition array's broadcast tree is merged by synthesis into one
  register with a fan-out of 128, which misses the layout estimate by 29 ps
  in a synthesis of the unit alone.

Weaknesses found by review or by running the model:

- The 3-bit wipe table leaves the carrier phase up to about 1/16 cycle off
  the signal phase when the Doppler times the integration time is below about
  1/8 cycle (under 125 Hz at 1 ms). The accuracy target uses the float
  model's sums, so it does not show this.
- The register block has no time-out on a unit's acknowledge; a unit that
  never answers would hang APB. Only a checker assertion catches it.
- The sample FIFO proof is bounded at 48 steps and the DMA no-loss proof at
  40 cycles with one ring. The FIFO proof assumes a clock ratio of 3 or less;
  the real 450 to 40.92 MHz ratio is covered in simulation only.
- The scheduler places a latch only while its epoch is among the four newest
  fixed epochs, which holds for the specification's epoch rates.
- Raw resets must last at least 16 cycles of the slower clock with both
  clocks running; the reset synchronizers are synchronous only.
- The 96-channel throughput test checks the records of 4 channels bit for bit
  and the headers and framing of all of them. The full-load latch-on-dump
  test (`top_ordering_full`) runs outside CI.
- No throughput run has every channel at 10.23 Mchip/s.
- The first draw of the planted-fault table was run before it was first
  committed. Rows are anchored by line number, so after an RTL edit
  `python3 dv/mutants/draw.py --reanchor` must run before `make mutants`.
- Synthesis elaboration warns that a bit-sync histogram read in the loop
  processor can pass the end of its 20-entry array; the logic bounds the
  index, its width does not.
- The code generator's fill path has no checker assertions and no planted
  faults yet.

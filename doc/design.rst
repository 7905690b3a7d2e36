Llanfyllin-GNSS design
======================

Llanfyllin-GNSS is the baseband of a geodetic reference receiver. It takes
one-bit complex samples from two RF front ends, tracks up to 96 channels with
two time-shared correlator engines and one shared loop processor, and writes
carrier-phase observables for every channel at the same sample tick into
memory rings. This note explains how the pieces fit, for a new colleague. The
exact arithmetic, registers and record formats are in the interface
specification.

Block diagram
-------------

::

              smp_clk domain          |                clk domain (450 MHz)
                                      |
   L1 i/q --> packer --> async FIFO ---+--> ring writer --> ring L1 (2 ms)
   L5 i/q --> packer --> async FIFO ---+-->      |     --> ring L5 (2 ms)
   (sign and magnitude)               |          +--> width modes, gain loops
   l1_gain, l5_gain <-- port regs <---+----------- words with apply ticks
              tick counter            |          | blocks, tick
                                      |          v
                                      |    +-------------+   windows   +----------+
                                      |    | chan_sched  |<----------->| code_gen |
                                      |    | 96 contexts |             | code RAM |
                                      |    +-------------+             +----------+
                                      |      |  bursts  ^ write-back        ^ seek
                                      |      v          |                   |
                                      |    +---------------+  events  +-----------+
                                      |    | corr_engine x2|--------->| loop_proc |
                                      |    +---------------+          +-----------+
                                      |          ^ loop words  |          | latches
                                      |          +-------------+          v
                                      |                              +---------+
                                      |                              |  meas   |
                                      |                              +---------+
                                      |                                  | epochs
   APB4 ------------------------------+--> regs --> every unit           v
   AXI4 <-----------------------------+---------------------------- dma (3 rings)

Time is counted in samples
--------------------------

The most important idea in the block is that nothing depends on core cycles.
Receiver time is a 48-bit count of sample ticks kept in the sample domain, and
each 64-sample word carries the tick of its first sample across the clock
crossing. Blocks of 512 samples are the unit of work: a channel processes its
blocks in order, one burst per block, and every request from software is
stamped with the block at which it takes effect. Because of this, a record is
a function of the samples and the register writes only, which is what lets
the Python transaction model predict every bit, and why one channel's change
cannot move another channel's records.

Tick arithmetic wraps modulo 2^48 and compares by the sign of the difference,
so the 79.6-day wrap of receiver time is a normal event.

Tracking path
-------------

The ring writer in ``lfg_sample_in`` writes one word pair every 704 core
cycles and announces every completed block. The scheduler keeps a lag counter
per channel in flops. A channel with a nonzero lag, not in flight and with its
previous events retired is ready, and each engine picks the next ready
channel of its own with a rotating priority encoder, so nothing ever scans the
state RAM.

One burst ahead of each engine, the scheduler reads the channel's context,
asks that engine's window generator in ``lfg_code_gen`` for a window of 160
chips starting two chips behind the prompt, reads the block's eight ring words
and hands the lot to the engine in one transfer. The engine then runs eight
samples per cycle through its carrier and code NCOs, the wipe table and five
taps, and 64 cycles later writes the context back. The context is split by
writer: the engine writes its dynamic state, the loop processor writes the
carrier and code words into a RAM of their own, and the scheduler owns the
control fields. We merge the three at prefetch, so a loop update can never be
lost under a write-back that carried old words.

Dumps happen at each channel's own code-period boundary, exactly at the
sample where the prompt crosses into the next period, even in the middle of
an eight-sample group. Latches happen at the epoch tick that the scheduler
places into the burst. Both go to the loop processor as events in sample
order.

A commit changes a channel's bank at the first sample of its target period,
which is usually in the middle of a burst. The window generator makes that
burst's window in two passes, old bank up to the period start and new bank
from there, and tells the engine the first sample of the new period. The
engine picks spacing, BOC flag and, at a chip-rate change, the code word
sample by sample from that index, so a dump never mixes the two banks. Only
the switching burst pays for the second pass, about 10 cycles more for its
window, or about 40 at a chip-rate change, once per commit.

Loops and measurements
----------------------

``lfg_loop_proc`` is shared by both engines. It sums dumps into
integrations, runs the discriminators and filters, and writes the new carrier
and code words back. A channel's next burst waits until every event of its
previous burst has retired, so loop outputs from block b apply from block
b+1, whatever the load. A per-channel scoreboard keeps a latch behind the dump
before it, so the latch always reports the status that the dump produced.

The records' prompt fields are 24 bits wide, while the coherent prompt of a
long integration on a strong signal is wider, so each complete dump stores
its prompt in a block scale of 0 to 3 bits. The loop front finds the scale
from the top bits of the two prompt sums in its second stage, beside the
tap magnitudes, and shifts and saturates in its third. The front state is
therefore still written three cycles after the front, and a weak signal
keeps scale 0 and every bit.

``lfg_meas`` fixes every epoch tick one period ahead and publishes the open
epochs to the scheduler. Each epoch owns a slot of per-channel records, and
when every member has latched (or halted) the whole epoch goes to the DMA as
one unit. Latch records never wait, so AXI backpressure cannot reach the
engines; if the slots run out, whole epochs are dropped and counted.

Starting a channel is a restore from a state image that software wrote into
the restore slot or that acquisition built from a peak. The sequencer stamps
it with B_eff, propagates the carrier and code phases from the source tick to
the first sample of block B_eff, has the code generator seek its LFSRs
there, initialises the loop state and releases the channel. A snapshot runs
the other way: the sequencer reads the parked channel's context and loop
state into the same image layout, and sends it to the snapshot ring or keeps
it in one of eight guard slots. A rollback is a restore from a guard slot at
the block after the deciding dump. One request runs at a time from a queue
in which rollbacks go first, and a snapshot record is offered to the DMA as
one unit and dropped rather than waited for.

Changing a channel
------------------

A commit starts as a CMD write that the scheduler decides on the spot. It
stamps the commit with B_eff and holds the channel before that block, just as
it does for a sequencer request. ``lfg_reconfig`` then arms the commit once
the channel stands at B_eff with every event of the block before retired. We
read the window base from the context, ask the loop processor for the bit
start and both integration lengths and the code generator for both code
lengths, and find the target period p_t and its secondary index with two
sequential reducers of one bit per cycle. That takes about 80 cycles, and a
guarded commit also waits for the sequencer to write its guard snapshot
before the hold is released. Commits are armed one at a time, which costs
nothing that a record can show, since the hold only delays bursts.

While the commit is armed, every burst of the channel carries the switch:
the new bank, p_t, its secondary index, the new spacing and BOC flag and,
for a change of chip rate, the code word converted by ten. The engines and
the code generator switch inside the burst, so the scheduler never needs to
know where p_t falls. It only watches the write-backs. The one whose switch
dump mark is set moves the channel to the new bank's engine, and the one
whose next window base reaches p_t completes the commit and flips the active
bank. Since a channel is never in flight on two engines and the engines keep
no channel state, the move is invisible in the records.

A guarded commit keeps the old configuration in the shadow bank and watches
the lock flag that the loop processor reports after each complete
integration in the new bank. A clear flag is the deciding dump: we hold the
channel before the next block, which we know from the scheduler's own lag
bookkeeping because that dump's burst has issued and nothing else can issue
before it retires, and ask the sequencer for a rollback there. When the
sequencer has written the context back, the bank flips back and the channel
runs on from the guard image. A halt ends any of this cleanly, and a
rollback already asked for is allowed to finish.

DMA and registers
-----------------

``lfg_dma`` reserves ring space for a whole unit before it accepts it, writes
bursts of up to 16 beats with up to eight outstanding, and publishes the
write pointer only over units whose every response was OKAY. An error
response drops the unit and everything after it that was in flight, rewinds
and stops the ring.

``lfg_regs`` decodes APB and forwards each unit's window on an internal
register bus, so every unit keeps its registers beside the logic that uses
them. It also holds the six interrupt classes.

Clocks, resets and RAMs
-----------------------

Only the sample FIFOs and two PPS handshakes cross between the domains, and
from release 1.1 the gain-word handshake as well. Each domain has its own
reset synchronizer, and either can be reset alone; the interface
specification states what each does. All RAMs go through one
single-port and one two-port wrapper, which map arrays over 4,096 bits onto
the ASAP7 macros and keep a one-cycle read latency either way.

Two-bit samples and gain control
--------------------------------

Release 1.1 adds two-bit samples and a gain control loop, which the RTL of
release 1.0 does not have. Each band gains magnitude inputs beside its
signs and an 8-bit gain output, and the interface specification gives the
arithmetic exactly.

We capture both bits in every mode and widen the word to 256 bits, signs in
the low half as before and magnitudes in the high half, so the FIFO entry
grows to 304 bits and each ring to 1,280 x 256. The band's width decides
only whether the ring writer keeps the magnitudes or writes zeros, which
gives every consumer one format and leaves one-bit records exactly as they
were. A width write is stamped with a block like a commit, and each ring
slot remembers the width of its block, so a channel that runs far behind
still sees the switch at the right block.

The engines weight a sample by 3 when its magnitude is set. With the
32-phase wipe table a part then reaches 68 on one-bit and 204 on two-bit
samples, and a 10 ms period could sum to 83 million, well past the 24-bit
accumulators. We keep the 24 bits and let the accumulators saturate once per
group of eight samples in both widths, because no 1 ms code can reach the
limit and the prompt of a real 55 dB-Hz signal over 10 ms stays near 4.4
million on two-bit samples. The dumps stay 24-bit values, so every width in
the loop processor holds, and only the C/N0 prompt shift takes one more bit
on a two-bit band. A
width switch restarts each channel's C/N0 window at the first integration
that starts after its first dump in the new width, and the last estimate is
held meanwhile.

The gain loop sits in the core beside the ring writer. It counts the
magnitude bits over windows of 2^N words and integrates the error against a
target fraction, and the top 8 bits of its integrator are the word. The
interesting part is the crossing. If the sample domain took each word when
it arrived, one commit that delayed the ring writer by a few cycles could
move a gain change by one sample, change a sample near the threshold and
alter every channel of the band. So each word carries its apply tick, one
word after the end of the word at which it was decided, and the sample
domain changes the port exactly then, the way the PPS output fires. The
crossing needs about 8 ticks and the lead is 64. A word that does arrive
late goes out at once and is reported.

Both resets go through the handshake wrapper's reset exchange, so a stale
acknowledge can never complete a transfer. After either reset, or any time
lost, the core resends its current word stamped from the first word the
ring writer writes. The port holds its word through a core reset and drops
to mid-scale for a sample-domain reset.

In the RTL each band has a width block (``lfg_sample_width``) beside the
ring writer and a gain block (``lfg_sample_gain``) that spans both clocks.
The width block subtracts the last block before the switch from the number
of the block being filled in the cycle before that block completes, so the
completion itself holds only the compare with 799.
The gain block counts the 128 magnitude bits of a word in three pipeline
stages, updates the integrator in three more (error, add, clamp), and keeps
one send register that a later word replaces. The word and its tick cross
through one handshake wrapper and the late report comes back through a
second. The sample side holds one word and compares its tick with the
counter on every sample edge.

The default window of 64 words and error shift of 5 come from the test
front end's law of 0.25 dB per step. They give a time constant of about
0.9 ms and settle a 6 dB step to within 2 points of the target in about
2.5 ms.

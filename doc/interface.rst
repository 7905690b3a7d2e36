Llanfyllin-GNSS interface specification
=======================================

Llanfyllin-GNSS tracks up to 96 channels on two bands from one-bit or
two-bit complex samples. This document states what is seen at the block's ports and registers,
with the arithmetic that a bit-exact model needs. Everything that depends on
time is counted in sample ticks, never in core cycles, so every record is a
function of the samples and of what software wrote, and the transaction model
in ``dv/model`` reproduces it exactly. Where this document and the RTL disagree,
this document decides which one is fixed.

Configurations
--------------

One parameter set in ``lfg_pkg`` sizes the block. The full build is the
product. The reduced build exists for layout and is selected with the define
``LFG_REDUCED``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full build
     - Reduced build
   * - Channels (``NumChannels``)
     - 96
     - 16 (8 per engine)
   * - Acquisition lanes (``AcqLanes``)
     - 1,024
     - 128
   * - Acquisition snapshot
     - 4 ms
     - 1 ms

Channel numbers are 7 bits wide in every register and record in both builds.
A channel number at or above ``NumChannels`` answers PSLVERR wherever software
gives one.

Ports
-----

The top level ``lfg_top`` has flat ports. Outputs are registered. Reset values
are those held while the output's domain is in reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Reset value
     - Description
   * - ``clk``
     - in
     - 1
     - core
     - 
     - Core clock, 450 MHz
   * - ``rst_n``
     - in
     - 1
     - async
     - 
     - Core reset, active low, synchronized inside
   * - ``smp_clk``
     - in
     - 1
     - sample
     - 
     - Sample clock, 40.92 MHz
   * - ``smp_rst_n``
     - in
     - 1
     - async
     - 
     - Sample-domain reset, active low, synchronized inside
   * - ``l1_i``, ``l1_q``
     - in
     - 1 each
     - sample
     - 
     - Band 0 (L1/E1) sign bits, sampled on every ``smp_clk`` rising edge
   * - ``l5_i``, ``l5_q``
     - in
     - 1 each
     - sample
     - 
     - Band 1 (L5/E5a) sign bits
   * - ``l1_i_mag``, ``l1_q_mag``
     - in
     - 1 each
     - sample
     - 
     - Band 0 magnitude bits, sampled like the signs (release 1.1)
   * - ``l5_i_mag``, ``l5_q_mag``
     - in
     - 1 each
     - sample
     - 
     - Band 1 magnitude bits (release 1.1)
   * - ``l1_gain``, ``l5_gain``
     - out
     - 8 each
     - sample
     - 0x80
     - Gain words of band 0 and band 1, registered on ``smp_clk``; a larger
       word asks the front end for more gain (release 1.1)
   * - ``pps_in``
     - in
     - 1
     - async
     - 
     - PPS input, rising edge timestamped
   * - ``pps_out``
     - out
     - 1
     - sample
     - 0
     - PPS output pulse
   * - ``paddr``
     - in
     - 20
     - core
     - 
     - APB4 address (byte address, word aligned)
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - core
     - 
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - core
     - 
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - core
     - 
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - core
     - 
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - core
     - 0
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - core
     - 0
     - APB4 ready, low while the core is in reset
   * - ``pslverr``
     - out
     - 1
     - core
     - 0
     - APB4 error
   * - ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awcache``,
       ``awprot``, ``awvalid``
     - out
     - 4, 40, 8, 3, 2, 4, 3, 1
     - core
     - 0
     - AXI4 write address. ``awid`` is always 0, ``awsize`` is 4 (16 bytes),
       ``awburst`` is INCR, ``awcache`` 0011, ``awprot`` 000.
   * - ``awready``
     - in
     - 1
     - core
     - 
     - 
   * - ``wdata``
     - out
     - 128
     - core
     - 
     - AXI4 write data, not reset and undefined while ``wvalid`` is low
   * - ``wstrb``, ``wlast``, ``wvalid``
     - out
     - 16, 1, 1
     - core
     - 0
     - ``wstrb`` all ones
   * - ``wready``
     - in
     - 1
     - core
     - 
     - 
   * - ``bid``, ``bresp``, ``bvalid``
     - in
     - 4, 2, 1
     - core
     - 
     - AXI4 write response
   * - ``bready``
     - out
     - 1
     - core
     - 0
     - 
   * - ``irq_epoch``, ``irq_snapshot``, ``irq_acq``, ``irq_channel``,
       ``irq_time``, ``irq_error``
     - out
     - 1 each
     - core
     - 0
     - Level interrupts, one per class

The master has write channels only. It never issues a read.

Clocks and resets
-----------------

The sample domain holds the input registers, one 64-sample packer per band,
the 48-bit tick counter, the write side of each band's sample FIFO, the PPS
input timestamp and the PPS output comparator, and from release 1.1 one gain
output register per band. Everything else runs on ``clk``. Each
raw reset passes through a reset synchronizer, and every flop uses the
synchronized reset of its own domain synchronously. A raw reset must
therefore be held low, with both clocks running, for at least 16 cycles of
the slower clock (the sample FIFOs and handshakes exchange reset state across
the crossing), and two resets of one domain must be at least as far apart. A
reset takes effect two cycles of its own clock after it arrives.

A reset of the sample domain alone zeroes the tick counter and empties the
packers. The core sees the next word's tick tag out of sequence and enters the
time-lost state described under `Errors`_.

A reset of the core domain alone leaves receiver time running. While the core
is in reset, ``pready`` is low, the AXI master drives no valid, and the FIFO
write sides discard words. The AXI master abandons its bursts, so the memory
system must be reset with the core (see the reset and memory-side rules under
`DMA rings`_). The two sides of each sample FIFO exchange their
reset state through synchronizers, so both restart empty. After the core
reset ends, the ring writer starts with the first whole word that arrives,
takes receiver time from that word's tag and starts block numbering from it.
Every register returns to its reset value, except registers that read RAM
or a value not yet defined, as their rows say, and every channel is idle.

No port accepts a transfer while the logic behind it is in reset. The first
APB access after the core reset ends completes normally (it is not lost and it
is not answered with an error).

Time base
---------

.. list-table::
   :header-rows: 1

   * - Term
     - Definition
   * - tick
     - One sample period. Receiver time is a 48-bit tick count, zeroed by the
       sample-domain reset.
   * - word
     - 64 samples of one band (128 bits). Word w holds ticks 64w to 64w+63.
       Sample k of the word is at bits 2k (sign-I) and 2k+1 (sign-Q). A sign
       bit of 0 means +1 and 1 means -1. From release 1.1 a word is 256 bits
       with the magnitudes in the high half (see `Sample format`_).
   * - block
     - 8 words, 512 samples. Block b holds ticks 512b to 512b+511. Block
       numbers are 39 bits.
   * - ring
     - 160 blocks per band (1,280 words). The ring slot of a block is kept in
       its own counter that wraps from 159 to 0; it is never derived from the
       block number.
   * - code period
     - One period of the primary code. The prompt tap's move from the last
       chip to chip 0 marks the dump sample, and that sample belongs to the
       new period.

Tick arithmetic is modulo 2^48 and block arithmetic modulo 2^39. A tick a is
before tick b when the difference a - b, taken modulo 2^48, has its top bit
set. Every comparison of ticks or blocks in the design and the model uses this
rule, so receiver time wraps after 79.6 days without any effect on tracking. A
word whose tag equals the previous tag plus 64 modulo 2^48 is in sequence.

The bands are written into their rings together: the ring writer waits for a
word from each band and writes one word of every band at once. The ring
writer's tick is the tick of the first sample not yet written. A block is
complete when its eighth word of every band is written.

Samples and the ring
--------------------

Each band's sign and magnitude bits are registered on ``smp_clk``. The packer
collects 64 samples into a 256-bit word (`Sample format`_), tags it with the
tick of its first sample and pushes the 304-bit entry into the band's
asynchronous FIFO (eight entries). The core
side pops one entry from each band and writes the words into the rings. A
word of every band arrives every 704 core cycles at the nominal clocks.

The sign-balance monitor counts, per band, the samples with a positive sign-I
and with a positive sign-Q over a programmable window of 2^N words, and holds
the last complete window's counts for software.

Code generation
---------------

Each channel's code configuration exists in two banks (see `Reconfiguration`_)
and is written through the channel window. A primary code comes from two
linear feedback shift registers or from the code RAM.

LFSR codes
~~~~~~~~~~

Each LFSR has a 14-bit state s, a feedback mask F, an output mask O, a seed and
a reset length R, and a Galois bit G. For one chip the register gives the
output bit ``parity(s & O)`` and then steps:

* Fibonacci (G = 0): ``s' = ((s << 1) | parity(s & F)) & 0x3fff``.
* Galois (G = 1): ``s' = (s >> 1) ^ (s[0] ? F : 0)``.

Both registers are loaded with their seeds at chip 0 of every primary period,
and each is loaded again with its seed after every R chips counted from its
last load (chips R, 2R and so on of the period). The chip of an LFSR code is
``A ^ B`` when the combine bit is set, and ``A`` alone otherwise. As an
example, GPS L1 C/A PRN 1 uses two Fibonacci registers with F = 0x204 and
O = 0x200 for A, F = 0x3a6 and O = 0x022 for B, seeds 0x3ff, R = 1,023,
combined, and gives first chips 1, 1, 0, 0, 1, 0, 0, 0, 0, 0.

Memory codes
~~~~~~~~~~~~

The code RAM holds 1,024 words of 256 bits. A memory code starts at word
address ``MEM_BASE``, and chip c is bit ``c mod 256`` of word
``MEM_BASE + c / 256``. Any mix of codes can share the RAM. APB word a of the
code RAM window holds bits ``32 * (a mod 8)`` to ``32 * (a mod 8) + 31`` of RAM
word ``a / 8``.

Secondary code, chip value and subcarrier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The secondary code has ``SEC_LEN`` bits (1 to 100, a length of 1 with bit 0
clear means none) and advances by one bit at each primary period. The chip
value used by the taps is the primary chip XOR the secondary bit of its
period. A chip value of 0 means +1 and 1 means -1. In BOC(1,1) mode the
replica is also multiplied by a square subcarrier, +1 in the first half of
each chip and -1 in the second half.

Code length is 1,023 to 10,230 chips; a code length outside that range, a
secondary length of 0 or above 100, and a memory code that runs past the end
of the RAM answer PSLVERR when written.

Chip window
~~~~~~~~~~~

For every burst the scheduler asks the channel's engine's window generator
for a window of 160 chips. Chip j of the window is the chip at position
``base + j`` of the continuous code sequence, crossing period boundaries with
their seeds, reset lengths and secondary bits. The base is the prompt's chip
at the burst start minus 2 (``WindowLead``), so the very-late tap never needs a
chip before the window. The request carries the code state at the base (chip
index, period number, secondary index, both LFSR states and both counts of
chips since their last load) and the number of chips the base moves in the
burst. The response carries the chips, whether and where a period starts
inside the window, and the code state at the next base. A period start at
any window offset from 1 to 159 is flagged (a period is longer than the
window, so there is at most one). A start at offset 0 is not flagged, since
the base chip is then chip 0 of its period.

While a commit of the channel is armed, the request also names the new bank,
the target period and its secondary index. When the window's period start at
W begins the target period, the window switches: chips from W on come from
the new bank, two boundary chips serve the taps that reach across W, and the
response gives the first sample of the burst whose prompt reaches W (the
switch sample n_d). At a chip-rate change the generator also works out how far
the base moves. The code generator section gives the fields.

Correlator arithmetic
---------------------

A burst processes block b of one channel, samples n = 0 to 511 at ticks
512b + n, in order. The state applied to sample n is:

* Carrier: ``{cycles, phase}`` as one 64-bit value plus n times the
  sign-extended 32-bit carrier word ``car_fw``, modulo 2^64. The carrier word is
  signed, in cycles per sample times 2^32.
* Code: the prompt position ``P(n) = 2 * 2^32 + code_frac + n * code_fw``
  relative to the window base, in chips times 2^32 (40 bits). The code word is
  unsigned, in chips per sample times 2^32, and at most ``0x4400_0000``. In a
  burst that makes the switch dump of a chip-rate change at sample n_d, the
  later samples move at the second code word V2 instead,
  ``P(n) = P(n_d) + (n - n_d) * V2``.

Taps sit at ``P(n) + k * d * 2^16`` for k = +2, +1, 0, -1, -2 (very early,
early, prompt, late, very late), where d is the 16-bit spacing in units of
2^-16 chip (3,277 to 32,768, that is 0.05 to 0.5 chip). A tap at position x uses
chip ``window[x >> 32]``; in BOC(1,1) mode its value is XORed with bit 31 of x.

In a switched window, a sample from n_d on belongs to the new bank and takes
the new bank's spacing and BOC flag, and a sample before n_d takes the old
bank's. An early or very-early tap of an old sample that lands on chip W
uses the window's ``old_next`` instead of ``window[W]``, and a late or
very-late tap of a new sample that lands on chip W - 1 uses ``new_prev``.

The wipe index of sample n is bits 31:27 of ``(phase(n) + D(t)) mod 2^32``,
where ``phase(n)`` is the low 32 bits of the carrier applied to sample n and
``D(t)`` is a dither of one table bin (1/32 cycle) that depends only on the
sample tick t:

.. code-block:: text

   D(t) = (2 * bitrev6(t mod 64) - 63) * 2^20     (signed 32 bits)

``bitrev6`` reverses six bits (bit 0 with bit 5, 1 with 4, 2 with 3). A block
starts on a multiple of 512 ticks, so ``t mod 64`` is ``n mod 64``. The 64
levels are the odd multiples of 2^20 from -63 to +63, 2^21 apart, and span
one bin. Their mean is zero, because an offset mean would move every bin
edge and leave a static phase error on a carrier that holds still against
the table. The dither acts on the index only, and the carrier NCO, its
cycles, latch values and write-back never see it. For example, sample 1 of
a block has ``bitrev6(1) = 32``, so its index is taken from
``phase(1) + 2^20``, and sample 2 has ``bitrev6(2) = 16``, so its index is
taken from ``phase(2) - 31 * 2^20``.

We dither because a carrier that turns by less than one bin over an
integration would otherwise keep every sample in one bin. The loop would
then lock the bin's fixed replica rather than the NCO to the signal, and the
latched phase would carry a slowly varying error of up to half a bin.

The table has 32 entries, one per 1/32 cycle, each an integer pair close to
48.2 times the cosine and sine of the angle at the centre of its bin. Index
k = 8 x quarter + r (r = 0 to 7) takes the pair of r below, turned by
``quarter`` quarter cycles, where one quarter turn maps (cos, sin) to
(-sin, cos):

.. list-table::
   :header-rows: 1

   * - r
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cos
     - 48
     - 46
     - 43
     - 37
     - 31
     - 22
     - 14
     - 5
   * - sin
     - 5
     - 14
     - 22
     - 31
     - 37
     - 43
     - 46
     - 48

So index 8 is (-5, 48), index 16 is (-48, -5) and index 31 is (48, -5). The
pairs were chosen among the integer points near the circle for the smallest
ripple of the dithered wipe's gain and phase against the carrier phase.
Averaged over the 64 dither levels, the wipe's gain varies by 0.19% rms and
its phase by 0.0012 cycle rms (0.0031 cycle at most) as the carrier phase
turns, against 2.4% and 0.0011 cycle for the eight-phase table of release
1.1. The magnitudes of the eight pairs lie between 48.08 and 48.30.

With sample values i and q of +1 or -1, the wiped sample is
``wi = i * cos + q * sin`` and ``wq = q * cos - i * sin``, so ``|wi|`` and
``|wq|`` are at most 68 (37 + 31). Each tap adds ``wi * r`` to its I
accumulator and ``wq * r`` to its Q accumulator, where r is the tap's
replica value (+1 or -1). Products are 9-bit two's complement, pair sums 10
bits and the sums of a group of eight samples 12 bits. Accumulators are
24-bit two's complement and saturate, as `Correlator arithmetic with two-bit
samples`_ states for both widths.

Dump
~~~~

When the window flags a period start at offset W, the dump sample is the
sample n of the burst (0 to 511) with ``P(n-1) >> 32 < W <= P(n) >> 32``,
where ``P(-1) = P(0) - code_fw`` is the prompt of the block's previous
sample. A start that the prompt had already reached before the burst (W of 1,
or W of 2 with ``code_frac >= code_fw``) was dumped by the previous burst, and
one beyond ``P(511)`` is dumped by the next. Samples
before it add into the ending period's sums, and the dump sample and those
after it start the new period from zero. The dump event carries the ten sums,
the number of the period that ended (the base period), the channel, the bank
and the partial flag. In a switched window the only period start is W, so a
dump there is the switch dump: it keeps the old bank, sets ``sw`` and carries
the commit's rate change in ``rate``, and it sums old samples only. The partial flag is set in a context by a start or
restore and cleared by the next dump, which carries it.

Latch
~~~~~

When the scheduler places an epoch tick at offset L of the block, the latch
event records the state applied to sample L: carrier cycles and phase, the
prompt's period number, chip index within the period and code fraction, and
the carrier and code words. A latch on a new sample of a switched burst
carries the new bank and the code word V2. The prompt's chip is ``base.chip + (P(L) >> 32)``
in the base period, or ``(P(L) >> 32) - W`` in the next period when a period
start at W has been passed. When the dump sample and the latch sample are the
same, the dump event comes first. The same rule applies when the period
start lies at or behind the prompt at the burst start, so the prompt's chip
index is always below the code length.

End of burst
~~~~~~~~~~~~

After the burst the carrier value is advanced by 512 times the carrier word,
the code fraction is the low 32 bits of ``code_frac + 512 * code_fw``, and the
base moves by ``(code_frac + 512 * code_fw) >> 32`` chips, which is the number
the scheduler gave the window generator. In a burst that makes the switch dump
of a chip-rate change, the sum is
``E = code_frac + n_d * code_fw + (512 - n_d) * V2`` instead, and the base
moves by the window's ``advance``, ``E >> 32``. The carrier never changes at
a switch. The next epoch index increments when
a latch was made. The engine writes this state back.

.. include:: interface/corr_engine.rst

Scheduling and ordering
-----------------------

These rules fix the order of every event that the records can show.

#. A channel is in flight on at most one engine and processes its blocks in
   order, one burst per block.
#. A channel's next burst is issued only after its previous burst is written
   back and the loop processor has retired every event of it, including the
   write of any loop update. Loop outputs computed from a dump in block b
   apply from the first sample of block b+1.
#. The scheduler stamps every commit, snapshot, restore and start request with
   its effective block B_eff, the block after the one the ring writer is
   filling in the cycle the request is accepted, and holds that block of the
   channel until the request is armed. The stamp is reported in the channel
   status.
#. A commit takes effect at the target period: the first code period that
   starts at or after tick 512 x B_eff and starts an integration under both
   the old and the new integration length, counted from the channel's bit
   phase. Every consumer switches bank at the start of that period and never
   in between, and the FLL history is cleared there. Chips of the window that
   lie before the target period come from the old bank. The commit stays
   pending, with copy-forward and shadow writes refused, until the window
   base has passed the start of the target period. When the new configuration
   changes the chip rate, the burst carries a second code word that applies
   from the first sample of the target period.
#. A latch at tick T records the state applied to sample T. A dump and a latch
   on the same sample are emitted dump first.
#. A snapshot reads the state at the start of block B_eff. A restore or start
   takes effect at block b = B_eff, and a hardware rollback at the block after
   the dump that found the loss of lock. Phases are propagated from the
   source tick T_src by (512b - T_src) times the frequency words, with the
   carry into the cycle count, the chip index reduced modulo the code length,
   the secondary index likewise, and the LFSR pair sought by the code
   generator. Partial sums are discarded and the first dump after it is
   marked partial and does not update the loops.
#. Epoch e belongs to the channels that are tracking when the ring writer
   passes its tick T_e and whose first tracked sample is at or before T_e. A
   start sets the channel's next epoch index to the first epoch whose tick is
   at or after its first sample; a restore of a tracking channel leaves it
   alone. A channel that halts leaves every open epoch, and the epoch header
   lists exactly the channels present.
#. Every halt of a channel (stop, overrun, time lost, band lost) cancels its
   pending commit or guard window, frees the guard slot, unlocks the shadow
   bank and reports the commit as aborted. The bank that was active at the
   halt stays active.

A ready channel of an engine is issued within (channels on that engine) x 68
cycles plus 200 cycles of interlock latency after it becomes ready. A channel
whose lag reaches 158 blocks is halted as overrun.

.. include:: interface/loop.rst

.. include:: interface/meas.rst

.. include:: interface/time.rst

.. include:: interface/acq.rst

.. include:: interface/two_bit.rst

.. include:: interface/third_band.rst

Records and rings
-----------------

Records are written in 128-bit beats, little-endian, bit 0 of a beat at the
lowest byte address. Every record starts with a 4-bit type in bits 3:0 of its
first beat.

.. list-table:: Record types
   :header-rows: 1

   * - Type
     - Record
     - Beats
   * - 0x1
     - Observable record
     - 2
   * - 0x2
     - Snapshot record
     - see `Snapshot record`_
   * - 0x3
     - Acquisition result
     - 2
   * - 0x8
     - Epoch header
     - 2

Epoch header
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 3:0
     - Type, 0x8
   * - 0
     - 11:4
     - Number of observable records that follow
   * - 0
     - 15:12
     - Zero
   * - 0
     - 63:16
     - Epoch tick T_e
   * - 0
     - 95:64
     - Epoch index e
   * - 0
     - 127:96
     - Epochs dropped since reset, counted when this epoch was published
   * - 1
     - 95:0
     - Channel mask, bit c for channel c
   * - 1
     - 127:96
     - Zero

The observable records of the channels in the mask follow the header in
ascending channel order. An epoch is written as one unit: header and all its
records, or nothing.

Observable record
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 3:0
     - Type, 0x1
   * - 0
     - 7:4
     - Lock flags (see the loop processor section)
   * - 0
     - 14:8
     - Channel
   * - 0
     - 15
     - Zero
   * - 0
     - 29:16
     - Prompt chip index within the period
   * - 0
     - 31:30
     - Prompt scale e: prompt I and Q below are the integration's coherent
       sums divided by 2^e (see the loop processor's latch records)
   * - 0
     - 63:32
     - Code fraction
   * - 0
     - 95:64
     - Carrier phase (fraction of a cycle times 2^32)
   * - 0
     - 127:96
     - Carrier cycles (two's complement)
   * - 1
     - 15:0
     - Prompt period number, low 16 bits
   * - 1
     - 31:16
     - Slip count
   * - 1
     - 63:32
     - Carrier word (Doppler) in force at the latch sample
   * - 1
     - 87:64
     - Prompt I of the last completed integration
   * - 1
     - 111:88
     - Prompt Q of the last completed integration
   * - 1
     - 127:112
     - C/N0 estimate

Acquisition result
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 3:0
     - Type, 0x3
   * - 0
     - 4
     - Band searched
   * - 0
     - 6:5
     - Number of valid peaks, 0 to 3
   * - 0
     - 15:7
     - Zero (format version 0 in bits 15:12)
   * - 0
     - 31:16
     - Search tag written with the command
   * - 0
     - 63:32
     - Noise floor
   * - 0
     - 95:64
     - Peak 1 power
   * - 0
     - 127:96
     - Peak 2 power
   * - 1
     - 31:0
     - Peak 3 power
   * - 1
     - 47:32
     - Peak 1 code phase in half chips
   * - 1
     - 55:48
     - Peak 1 Doppler bin, signed, relative to the centre
   * - 1
     - 71:56
     - Peak 2 code phase
   * - 1
     - 79:72
     - Peak 2 Doppler bin
   * - 1
     - 95:80
     - Peak 3 code phase
   * - 1
     - 103:96
     - Peak 3 Doppler bin
   * - 1
     - 111:104
     - Snapshot number the search used
   * - 1
     - 127:112
     - Zero

.. include:: interface/dma_rings.rst

Registers
---------

APB addresses are byte addresses of 32-bit registers. An access with
``paddr[1:0]`` not zero, to an address that decodes to nothing, a write to a
read-only register, a read of a write-only register, or a write that a unit
cannot take now answers PSLVERR and has no effect. Nothing reads as zero by
default. Byte strobes apply to RW registers; a write-only command register
acts only on the bytes whose strobe is set. Read-only means any write answers
PSLVERR. W1C bits clear where a one is written; a hardware set in the same
cycle as the clear wins.

Every access takes at least two cycles (setup and access). Global registers
answer in the access cycle; forwarded windows add wait states until the unit
answers, at most 64 cycles.

.. list-table:: Address map
   :header-rows: 1

   * - Range
     - Owner
     - Contents
   * - 0x00000-0x000ff
     - regs
     - Global registers
   * - 0x00100-0x001ff
     - regs
     - Interrupt status and enables
   * - 0x00200-0x002ff
     - sample_in
     - Sample input status and sign balance; width and gain pages from
       release 1.1
   * - 0x00300-0x003ff
     - dma
     - Ring registers, 0x40 per ring
   * - 0x00400-0x004ff
     - meas
     - Epoch generator and sequencer
   * - 0x00500-0x005ff
     - time
     - PPS and steering
   * - 0x00600-0x006ff
     - acq
     - Acquisition command and result
   * - 0x00800-0x008ff
     - meas
     - Restore slot, 64 words
   * - 0x01000-0x010ff
     - chan_sched
     - Scheduler status and engine busy counters
   * - 0x10000-0x15fff
     - per channel
     - Channel windows, 0x100 per channel (channel c at 0x10000 + 0x100 c)
   * - 0x20000-0x27fff
     - code_gen
     - Code RAM, 8,192 words

.. include:: interface/regs.rst

.. include:: interface/sample_in.rst

.. include:: interface/dma.rst

Channel windows
~~~~~~~~~~~~~~~

Channel c's window at 0x10000 + 0x100 c is shared by the units that hold the
channel's configuration. Configuration registers read and write the shadow
bank; a start makes the shadow bank active (see `Reconfiguration`_).

.. include:: interface/chan_sched.rst

.. include:: interface/code_gen.rst

The loop processor part (0x80-0xdf) is listed in its section. Offsets
0xe0-0xff belong to reconfiguration. Any other offset answers PSLVERR.

.. include:: interface/reconfig.rst

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Report
   * - A word tag that is not the previous tag plus 64 on any band, or a
       tag going backwards after a sample-domain reset
     - Time lost: every tracking channel halts, every open epoch is dropped
       whole and counted, the PPS output is disarmed, any acquisition
       snapshot is aborted. The ring restarts from the next word and takes
       time from its tag.
     - ERROR_STATUS bit 0 and, for each band out of sequence while another
       band was in sequence, bit 1 or 2
   * - A channel's lag reaches 158 blocks
     - The channel halts as overrun and leaves every open epoch
     - Channel STATUS bit 8, channel pending
   * - No epoch slot, or no ring space for an epoch
     - The epoch is dropped whole
     - Header drop count, EPOCH_STATUS bit 1
   * - No ring or staging space for a snapshot or acquisition record
     - The record is dropped
     - DROPS of the ring, status bit 1 of the class
   * - AXI error response
     - Ring stopped, later units in flight dropped
     - ERROR_STATUS bit 3, 4 or 5
   * - Lock lost while tracking
     - Lock flag cleared, slip count incremented
     - Channel STATUS bit 15
   * - Illegal APB access, or a request the unit cannot take now
     - PSLVERR, no effect
     - None

Concurrent requests
-------------------

Each unit section lists the outcomes of the requests that meet inside it.
These meet across units.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - APB write and hardware update of the same register (W1C status,
       DROPS, pending bits)
     - Hardware set wins over a clear; a counter write stores the written
       value plus the same-cycle increment.
   * - Two engines reading one ring, and the ring writer
     - Writer first, then the engines in round-robin order. Order is free and
       not visible in records.
   * - Two engines' loop events on one loop state RAM
     - Order between channels is free; events of one channel are kept in
       sample order by the scoreboard.
   * - APB write to the code RAM while a window generator reads it
     - The generator reads either the old or the new word; software changes
       only codes that no tracking channel uses.

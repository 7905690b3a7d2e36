Acquisition
-----------

The acquisition unit searches one code over a grid of Doppler bins and code
phases and reports the three strongest cells and the noise floor. It works
on a copy of the samples: a capture command stores a few milliseconds
of two bands, starting at one tick, in the two snapshot buffers, and every
search then reads one buffer of that snapshot. For each bin a wipe unit removes the carrier at
eight samples per cycle and decimates to two samples per chip, and the
correlator array correlates the decimated samples against every code phase
of a pass at once. Coherent sums are squared into a noncoherent store, and
the finished powers of each pass stream through the peak selector. A
handover turns a peak into a start of a tracking channel through the
sequencer of the measurement unit.

Nothing in a result depends on core cycles. A result is a function of the
snapshot samples, the search registers latched by the start command and the
code bank named there, and the transaction model reproduces every field.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Full build
     - Reduced build
   * - Lanes per pass (``AcqLanes``)
     - 1,024
     - 128
   * - Snapshot per buffer
     - 320 blocks (163,840 samples, 4 ms usable)
     - 80 blocks (40,960 samples, 1 ms usable)
   * - Milliseconds a search may use (``AcqSnapshotMs``)
     - 4
     - 1
   * - Code buffer
     - 10,240 chips
     - 10,240 chips

A millisecond of snapshot is 40,920 samples. The snapshot holds a few
samples more than the whole milliseconds, and a search does not read them.

Unit ports
~~~~~~~~~~

The unit ``lfg_acq`` sits in the core domain and has these ports besides
``clk`` and ``rst_n``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``tap_valid``, ``tap_words``
     - in
     - Word tap of the ring writer. ``tap_valid`` pulses with ``word_done``,
       and ``tap_words`` holds the sign halves of the words just written
       (band b in bits 128b+127 to 128b).
   * - ``status`` (``lfg_ring_status_if.dst``)
     - in
     - ``time_valid``, ``blk_done``, ``wr_tick`` and ``time_lost`` are used.
   * - ``fill`` (``lfg_fill_if.acq``)
     - out
     - Code buffer fill from the code generator's third path.
   * - ``rec`` (``lfg_rec_if.producer``)
     - out
     - Result records into the acquisition ring.
   * - ``reg_bus`` (``lfg_reg_if.unit``)
     - in
     - Register window 0x600-0x6ff.
   * - ``handover`` (``lfg_handover_if.acq``)
     - out
     - Start of a channel from a peak, to the measurement sequencer.
   * - ``irq_set``
     - out
     - ACQ_STATUS set pulses for bits 0, 3, 4, 5 and 6. Bits 1 and 2 come
       from the DMA.

The fill interface works like this. The unit holds ``req_valid`` with
``chan`` and ``active`` (1 for the active bank, 0 for the shadow) until
``req_ready``. The generator then sends the code, eight chips a beat with
chip 8w+j in bit j of beat w, one beat per ``data_valid`` and without
backpressure, and marks the last beat with ``data_last`` and the code length
in ``length``. A refused fill is a single beat with ``data_last`` and ``err``.

On the handover interface the unit holds ``req`` with ``chan`` and the start
image (``src_tick``, ``chip``, ``code_frac``, ``period`` and the
carrier and code words in ``words``) until the sequencer pulses ``ack``. The sequencer
later pulses ``done`` once for that request, with ``err`` and the
sequencer's ``cause`` when it failed.

Snapshot capture
~~~~~~~~~~~~~~~~

Writing ACQ_CMD with the capture bit starts a capture. The unit takes the
block after the one the ring writer is filling in the acceptance cycle,
B_cap, and sets T_snap = 512 x B_cap. In terms of the ring status, the
capture starts with the words after the first ``blk_done`` at or after the
acceptance cycle, and T_snap is ``wr_tick`` in that ``blk_done`` cycle. It
then copies, from every write of the ring writer from block B_cap on, the
band 0 word into buffer 0 and the band 1 word into buffer 1, until block
B_cap + 319 (79 in the reduced build) is complete. Both buffers are
therefore captured from the same tick. Sample
n of the snapshot (n counted from 0) is the sample at tick T_snap + n.

When the last block is written, the snapshot becomes valid, the snapshot
number increments (modulo 256) and ACQ_STATUS bit 4 sets. A capture takes
about 4 ms of receiver time (1 ms in the reduced build).

A time-lost pulse during a capture aborts it. The snapshot is then invalid,
since part of it is overwritten, and ACQ_STATUS bit 5 sets. A time-lost
pulse after a capture completed leaves the samples valid but marks the
snapshot stale, because its ticks belong to a time base that no longer
holds. A stale snapshot can still be searched, but no handover is taken
from it. The next capture clears the stale mark.

Search parameters
~~~~~~~~~~~~~~~~~

Writing ACQ_CMD with the search bit latches the search registers and starts
a search. Registers written after that affect the next search only. The
signal mode gives the chip rate:

.. list-table::
   :header-rows: 1

   * - Mode (SEARCH_CFG bits 3:2)
     - Chip rate
     - Snapshot samples per decimated sample (R)
     - Decimated samples per millisecond (M1)
     - Quantizer shift (Q)
   * - 0, BPSK
     - 1.023 Mchip/s
     - 20
     - 2,046
     - 3
   * - 1, BOC(1,1)
     - 1.023 Mchip/s
     - 20
     - 2,046
     - 3
   * - 2, BPSK
     - 10.23 Mchip/s
     - 2
     - 20,460
     - 1

The other parameters are these:

* the band b (SEARCH_CFG bit 0), whose samples are in buffer b;
* the code, which is the primary code of channel c's code configuration
  (SEARCH_CFG bits 14:8), from its shadow bank or its active bank (bit 16),
  with length L chips;
* K Doppler bins (BINS, odd), with bin k = 0 to K-1 at the carrier word
  ``W_k = CENTRE + (k - (K-1)/2) * STEP`` modulo 2^32, where CENTRE is
  DOPPLER_CENTRE (signed) and STEP is DOPPLER_STEP;
* the phase range, PHASE_COUNT half-chip phases from PHASE_FIRST, that is
  candidate i = 0 to PHASE_COUNT-1 has phase
  ``phi_i = (PHASE_FIRST + i) mod 2L``;
* the coherent length C (1, 2 or 4 ms) and the noncoherent count N (1 to 4),
  with C x N at most ``AcqSnapshotMs``;
* the coherent shift S (0 to 7);
* the search tag, copied into the result.

For the target case (a 1,023-chip BPSK code at 1.023 Mchip/s), K = 21,
STEP = 52,480 (500 Hz, that is 500 / 40.92 MHz x 2^32 rounded),
PHASE_FIRST = 0, PHASE_COUNT = 2,046, C = 1 and N = 4.

At 1.023 Mchip/s PHASE_COUNT may be up to 2L, and the search makes as many
passes of ``AcqLanes`` phases as it needs. At 10.23 Mchip/s the window is
searched in one pass, so PHASE_COUNT is at most ``AcqLanes``. Lanes of the
last pass beyond PHASE_COUNT are not candidates.

Aiding from the other buffer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The unit keeps, for each buffer, the best peak of the last successful search
on that buffer (its bin's carrier word W_o and its phase phi_o) and the
snapshot number it was searched on. With SEARCH_CFG bit 20 set, the search
takes its Doppler centre from the other buffer instead of DOPPLER_CENTRE:

.. code-block:: text

   CENTRE = ((W_o as signed) * AID_CAR_RATIO) >>> 30      (low 32 bits)

With bit 21 set, it takes its phase range from the other buffer instead of
PHASE_FIRST, centred on the scaled phase:

.. code-block:: text

   c           = ((phi_o * AID_CODE_RATIO) >> 16) + AID_CODE_OFFSET
   PHASE_FIRST = (c - (PHASE_COUNT >> 1)) mod 2L

Both ``mod 2L`` reductions give a value from 0 to 2L - 1 and are made by a
sequential reducer. As an example, an L5 search aided from an L1 C/A peak
uses AID_CAR_RATIO = round(2^30 x 115 / 154) = 801,820,193 and
AID_CODE_RATIO = 10 x 2^16, since both codes repeat every millisecond.
Aiding needs a result on the other buffer from the current snapshot. The
centre and first phase that a search used are readable in USED_CENTRE and
USED_FIRST.

Carrier wipe and decimation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bin k reads snapshot samples n = 0 to C x N x 40,920 - 1 of the buffer, with
i(n) and q(n) as +1 or -1 (a sign bit of 0 means +1). The wipe NCO starts
at phase 0 on sample 0 of every bin:

.. code-block:: text

   theta(n) = (n * W_k) mod 2^32
   idx      = theta(n) >> 29
   wi(n)    = i(n) * COS[idx] + q(n) * SIN[idx]
   wq(n)    = q(n) * COS[idx] - i(n) * SIN[idx]

COS is (2, 1, -1, -2, -2, -1, 1, 2) and SIN is (1, 2, 2, 1, -1, -2, -2, -1)
for idx = 0 to 7, the rotation by the phase at the middle of each eighth of
a cycle. The wipe turns the same way as in the engines, so a bin's carrier
word is the word a tracking channel would use for that Doppler. The search
has its own coarse table of eight phases and no dither, unlike the engines'
table of 32 phases (`Correlator arithmetic`_), because a search only needs
the power of a cell and no loop follows its phase. Decimated sample m sums R
consecutive wiped samples and quantizes each part to 3 bits:

.. code-block:: text

   sI(m) = sum of wi(n) for n = R*m to R*m + R - 1      (same for sQ, wq)
   qI(m) = clamp(sI(m) >>> Q, -4, 3)                     (3-bit code stored)
   vI(m) = 2 * qI(m) + 1                                 (odd, -7 to 7)

The array works with v, the odd level of each 3-bit code. A bin has
``C x N x M1`` decimated samples, for example 8,184 for 4 ms at
1.023 Mchip/s.

Code buffer and replica
~~~~~~~~~~~~~~~~~~~~~~~

At the start of a search the code generator's third path fills the code
buffer with chips 0 to L-1 of the primary code of the named channel and
bank. The secondary code is not applied. The bank is read during the fill
only, which ends when ACQ_STATE bit 3 sets. Software must not write that
bank of that channel before then.

The replica at half chip h (0 to 2L-1) is ``r(h) = 1 - 2 * code[h >> 1]``,
and in BOC(1,1) mode it is also negated when h is odd (the subcarrier is +1
in the first half of each chip and -1 in the second). A 1,023-chip code
therefore gives 2,046 half-chip phases.

The array holds the replica in a code shift register that moves one half
chip per decimated sample. Lane j of a pass sees the replica at
``phi + m``, where phi is the lane's phase.

Correlation and noncoherent sums
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For candidate phase phi in bin k, coherent interval t = 0 to N-1 covers the
decimated samples m = t x C x M1 to (t+1) x C x M1 - 1, and:

.. code-block:: text

   AI(t) = sum over the interval of vI(m) * r((phi + m) mod 2L)   (AQ: vQ)
   aI(t) = sat16(AI(t) >>> S)                                     (aQ: AQ)
   P(t)  = aI(t)^2 + aQ(t)^2
   E     = min(P(0) + ... + P(N-1), 2^32 - 1)

The coherent sums are 21-bit signed and cannot overflow (at most 81,840
samples of magnitude 7). Each squarer takes a 16-bit value, so P(t) is
at most 2^31. The noncoherent store keeps E in 32 bits and saturates at
2^32 - 1. With S = 0 a 1 ms coherent sum at 1.023 Mchip/s never saturates
(its magnitude is at most 14,322), and a 4 ms sum, or a 1 ms sum at
10.23 Mchip/s, saturates only for a far stronger input than a satellite
signal gives. A 50 dB-Hz satellite in the target case gives E of the order
of 2^22, well inside the store, where 20-bit entries would wrap.

E is the power of the cell (phi, k). The peak selector and the noise floor
see exactly the candidates of the phase range in every bin.

Peaks and noise floor
~~~~~~~~~~~~~~~~~~~~~

Candidates are offered to the selector in search order: bins in order k =
0 to K-1, and within a bin the candidates i = 0 to PHASE_COUNT-1 in order.
The selector holds up to three peaks, ordered by power. Two cells are close
when they are in the same bin and their phases differ by at most 2 half
chips around the code, that is ``min(|phi1 - phi2|, 2L - |phi1 - phi2|) <= 2``.
Cells more than one chip apart, or in different bins, are distinct. For
each candidate x with power E:

#. If a held peak is close to x and its power is at least E, x is dropped.
#. Otherwise every held peak close to x is removed, and x is inserted after
   the held peaks whose power is at least E (so an earlier candidate wins a
   tie), and only the first three are kept.

As an example, with candidates in one bin at phases 100 (power 900), 101
(1,000), 103 (950) and 400 (800), the peaks are 101 and 400. Phase 100 is
removed by 101, and 103 is dropped because 101 is close and stronger.

The noise floor is the mean power of every candidate of the search, rounded
down, ``floor(sum of E / (K x PHASE_COUNT))``. The sum is kept in 56 bits
and the quotient is formed by long division, one bit per cycle, after the
last candidate. It includes the peaks, which is a negligible bias for the
tens of thousands of cells of a normal search.

Results
~~~~~~~

A search that completes builds the result record of `Acquisition result`_
and offers it to the acquisition ring as one 2-beat unit. Peak fields hold
the peaks in order. The phase field of a peak is phi in half chips, and the
bin field is ``k - (K-1)/2``, signed. Unused peak entries (fewer than three
distinct cells) are all zero, and the record's peak count says how many are
valid. The same record is readable in RESULT0 to RESULT7, and it updates
the per-buffer memory used for aiding (a result without peaks leaves the
memory and ACQ_STATE bits 24 and 25 unchanged). ACQ_STATUS bit 0 pulses
when the record is offered, whether the DMA accepts it or drops it (a drop also sets
bit 1).

A search fails, and writes no record, when PHASE_FIRST is not below 2L,
PHASE_COUNT is above 2L, or, at 10.23 Mchip/s, PHASE_COUNT is above
``AcqLanes``. The check needs L and is made once the fill has started.
A failure sets ACQ_STATUS bit 6 and the cause in ACQ_STATE.

Handover
~~~~~~~~

A write of HANDOVER starts channel c from peak p of the last result. The
unit builds a state image in the restore slot layout of the measurement
section and passes it to the sequencer as a start of channel c:

.. list-table::
   :header-rows: 1

   * - Image word
     - Value
   * - T_src
     - T_snap of the result's snapshot
   * - Carrier phase, carrier cycles
     - 0, 0
   * - Prompt chip, code fraction
     - ``phi >> 1``, ``(phi & 1) << 31``
   * - Period number, secondary index
     - HO_PERIOD, 0
   * - Carrier word
     - W_k of the peak's bin
   * - Code word
     - ``clamp(HO_CODE_NOM + ((W_k as signed) * A) >>> s, 0, 0x4400_0000)``,
       with A and s from HO_AID, the sum taken modulo 2^32 as a signed
       number before the clamp (a sum of 0xf0bdd042 gives 0)
   * - Next epoch index
     - 0 (a start does not use it)

The prompt sits on half chip phi at T_snap because decimated sample 0
starts there. The sequencer then serves the start exactly as a software
start: it stamps B_eff, propagates the image from T_snap to tick 512 B_eff
with these words, seeks the code in the channel's shadow bank, initializes
the loops and releases the channel. Software must have written the
channel's shadow bank with the searched code and its loop settings first.
After the context write, the sequencer reads the started state, releases
the channel and offers that state to the snapshot ring with source 2 (see
`Snapshot record`_). The sequencer's ``done`` follows the offer.

ACQ_STATUS bit 3 pulses when the start is done, and bit 6 when the
sequencer reports it failed, with the sequencer's cause in ACQ_STATE. A
handover is reported in the acquisition registers only, not in
SEQ_STATUS.

The HANDOVER write latches the peak's phase and bin word, T_snap,
HO_CODE_NOM, HO_AID and HO_PERIOD, so writes to those registers after it
affect the next handover only. A is unsigned and the product with W_k is
formed in full before the shift. The unit takes a few cycles to build the
image before it raises ``req``, and ACQ_STATE bit 4 is set from the
accepting write until the sequencer's ``done``. The cause field keeps the
cause of the last failed handover until the next one fails or a core reset
clears it.

Search time
~~~~~~~~~~~

The search of the target case must take 520,000 core cycles or fewer from
the ACQ_CMD write that starts it to the ACQ_STATUS bit 0 pulse. The design
takes about 450,000 (449,123 measured by ``acq_search``). The wipe of one 4 ms bin takes 20,460 cycles, and the
array works on the previous bin from one half of the decimated ping-pong
buffer while the wipe fills the other. Each pass takes 8,184 array cycles
plus four drains of about 256 cycles, each draining eight lanes a cycle
through eight squarers into a store of eight 32-bit entries to a word, so
the two passes of a bin take about 18,400 cycles and stay behind the wipe.
The search is then 21 wipes (429,660 cycles), the array's work on the last
bin, the selector's last 1,024 candidates, the division and the record. The
code fill comes first. It takes 219 cycles at the code generator's port for
a 1,023-chip LFSR code, also when the third path is busy with a seek, since
the fill has a window generator of its own (`Acquisition fill`_). ``make
acq-speed`` also runs the target case with a channel start's seek in
progress when the fill begins, and measures the same 219 cycles for the
fill and 449,213 for the search.

At 10.23 Mchip/s the wipe runs at the array's rate of one decimated sample
per cycle, through a small FIFO and without the ping-pong buffer, so a bin
takes about 81,840 cycles plus drains for 4 ms. No target is set for it. In
the reduced build the array has 128 lanes and a full 1,023-chip search takes
16 passes per bin. Its time is measured but not held to the target.

CYCLES holds the cycles from the start command to the record offer of the
last search, which is how the test measures the target. The offer ends in
the cycle in which the DMA takes or drops the unit (``unit_ready``), and the
set pulse of ACQ_STATUS bit 0 follows in the next cycle. The acceptance
cycle of the command counts as cycle 0.

Acquisition registers
~~~~~~~~~~~~~~~~~~~~~

Unlisted bits read as zero and must be written as zero, and a write ignores
them. A write of a value outside a listed range answers PSLVERR and changes
nothing. Writes to the search registers are allowed during a search.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x600
     - ACQ_CMD
     - WO
     -
     - Bit 0 capture, bit 1 search. Setting both answers PSLVERR. See
       below for when each is refused.
   * - 0x604
     - ACQ_STATE
     - RO
     - 0
     - Bit 0 snapshot valid, bit 1 capture running, bit 2 search running,
       bit 3 code fill done for the running or last search, bit 4 handover
       with the sequencer, bit 5 snapshot stale, bits 10:8 cause of the last
       failed search (1 phase range, 2 code fill refused), bits 14:12 cause
       of the last failed handover (the sequencer's cause), bits 23:16
       snapshot number, bit 24 band 0 has a result on the current
       snapshot, bit 25 the same for band 1
   * - 0x608
     - SNAP_TICK_LO
     - RO
     - 0
     - T_snap of the current snapshot, bits 31:0
   * - 0x60c
     - SNAP_TICK_HI
     - RO
     - 0
     - T_snap bits 47:32 in 15:0
   * - 0x610
     - SEARCH_CFG
     - RW
     - 0
     - Bit 0 band, and with it the buffer, bits 3:2 signal mode (3
       answers PSLVERR), bits 14:8 code
       channel (at or above ``NumChannels`` answers PSLVERR), bit 16 code bank
       (0 shadow, 1 active), bit 20 aid the Doppler centre, bit 21 aid the
       phase range
   * - 0x614
     - DOPPLER_CENTRE
     - RW
     - 0
     - Carrier word of the centre bin, signed, cycles per sample x 2^32
   * - 0x618
     - DOPPLER_STEP
     - RW
     - 52,480
     - Carrier word step between bins, unsigned
   * - 0x61c
     - BINS
     - RW
     - 21
     - Bits 6:0 bin count K, odd, 1 to 127
   * - 0x620
     - PHASE_FIRST
     - RW
     - 0
     - Bits 14:0 first half-chip phase, 0 to 20,459
   * - 0x624
     - PHASE_COUNT
     - RW
     - 2,046
     - Bits 14:0 phases searched, 1 to 20,460
   * - 0x628
     - INTEGRATION
     - RW
     - 0x041
     - Bits 2:0 coherent length C in ms (1, 2 or 4), bits 6:4 noncoherent
       count N (1 to 4), bits 10:8 coherent shift S. C x N above
       ``AcqSnapshotMs`` answers PSLVERR. The reduced build resets to 0x011.
   * - 0x62c
     - TAG
     - RW
     - 0
     - Bits 15:0 search tag
   * - 0x630
     - AID_CAR_RATIO
     - RW
     - 0
     - Other buffer's carrier word to this buffer's, unsigned, x 2^30
   * - 0x634
     - AID_CODE_RATIO
     - RW
     - 0
     - Other buffer's half-chip phase to this buffer's, unsigned, x 2^16
   * - 0x638
     - AID_CODE_OFFSET
     - RW
     - 0
     - Bits 15:0 signed offset in half chips added to the scaled phase
   * - 0x640
     - HANDOVER
     - WO
     -
     - Bits 6:0 channel, bits 9:8 peak (0 to 2 for peaks 1 to 3; 3 answers
       PSLVERR)
   * - 0x644
     - HO_CODE_NOM
     - RW
     - 0x0666_6666
     - Code word at zero Doppler for handovers (1.023 Mchip/s by default)
   * - 0x648
     - HO_AID
     - RW
     - 0x0008_0000
     - Bits 15:0 ratio A, bits 20:16 shift s (8 to 31, lower answers
       PSLVERR), as the loop processor's AID register
   * - 0x64c
     - HO_PERIOD
     - RW
     - 0
     - Period number given to the started channel at T_snap
   * - 0x650
     - USED_CENTRE
     - RO
     -
     - CENTRE used by the running or last search, after aiding, undefined
       until the first search starts
   * - 0x654
     - USED_FIRST
     - RO
     -
     - Bits 14:0 PHASE_FIRST used by the running or last search, after
       aiding, undefined until the first search starts
   * - 0x658
     - CYCLES
     - RO
     - 0
     - Core cycles from the start command to the record offer of the last
       completed search
   * - 0x680-0x69c
     - RESULT0-7
     - RO
     - 0
     - The last result record, word w holding bits 32w+31 to 32w of the two
       beats taken as one 256-bit value with beat 0 in bits 127:0

Any other offset in 0x600-0x6ff answers PSLVERR.

These command writes answer PSLVERR and have no effect:

* a capture while a capture, a search or a handover is running, or while
  receiver time is not valid (no block completed since the core reset or
  the last time lost);
* a search while a capture or a search is running, with no valid
  snapshot, or with aiding set and no result of the other buffer on the
  current snapshot;
* a handover while a handover is with the sequencer, with no result since
  the last capture, on a stale snapshot, for a peak that the result does
  not hold, or for a channel at or above ``NumChannels``.

A handover that the scheduler refuses (the channel is not idle or halted,
for instance) is accepted on APB and then fails with cause 1.

Acquisition interrupts
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ACQ_STATUS bit
     - Set when
   * - 0
     - A search completed and its record was offered
   * - 1
     - The DMA dropped a result record
   * - 2
     - The acquisition ring passed its threshold (from the DMA)
   * - 3
     - A handover start completed
   * - 4
     - A capture completed
   * - 5
     - A capture was aborted by time lost
   * - 6
     - A search or a handover failed

Resets and concurrent commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A core reset stops any capture, search or handover without a report or a
record, invalidates the snapshot, forgets both buffers' results and
returns every register to its reset value (USED_CENTRE and USED_FIRST have
none). A handover already queued at the
sequencer is dropped with it, since the sequencer is reset too. The
register bus gives no ``ack`` while the core is in reset, and an access in
the first cycle after it is answered normally. A reset of the sample domain
alone reaches the unit as time lost (an abort of a running capture, or a
stale snapshot).

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Capture command in the cycle the ring writer completes a block
     - B_cap is taken from the block being filled before that cycle, so the
       capture starts at the next block boundary either way
   * - Time lost in the cycle the last snapshot block completes
     - The capture is aborted
   * - A search completes in the cycle a HANDOVER write is taken
     - The handover uses the result that was readable before that cycle
   * - A search command while a search runs
     - The command is refused until the running search's record is out,
       so an aided search uses the memory of every completed search
   * - Search register writes during a search
     - The running search keeps the values latched at its start

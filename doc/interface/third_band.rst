Third band (E5b)
----------------

This section is planned work for release 1.3 and is not built. The present
block has two bands and none of the ports, registers or fields below.

Band 2 carries the E5b band at 1,207.14 MHz (118 x 10.23 MHz), where
Galileo E5b, BeiDou B2b and GLONASS L3OC lie within the 40.92 MHz complex
bandwidth. They are BPSK at 10.23 Mchip/s with 10,230-chip codes, so every
signal on the band fits the modes of the first release, and a channel on band
2 may use any mode, as on the other bands. Band 1 stays L5/E5a. One front end
clocks all three bands, so they share the tick counter, every block starts at
the same tick on every band, and observables of all three are latched at one
sample.

Band 2 is built from the same modules as bands 0 and 1. It has its own input
registers, packer, FIFO, ring of 1,280 x 256, width mode, sign-balance monitor,
gain loop and gain output, and every rule of the sample input and of
`Two-bit samples and gain control`_ applies to it unchanged. ``NumBands`` is
3 in both builds. A front end with two bands ties band 2's inputs low and
leaves the band unused.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Reset value
     - Description
   * - ``e5b_i``, ``e5b_q``
     - in
     - 1 each
     - sample
     -
     - Band 2 (E5b) sign bits, sampled on every ``smp_clk`` rising edge
   * - ``e5b_i_mag``, ``e5b_q_mag``
     - in
     - 1 each
     - sample
     -
     - Band 2 magnitude bits
   * - ``e5b_gain``
     - out
     - 8
     - sample
     - 0x80
     - Gain word of band 2, as ``l1_gain`` and ``l5_gain``

The sample domain holds a third packer, FIFO write side and gain output
register. Resets act on band 2 exactly as on the other bands: a
sample-domain reset sets ``e5b_gain`` to 128, and a core reset leaves it
until the resend of `Two-bit samples and gain control`_.

Three bands in step
~~~~~~~~~~~~~~~~~~~

The ring writer takes one word from each of the three FIFOs and writes the
three together when every tag equals the expected tag, the previous tag plus
64. A block is complete when its eighth word of every band is written, so
``blk_done`` and the ring writer's tick serve all three bands, and every lag
counter, stamp and epoch follows them as before.

Any other tag is time lost for every band and every channel, because the
bands share one time base. The writer enters the time-lost state as the sample input section
describes, which halts every tracking channel, drops every open epoch,
disarms the PPS output and aborts a running capture. ``band_lost`` is three
bits wide. Bit b pulses with ``time_lost`` when band b's tag differs from
the expected tag while at least one other band's tag equals it, so a word
lost on one band names that band, and a change of the whole time base (a
sample-domain reset) names none. The writer then discards words that do not
start a block. When all three bands hold a block-aligned word, it discards
each one whose tag is older than the newest of the three, and it restarts
when the three tags are equal.

As an example, a word lost on band 2 at tag 0x1240 gives a band 2 head of
0x1280 against 0x1240 on bands 0 and 1. The writer pulses ``time_lost`` and
``band_lost[2]``, discards all three bands up to tag 0x1400 and writes those
three words as the first word of the next block, block 0xa. ERROR_STATUS
bits 0 and 8 set, WORD_LOST_E5B counts one, and every channel halts with
STATUS bit 9. A channel on band 2 also sets STATUS bit 10.

Each engine's read port selects among the three rings by the band of the
request (two bits). The select is registered at the ring outputs, so
``rdata`` and ``two_bit`` arrive exactly three cycles after ``gnt``, one
cycle later than in release 1.1. Each ring keeps its own read port and
serves at most 16 reads per 64 cycles, and reads of different rings are
granted together. The word tap to acquisition carries the sign halves of the
three words written, band b in bits 128b + 127 to 128b.

Channels on band 2
~~~~~~~~~~~~~~~~~~

A channel's band is two bits wherever it is held: the scheduler's
configuration banks, the context and descriptor, the ring read request, the
acquisition capture and the acquisition result. In the channel window the
band is CFG bits 4 and 0, band = 2 x bit 4 + bit 0, so every CFG value of
bands 0 and 1 keeps its meaning. A CFG write with band 3 answers PSLVERR and
changes nothing. The band stays fixed while a channel tracks: a commit
whose shadow band differs from the active band answers PSLVERR, as before.

The lag counters of band 2's channels count the blocks that the ring writer
completes, like every other lag. A ``band_lost[b]`` pulse sets STATUS bit 10
of the channels whose active band is b, in the same halt that time lost
causes. The scheduler's engine load does not change, since it depends on the
channel count and not on the bands.

A width switch or a gain step on band 2 changes the sums of every channel on
band 2 from its block on, by design. It changes nothing for channels on bands
0 and 1, whose records must be bit-identical to a run without the change,
while band 2's channels must equal the model and must not slip.

Acquisition with a band per buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit keeps its two snapshot buffers, 0 and 1. A capture fills each
buffer with the band that CAPTURE_CFG names for it, any two different bands,
and both start at T_snap. The bands of the current snapshot are readable in
CAPTURE_BANDS, and the reset value (band 0 in buffer 0, band 1 in buffer 1)
gives the capture of earlier releases.

A search names a buffer in SEARCH_CFG bit 0, and its band is the one the
buffer holds. The per-band memory of the last result becomes a per-buffer
memory. Aiding takes the Doppler centre and the phase window from the last
result on the other buffer of the same capture, scaled by the programmed
ratios, so L1 aids E5a in one capture and E5b in another. For an E5b search
aided from an L1 C/A result, AID_CAR_RATIO is round(2^30 x 118 / 154) =
822,737,242 and AID_CODE_RATIO is 10 x 2^16, since both codes repeat every
millisecond. ACQ_STATE bits 24 and 25 tell whether buffer 0 and buffer 1
have a result on the current snapshot.

The result record takes format version 1, which names both the buffer and the
band. Beat 0 holds the buffer in bit 4, the band in bits 9:8 and 1 in bits
15:12, with zero in bits 7 and 11:10, and every other field is that of
version 0. With the reset CAPTURE_CFG the buffer bit equals the band, as bit
4 did before.

A search finds the primary code phase only. A pilot with a long secondary code
(100 bits on the E5b and E5a pilots) that starts with the wrong secondary
index sees its wiped prompt change sign on about half of its periods, and its
pure PLL cannot lock. The handover image therefore takes its secondary index
from HO_SEC, the index of the prompt's period at T_snap, which software
derives from receiver time and the peak's code phase. The start propagates it
with the period count, as for every start and restore, so the channel's
secondary index at B_eff is ``(HO_SEC + q) mod SEC_LEN`` for the q periods
the prompt passes from T_snap. With HO_SEC at 0 a handover is that of release
1.1. The unit does not compare the channel's band with the result's band, and
software sets the channel's CFG band to the band of the result before the
HANDOVER write.

Registers
~~~~~~~~~

Band 2's width and gain page is at 0x2c0, 0x40 after band 1's, with the
offsets and fields of band 0's page plus 0x80 (WIDTH at 0x2c0 to GAIN_TICK_HI
at 0x2f0). The other new registers are these:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x21c
     - BAL_I_E5B
     - RO
     - 0
     - Band 2 positive sign-I count of the last window
   * - 0x220
     - BAL_Q_E5B
     - RO
     - 0
     - Band 2 positive sign-Q count
   * - 0x224
     - WORD_LOST_E5B
     - RO
     - 0
     - Bits 15:0 count of ``band_lost[2]`` pulses, saturating
   * - 0x65c
     - CAPTURE_CFG
     - RW
     - 0x10
     - Bits 1:0 band of buffer 0, bits 5:4 band of buffer 1. A write that
       names band 3 or the same band twice answers PSLVERR. Read by the
       next accepted capture.
   * - 0x660
     - CAPTURE_BANDS
     - RO
     - 0x10
     - Bands of the buffers of the current snapshot, in the layout of
       CAPTURE_CFG, taken from CAPTURE_CFG when a capture is accepted
   * - 0x664
     - HO_SEC
     - RW
     - 0
     - Bits 6:0 secondary code index of the prompt's period at T_snap,
       copied into word 7 of the handover image and latched by the HANDOVER
       write like HO_PERIOD

The six sign-balance counts of a window change together. In the sample
input window, offsets 0x228-0x23f, 0x274-0x27f, 0x2b4-0x2bf and 0x2f4-0x2ff
answer PSLVERR. In the acquisition window, 0x63c, 0x668-0x67c and 0x6a0-0x6ff
do.

These fields of existing registers change:

.. list-table::
   :header-rows: 1

   * - Register
     - Change
   * - ID (0x000)
     - Reads 0x4c464713 (version 1.3)
   * - ERROR_STATUS, ERROR_ENABLE (0x128, 0x12c)
     - Bit 8 band 2 word lost, bit 9 band 2 gain at a limit (set with band
       2's GAIN_STATUS bit 17 or 18)
   * - Channel CFG (0x10)
     - Bit 4 is the high bit of the band
   * - SEARCH_CFG (0x610)
     - Bit 0 names the buffer instead of the band
   * - ACQ_STATE (0x604)
     - Bits 24 and 25 refer to buffers 0 and 1 instead of bands 0 and 1

No interrupt output is added. The acquisition result is the only record
that holds a band, and the only one whose layout changes. The observable
record, the epoch header and the snapshot record keep their layouts.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Word lost on band 2 while bands 0 and 1 are in sequence
     - Time lost as for any band, ``band_lost[2]``, ERROR_STATUS bits 0 and
       8
   * - Words lost on two bands at once, the third in sequence
     - Time lost, with both lost bands reported
   * - CAPTURE_CFG write while a capture runs
     - The running capture keeps its bands, and the next one takes the new
       value
   * - Search command on one buffer while a search of the other buffer
       runs
     - The command is refused until the running search's record is out,
       as for two bands, so an aided search uses the memory of every
       completed search
   * - HO_SEC written after a HANDOVER write
     - The handover keeps the value latched by its write
   * - WIDTH or gain write on band 2 and a commit of a channel on band 0
       in one cycle
     - Both get the same B_eff and act as they would alone, and the
       channel's records do not change with the width or gain of band 2

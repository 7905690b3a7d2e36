Sample input
~~~~~~~~~~~~

The sign and magnitude bits of every band are registered on every rising
edge of ``smp_clk``, and the tick counter advances by one per edge. A word of
256 bits (`Sample format`_) is pushed into its band's FIFO after its 64th
sample, tagged with the tick of its first sample, so words always start on a
multiple of 64 ticks. After a
sample-domain reset the first word has tag 0. A word that finds its FIFO full,
or the core side in reset, is lost, and the core sees the gap in the tags.

The ring writer takes one word from each band and writes them together when
every tag equals the expected tag, the previous tag plus 64. A band in one-bit mode
has the magnitude half of its word written as zeros, and the ring keeps the
width in force for each slot (`Width mode`_). Word address
``8 s + w`` of each ring holds word w of the block in ring slot s, where w is
bits 8:6 of the tag. The slot counter starts at 0 after a core reset and
moves on after the eighth word of a block. ``word_done`` pulses in the cycle
after the write, with ``wr_tick`` already advanced, so a read granted in that
cycle returns the new word.

Any other tag makes the writer enter the time-lost state: ``time_lost``
pulses, ``time_valid`` falls in the same cycle and ``band_lost[b]`` pulses as
well when band b was out of sequence while another band was in sequence. The
writer then discards words that do not start a block. When every band holds
a block-aligned word it discards each one older than the newest, and
restarts on them when the tags are equal. Those words are written as word 0
of the next slot in order (a slot left
incomplete is reused), ``time_valid`` rises with its ``word_done``, and block
numbers continue from its tag. A core reset leads to the same search without
a ``time_lost`` pulse. Receiver time wraps at 2^48 without any of this, since
2^48 - 64 followed by 0 is in sequence.

As an example, a word lost on band 0 at tag 0x1240 gives a band 0 head of
0x1280 against 0x1240 on band 1. The writer pulses ``time_lost`` and
``band_lost[0]``, discards both bands up to tag 0x1400 and writes that pair
as the first word of the next block, block 0xa.

Each engine reads the rings through its own port. ``gnt`` is given in the
cycle of the request when the port may go ahead, and ``rdata`` arrives with
``rvalid`` exactly two cycles after ``gnt``, together with ``two_bit``, the
width recorded for the slot of the word read. Slot widths, like the ring
words, are kept through a core reset. In a cycle in which the writer
writes, no read is granted. Reads of different rings are granted together,
and two reads of one ring are granted to the engines in turn.

The word tap to acquisition carries the sign half of each word written, one
cycle after the write. Each band's gain block receives every
word as captured, before its magnitudes are cleared, with the tick of its
first sample, a restart flag on the first word after a core reset or a time
lost, the block completions and the stamp that a register write taken in
the same cycle gets.

The sign-balance monitor counts, for each band, the samples with a positive
sign-I (bit 0) and with a positive sign-Q among the words written to the
ring. A window covers 2^N words. It starts at the core reset and again at any
accepted write of BAL_CTRL, and the totals of the last complete window are
held until the next window completes. A word written in the three cycles
before such a write may be left out of both windows.

.. list-table:: Sample input registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x200
     - BAL_CTRL
     - RW
     - 0x0a
     - Bits 4:0 window length N, the window is 2^N words. N from 1 to 20;
       other values answer PSLVERR and change nothing.
   * - 0x204
     - BAL_SEQ
     - RO
     - 0
     - Windows completed, modulo 2^32
   * - 0x208
     - BAL_I_L1
     - RO
     - 0
     - Band 0 positive sign-I count of the last window
   * - 0x20c
     - BAL_Q_L1
     - RO
     - 0
     - Band 0 positive sign-Q count
   * - 0x210
     - BAL_I_L5
     - RO
     - 0
     - Band 1 positive sign-I count
   * - 0x214
     - BAL_Q_L5
     - RO
     - 0
     - Band 1 positive sign-Q count
   * - 0x218
     - WORD_LOST
     - RO
     - 0
     - Bits 15:0 band 0 and 31:16 band 1 counts of ``band_lost``
       pulses, saturating

The four counts of a window change together. Software that needs a
consistent set reads BAL_SEQ before and after them.

The 799-block rule of `Width mode`_ counts the blocks completed since a
switch by block number, n - (B_eff - 1) for the last completed block n, as
the transaction model does. Blocks that a time lost skips therefore count.
After a sample-domain reset, which restarts the block numbers, the count is
negative and the rule stays in force until the count reaches 799.

The width and gain pages of the bands follow at 0x240 and 0x280, as
`Two-bit samples and gain control`_ lists them. The width registers
at 0x240-0x24f and 0x280-0x28f are answered here, and
0x250-0x27f and 0x290-0x2bf go to the band's gain block, which
answers PSLVERR at 0x274-0x27f and 0x2b4-0x2bf. Any other
offset in 0x200-0x2ff answers PSLVERR.

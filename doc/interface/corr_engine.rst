Correlator engine
-----------------

Each of the two engines (``lfg_corr_engine``, parameter ``EngineId`` 0 or 1)
correlates one burst at a time, eight samples of one channel per cycle, so a
512-sample burst takes 64 cycles. It keeps no channel state between bursts:
the descriptor brings the engine-owned context, the loop words, the chip
window and the eight sample words, and the write-back returns the context at
the end of the block. The arithmetic is exactly that of `Correlator
arithmetic`_. This section adds what a neighbour or a testbench can see of
the engine's timing.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``clk``, ``rst_n``
     -
     - Core clock and synchronized core reset
   * - ``burst``
     - ``lfg_burst_if.engine``
     - Descriptor and samples in, write-back and ``busy`` out
   * - ``evt``
     - ``lfg_evt_if.engine``
     - Dump and latch events, never stalled

Descriptor slots
~~~~~~~~~~~~~~~~

The engine holds two descriptor slots. A descriptor is taken in a cycle with
``desc_valid`` and ``desc_ready`` high and fills the next slot in turn. Its
per-burst constants (multiples of the carrier and code words, tap offsets,
end-of-burst carrier and code fraction) are formed in the two cycles after
it is taken. A slot is free again in the cycle of its burst's write-back.
``desc_ready`` comes straight from a register: it is high while the next
slot in turn is free, rises the cycle after a write-back frees it, and falls
the cycle after an accept that leaves no slot free. It falls at the first
clock edge of a reset, so it can still be high in the first cycle in which
``rst_n`` is low. It is low from the second cycle of the reset to the first
cycle after reset ends, and high from the second. A descriptor offered in
the first cycle of a reset is not taken, and the scheduler, which shares the
core reset, drops it at the same edge.

Bursts are processed in the order their descriptors were taken. The
scheduler must not give the engine a channel that is already in one of its
slots (ordering rule 2 already forbids it).

Timing
~~~~~~

Take T0 as the first cycle in which ``busy`` is high for a burst. ``busy`` is
then high in exactly the 64 cycles T0 to T0 + 63, one group of eight samples
per cycle, and group g holds samples 8g to 8g + 7.

.. list-table::
   :header-rows: 1

   * - What
     - Cycle
   * - First ``busy`` cycle, engine idle, descriptor taken in cycle t
     - T0 = t + 4
   * - First ``busy`` cycle of the next burst, its descriptor taken in cycle t
     - The later of T0 + 65 and t + 4
   * - Event for sample n (dump or latch)
     - T0 + (n >> 3) + 7
   * - Second event, when the dump and the latch fall in the same group
     - T0 + (n >> 3) + 8
   * - ``wb_valid``
     - T0 + 72
   * - ``desc_ready`` high again for the slot of this burst
     - T0 + 73

So a dump or latch event leaves 11 + (n >> 3) cycles after the descriptor is
taken by an idle engine. Back-to-back bursts have one idle cycle between the
last group of one and the first group of the next, as long as the scheduler
hands over the next descriptor no later than the first idle cycle (T0 + 64).
With bursts back to back, the slot of the previous burst is free from
T0 + 8, so the scheduler has until T0 + 64 to fill it. The engine is busy
64 of every 65 cycles at full load.

The next burst's first event can come in the same cycle as the previous
burst's ``wb_valid``. A burst's own events always come before its write-back.

Events
~~~~~~

Events leave in sample order, one per cycle. A burst has at most one dump and
one latch. When both fall on one sample the dump goes first, and when they
fall in one group of eight the later one leaves one cycle after the earlier.
The dump sample follows `Dump`_. Because ``P(0) >> 32`` is always 2, only a
flagged W of 2 needs the prompt of the sample before the block, and
``P(-1) >> 32`` is 1 when ``code_frac`` is below ``code_fw`` and 2 otherwise.
A W of 1 therefore never dumps, a W of 2 dumps on sample 0 only when
``code_frac < code_fw``, and a W of 3 or more dumps on the first sample with
``P(n) >> 32 >= W``, or not at all when no sample of the burst reaches it.
The latch follows any flagged W that ``P(L) >> 32`` has reached, so it lands
in the new period even when the previous burst made the dump.

As an example, take ``code_fw`` = 0x0666_6666 and a burst with
``code_frac`` = 0x3343_3400 whose window flags W = 15. ``P(511) >> 32`` is 14
and ``P(512) >> 32`` is 15, so the start lies exactly at the end of the
block and the burst does not dump. The base moves 13 chips, and the next
burst of the channel gets W = 2 with ``code_frac`` = 0x0010_0000. That
fraction is below ``code_fw``, so the next burst dumps on its sample 0 with
exactly the sums the first burst wrote back.

.. list-table:: Event fields
   :header-rows: 1

   * - Field
     - Dump
     - Latch
   * - ``kind``
     - ``EVT_DUMP``
     - ``EVT_LATCH``
   * - ``chan``, ``bank``
     - From the descriptor
     - From the descriptor, and ``sw.bank`` for a new sample of a switched
       burst
   * - Payload
     - ``period`` = base period of the descriptor, ``partial`` = the
       descriptor's partial flag, ``sums`` = the ten sums of the ending
       period (index 2 x tap + 0 for I, + 1 for Q, taps very early to very
       late), ``sw`` = 1 when the window is switched, ``rate`` = the
       descriptor's ``sw_rate`` then and ``RATE_SAME`` otherwise. Release
       1.1 adds ``two_bit``, the descriptor's width bit
     - ``epoch`` = the descriptor's next epoch index, carrier cycles and
       phase at sample L, prompt period, chip and fraction at L, carrier and
       code words of the burst (``sw_code_fw`` for a new sample of a burst
       that makes the switch dump of a chip-rate change); ``pad`` is zero

Write-back
~~~~~~~~~~

``wb_valid`` pulses once per taken descriptor with ``wb.chan`` and the
engine-owned context at the end of the block.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``car_cycles``, ``car_phase``
     - ``{cycles, phase} + 512 * car_fw`` (sign-extended, modulo 2^64)
   * - ``code_frac``
     - Low 32 bits of ``code_frac + 512 * code_fw``, or of E at a chip-rate
       change (see `End of burst`_)
   * - ``code``
     - ``window.next``, the code state at the next window base
   * - ``acc``
     - Sums of the period running at the end of the block
   * - ``next_epoch``
     - Plus one when the descriptor asked for a latch
   * - ``partial``
     - Cleared when the burst dumped, otherwise as given
   * - ``events``
     - Number of events the burst emitted (0 to 2)
   * - ``sw_dump``
     - 1 when the burst made the switch dump

Bank switch
~~~~~~~~~~~

A descriptor whose window is switched brings the new bank's spacing, BOC flag
and code word (``sw_spacing``, ``sw_boc``, ``sw_code_fw``) besides the old
ones. The engine takes sample n as new when n is at or after the window's
``sw_sample``, which the generator found as the first sample whose prompt
reaches W. Because the prompt only grows, this is the same as
``P(n) >> 32 >= W``, and it lets every stage know a sample's bank from its
index alone. The switch changes no timing of the table above.

When the burst makes the switch dump of a chip-rate change, the lanes after the
switch sample, and the groups after its group, step at V2. A burst whose
switch start was dumped by the burst before keeps its own code word, because
the loop update of the switch dump has already given it V2. The setup stages
form j x V2, the lane offsets of the switch group and the step out of that
group. Lane j of the switch group, with the switch lane l, sits at
``min(j, l) * code_fw + max(j - l, 0) * V2`` from the group base, and the
step is ``l * code_fw + (8 - l) * V2``. The first setup stage forms each of
the small multiples with one add, from operands that the switch lane picked
when the descriptor was taken, and the second stage adds each pair. The
first stage then steps the group base by 8 x ``code_fw``, by that step or by
8 x V2, and the code fraction after the last group is the low word of E,
which the write-back takes. We check in simulation that the
window's ``advance`` is the number of chips the burst moves.

Pipeline
~~~~~~~~

Every stage holds at most one 32-bit add on its longest path, so nothing
wider than 32 bits is added in one cycle. We keep the carrier as a 32-bit
phase plus a 10-bit count of cycles gained since the burst start, and the
prompt position as a 32-bit fraction plus an 8-bit chip index. Each high part
is added one stage after its low word, from the registered carry. The full
32-bit cycle count is needed only for a latch and is formed in stage 4.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Setup 1 and 2
     - j x ``car_fw`` and j x ``code_fw`` for j = 0 to 7 with shifts and one
       add, the same for the latch lane, tap offsets +2d, +d, -d, -2d,
       end-of-burst carrier and code fraction, base period + 1, next epoch +
       latch, ``code_frac - code_fw`` for ``P(-1)`` and from it whether the
       burst may dump, tap offsets of the new spacing, j x V2, the switch
       group's lane offsets and the step out of it
   * - 1
     - Group issue, carrier phase and code fraction step by 8 x word (or the
       switch step or 8 x V2), cycle offset and chip index follow from the
       carry. The step and the lane offsets of the next group are picked
       here (at the burst start for group 0), so each add reads registers
   * - 2
     - Eight sample carrier phases (their top twelve bits kept, to which the
       next stage adds the dither for the wipe index) and code fractions,
       latch carrier phase
   * - 3
     - Sample chip indices, 32 tap fractions with each sample's bank's
       offsets, the high parts of those offsets, latch cycle offset
   * - 4
     - Tap chip indices, window chip select with the boundary chips, BOC
       half-chip of each sample's bank, period-start compare (for the dump
       split only when the burst may dump), latch cycle count, chip and
       period
   * - 5
     - Wipe, 80 products (9 bits, magnitude at most 204), split at the dump
       sample, first adder level (10-bit pair sums)
   * - 6
     - Rest of the 20 adder trees (12-bit sums, magnitude at most 1,632)
   * - 7
     - 24-bit saturating accumulators and dump sums
   * - Output
     - Event register and hold register, write-back register

The widths of stages 5 to 7 hold the two-bit samples of `Correlator
arithmetic with two-bit samples`_ on the 32-phase table. The wipe looks up
each of its two terms from the index, the sign and the magnitude bit, so it
costs one add. On a one-bit block a product is at most 68 in magnitude and a
group sum at most 544, and a long period can reach the accumulator limits
on either width.

Reset
~~~~~

A core reset empties both slots and drops any burst in flight. No event and
no write-back of a dropped burst appear after the reset, and no descriptor is
taken while ``rst_n`` is low.

Checks
~~~~~~

A bound checker asserts, in every simulation: that ``desc_valid`` and the
descriptor hold until taken, that ``desc_ready`` is low from the second
cycle of a reset, that no descriptor is taken into a full engine, that the
code word is at most ``0x4400_0000``, exactly one write-back per descriptor
within 160 cycles and only after all its events,
events in burst order with the dump and latch counts that the descriptor
implies and in sample order, ``busy`` high for exactly 64 cycles per burst,
and at most four idle cycles while a taken descriptor waits. For the bank
switch it asserts that a switched window has its period start inside and the
switch sample worked out from the descriptor, that the window's ``advance``
equals the chips the burst moves, that a dump carries ``sw`` exactly in a
switched burst, and that ``sw_dump`` is set exactly when a switched burst
dumped (so at most one switch dump per burst).

For the sample width it asserts that a one-bit block has no magnitude bit
set, that every group of a burst has the width of its descriptor and the
dump carries it, that each wiped part is a value the table gives for its
width and each group sum at most eight times the largest (68 and 204), and
that a sum saturates only when it started the burst within 512 times that
largest part of the limit (34,816 on a one-bit block, 104,448 on a two-bit
block).

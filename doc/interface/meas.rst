Measurements
------------

The measurement unit keeps the epoch grid, collects one latch record per
channel and epoch into epoch slots, and hands every complete epoch to the
observable ring as one unit. It also runs the sequencer, which places a
channel on block B_eff with its phases propagated from the source tick of a
state image, records a channel's state image as a snapshot, and rolls a
channel back from a guard slot.

Epoch grid
~~~~~~~~~~

Epoch ticks are kept as 80-bit fixed-point values, 48 bits of tick and 32 bits
of fraction. With P the integer period (EPOCH_PERIOD) and F the fraction
(EPOCH_FRAC) in force when epoch e is reached:

.. code-block:: text

   X(first) = FIRST * 2^32
   X(e + 1) = (X(e) + (P + S_e) * 2^32 + F) mod 2^80
   T_e      = X(e) >> 32

S_e is the phase step taken when epoch e is reached, and zero at every other
epoch.

The writer reaches T_e at the ``word_done`` of the word that holds T_e, that
is the cycle in which ``wr_tick`` becomes ``(T_e & ~63) + 64``. In that cycle
epoch e opens and epoch e + 1 is fixed from the P and F then in force, so
every epoch tick is fixed at least P - 64 ticks before the writer reaches it.
Exactly one epoch is fixed and not yet reached while the grid runs. As an
example, with FIRST = 100,000, P = 40,920 and F = 0x8000_0000 the ticks are
100,000, 140,920, 181,841, 222,761 and 263,682.

The grid is armed at the first ``word_done`` with ENABLE set, no epoch fixed
and not reached, and receiver time valid. If FIRST - ``wr_tick`` (modulo 2^48,
as a signed value) is at least P, the first epoch is fixed at FIRST with index
NEXT_INDEX. Otherwise ENABLE clears, GRID_STATUS bit 1 sets and nothing is
fixed. Clearing ENABLE stops the grid after the epoch already fixed, which is
still reached, latched and published. Setting it again before that epoch is
reached continues the grid as if it had never been cleared.

Software steers the grid through the period fraction and the phase step, and
both act only on epochs not yet fixed. EPOCH_FRAC (like EPOCH_PERIOD) is read
when an epoch is reached. A signed step S from -20,460 to +20,460 ticks
written to GRID_STEP waits, with GRID_STATUS bit 3 set, until the next epoch
is reached and is then added once, to the interval of the epoch fixed there.
Every later epoch moves with it. The first epoch of an arm takes no step,
since FIRST places it. A write to GRID_STEP while a step waits, or with a
value out of range, answers PSLVERR, and time lost cancels a waiting step. As
an example, at 1 kHz with F = 0 a step of -1,234 written after epoch 7 is
fixed gives T_8 - T_7 = 39,686 and leaves every other interval at 40,920.
With a step, every epoch is still fixed at least 20,396 ticks before the
writer reaches it.

Each time an epoch is fixed, ``epoch_fix_valid`` pulses for one cycle with
``epoch_fix_index`` and ``epoch_fix_tick`` (the index and T_e), in the first
cycle in which the new table entry is visible. The first epoch of an arm
pulses too. The time unit schedules the PPS output from these pulses. A pulse
in the cycle of ``time_lost`` belongs to the epoch that time lost withdraws.

Epoch indices count from 0 after reset and never restart, so a channel's next
epoch index stays meaningful across a stop and a new arm. NEXT_INDEX is the
index that the next fixed epoch takes.

The scheduler sees the last four fixed epochs in ``lfg_epoch_if.entry``, the
newest in entry 0. Each fix shifts the table by one. An entry holds the
index and the integer tick T_e and stays until four newer epochs are fixed.

Epoch slots
~~~~~~~~~~~

Eight epoch slots are used in ring order. When the writer reaches T_e the
epoch takes the next slot if fewer than eight are in use, with its expected
mask taken from ``member`` in that ``word_done`` cycle. If all eight are in
use the epoch is dropped whole and counted. An epoch whose expected mask is
empty is complete at once and is published as a header with no records.

A latch record with epoch index e from channel c is written into the open
slot of epoch e when c is still owed there. The record is stored two cycles
after ``latch.valid`` and never waits. A latch for an epoch with no open
slot, or from a channel that is not owed, is ignored. The checker reports it
as a design error unless the channel halted after the epoch opened, the
epoch was dropped for want of a slot, or time was lost just before.

A ``halt_valid`` for channel c removes c from the owed set of every open
epoch. A record that c delivered before the halt stays in its epoch. A latch
and a halt of the same channel in the same cycle count as the latch first, so
the record is kept. A latch from c in any later cycle is ignored.

An epoch is complete when no channel is owed. Epochs are published strictly
in the order they opened, so a complete epoch waits behind an older open one.
The oldest complete epoch is offered to ``obs_rec`` as one unit of
2 + 2 n beats (n records). When the DMA accepts it, the header and then the
records of the channels present, in ascending channel order, are streamed at
the DMA's pace and the slot is freed after the last beat. When the DMA drops
it, the slot is freed at once and the drop is counted. Eight slots hold five
finished and three open epochs at 1 kHz, so a 5 ms DMA stall drops nothing.

The header count is n, the tick is T_e, the index is e, the mask is the set of
channels present, and the drop field is DROPPED at the cycle the unit is
accepted. The observable record is built from the ``obs_t`` of the latch as
listed below; the period field takes the low 16 bits of ``code_period``.

.. list-table::
   :header-rows: 1

   * - Record field
     - Taken from
   * - Lock flags, channel
     - ``obs.lock``, ``obs.chan``
   * - Chip, code fraction
     - ``obs.core.chip``, ``obs.core.code_frac``
   * - Carrier phase, carrier cycles
     - ``obs.core.car_phase``, ``obs.core.car_cycles``
   * - Period, slip count, carrier word
     - ``obs.core.code_period[15:0]``, ``obs.slips``, ``obs.core.car_fw``
   * - Prompt I, prompt Q, prompt scale, C/N0
     - ``obs.prompt_i``, ``obs.prompt_q``, ``obs.pscale``, ``obs.cn0``

EPOCH_STATUS bit 0 (``epoch_irq_set[0]``) pulses when the DMA accepts an epoch
and bit 1 (``epoch_irq_set[1]``) for every epoch dropped. Bit 2 comes from
the DMA. The other bits of ``epoch_irq_set`` stay low.

Time lost
~~~~~~~~~

A ``time_lost`` pulse drops every open epoch whole, and each one is counted
when its slot comes up in ring order. Epochs already complete are still
published. The epoch that was fixed and not reached is withdrawn and its
index is given to the first epoch of the next arm. The epoch table empties,
ENABLE clears and GRID_STATUS bit 2 sets. Software re-arms the grid with a
new FIRST once receiver time is valid again.

Sequencer
~~~~~~~~~

The sequencer places a channel on a block with a given state and records a
channel's state. It serves six kinds of request, one at a time:

.. list-table::
   :header-rows: 1

   * - Request
     - Source
     - Result
   * - Start, restore
     - SEQ_CMD and the restore slot
     - SEQ_STATUS, ``snap_irq_set`` bit 3 or 4
   * - Handover start
     - ``handover`` from the acquisition unit
     - ``handover.done``, then a snapshot record with source 2
   * - Software snapshot
     - ``rcfg`` kind ``RSEQ_SOFT_SNAP`` (SNAP_CMD)
     - Snapshot record with source 0, ``rcfg.done``
   * - Guard snapshot
     - ``rcfg`` kind ``RSEQ_GUARD_SNAP`` (arming of a guarded commit)
     - Guard slot, a record with source 1 when ``to_ring`` is set,
       ``rcfg.done``
   * - Rollback
     - ``rcfg`` kind ``RSEQ_ROLLBACK``
     - ``rcfg.done``

Requests wait in a queue of eight in the order they were taken, and
rollbacks wait in a queue of their own, eight deep, that is always served
first. A rollback therefore overtakes every request that is waiting, but
never the one in service. Within one cycle a request from ``rcfg`` or
``handover`` is taken ahead of a SEQ_CMD write, and ``rcfg`` ahead of
``handover``.

The unit has these ports for the sequencer besides ``ctx``, ``seek`` and
``init``:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``rcfg`` (``lfg_rcfg_seq_if.seq``)
     - in
     - Snapshots and rollbacks from the reconfiguration unit
   * - ``handover`` (``lfg_handover_if.seq``)
     - in
     - Starts from the acquisition unit
   * - ``image`` (``lfg_loop_image_if.seq``)
     - out
     - Loop state image of a parked channel, from the loop processor
   * - ``snap_rec`` (``lfg_rec_if.producer``)
     - out
     - Snapshot records to the snapshot ring

The requester holds ``req`` with its fields, and ``ack`` is high in the
cycle the request is taken, so the requester drops or changes ``req`` in
the next cycle. A rollback is taken while fewer than eight rollbacks wait,
and any other request while at most six entries of the queue are in use,
which keeps room for a SEQ_CMD write. The fields of a handover are copied
when it is taken. When a request from ``rcfg`` is finished, ``done``
pulses for one cycle with ``done_kind``, ``done_chan`` and ``done_err``,
and a handover gets ``done`` with ``err`` and ``cause``. The next request
can be taken in the cycle of that pulse.

A ``cancel`` drops every guard snapshot of ``cancel_chan`` that is still
waiting, including one taken in the same cycle. It gives no ``done`` and
touches nothing else, and a guard snapshot already in service runs to the
end.

Start and restore
^^^^^^^^^^^^^^^^^

Software writes the channel state image into the restore slot and then
writes SEQ_CMD with the channel and the kind. The restore slot and SEQ_CMD
are locked from the SEQ_CMD write until the request completes, and writes
to either answer PSLVERR in that time. A handover runs the same steps as a
start with the image that the acquisition unit gave. The steps are:

#. Stamp. ``stamp_req`` with the kind (start or restore) and the channel
   returns B_eff. A ``stamp_err`` ends the request as refused.
#. Next epoch. For a start this is the first epoch whose tick is at or after
   512 B_eff: the epoch fixed and not yet reached when the stamp is
   acknowledged if its tick is at or after 512 B_eff, and NEXT_INDEX
   otherwise (the grid's next epoch is then a full period away). For a
   restore the channel's context is read (``rd_req``, after the channel has
   parked before B_eff) and its own next epoch index is kept. The image's
   next epoch word is not used.
#. Propagation. With D = (512 B_eff - T_src) mod 2^48, a D of 2^40 or more
   (a source more than about 7.4 hours old, or in the future) ends the
   request as out of range. Otherwise, with the carrier word W taken as
   signed and the code word V unsigned:

   .. code-block:: text

      {cycles', phase'} = ({cycles, phase} + D * W) mod 2^64
      S                 = code_frac + D * V
      code_frac'        = S mod 2^32
      advance           = S >> 32          (whole chips, below 2^39)

   Both products are formed from 16 x 16-bit multiplies in sequence.
#. Seek. The code generator is asked for the base of a prompt that moves
   ``advance`` chips on from chip, period and secondary index of the image,
   in the bank that will be active (the shadow bank for a start, the active
   bank for a restore). ``rsp_err`` ends the request as a seek error.
#. Loop init with the image's carrier and code words. When bit 0 of word 11
   is set, for a start as for a restore, ``full`` is set and ``image``
   carries words 12 to 31, word 12 in bits 31:0.
#. Context write: ``wr_start`` for a start, carrier cycles and phase and the
   code fraction from the propagation, the code state from the seek, zero
   sums, the next epoch index from step 2 and the partial flag set, and the
   two words.
#. Release of the channel.

SEQ_STATUS then holds the result and ``snap_irq_set`` pulses bit 3 (done) or
bit 4 (failed). A time-lost pulse while a request is in service lets the
steps finish but reports the request as failed with cause 4, since the
scheduler has halted the channel. This holds for every kind of request.
A start or restore whose channel is stopped after its stamp, while the
sequencer serves it, does not fail. The steps finish, SEQ_STATUS bit 1
reads clear, SNAP_STATUS bit 3 sets and the channel is left halted.

A restore of a tracking channel keeps the channel's active bank and seeks
in it. Because the propagation adds D times the words to the image's own
phases with the carry into the cycle count, each accumulator still equals
its start value plus the sum of its frequency words over the elapsed
samples at every later latch.

A handover is reported on ``handover`` only. After its context write, while
the channel is still held, the sequencer reads the started state as for a
snapshot, releases the channel, and then offers the record with source 2.
``handover.done`` follows the offer, whether the DMA took the record or not.
A handover that fails writes no record.

Serving a snapshot
^^^^^^^^^^^^^^^^^^

A software snapshot is stamped with kind snapshot when it is served. A
guard snapshot is not stamped, since the commit has stamped the channel and
holds it at ``block``, and that block is its B_eff. A snapshot then runs
these steps:

#. Context read (``rd_req``), which waits for the channel to park before
   B_eff, with ``rd_status`` for the record header.
#. Loop image read (``image.req``) until ``image.valid``.
#. For a software snapshot, ``release_req``, which ends the hold of B_eff.
#. Seek of the prompt. The seek is asked for a prompt four chips on from the
   window base, in the active bank that the read returned, so the base it
   answers is the prompt of sample 0, two chips on from the window base.
#. For a guard snapshot, the image is written into guard slot ``slot``.
#. The record is offered when the source asks for it (always for a software
   snapshot, with ``to_ring`` for a guard snapshot).

The state image holds, in the restore slot layout, T_src = 512 B_eff, the
carrier phase and cycles, the prompt's chip, period and secondary index,
the code fraction, the two words and the next epoch index from the read,
word 11 with bit 0 set and the loop image in words 12 to 31. The
reconfiguration section gives the record.

The loop processor answers an image read with the state after the
channel's last retired event, so the read must come while the channel is
still parked. The scheduler therefore keeps the hold and the stamp of a
software snapshot until the sequencer's ``release_req``, which follows the
image read, and a commit of the channel is refused until then. A guard
snapshot needs no release, because the commit's own hold keeps the channel
parked until the reconfiguration unit arms it. A refused stamp or a seek
error ends a snapshot with ``done_err`` and no record. So does a time-lost
pulse before the prompt's seek has answered, and then no guard slot is
written either.

The eight guard slots hold one image each, as eight beats of four words in
one RAM. A guard slot is written only by a guard snapshot and read only by a
rollback of the same slot.

Serving a rollback
^^^^^^^^^^^^^^^^^^

A rollback restores channel ``chan`` from guard slot ``slot`` at block
``block`` (b + 1 of the guard), where the reconfiguration unit's hold has
parked the channel. It reads the slot, propagates the image from its T_src
to tick 512 ``block`` as in step 3 of a restore, seeks in ``bank``, runs the
loop init with the image's words and its loop image, and writes the
context keeping the channel's own next epoch index, which it reads first,
with the partial flag set and ``wr_start`` clear. It then pulses
``rcfg.done``. It does not release the channel, because the
reconfiguration unit flips the bank back and releases it.

State image
^^^^^^^^^^^

The restore slot, the guard slots and snapshot records all hold a state
image in this layout.

.. list-table:: Restore slot (word offsets from 0x800)
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - T_src, bits 31:0
   * - 1
     - T_src, bits 47:32 in 15:0
   * - 2
     - Carrier phase
   * - 3
     - Carrier cycles
   * - 4
     - Prompt chip index within the period, bits 13:0
   * - 5
     - Code fraction
   * - 6
     - Prompt period number
   * - 7
     - Secondary code index, bits 6:0
   * - 8
     - Carrier word
   * - 9
     - Code word
   * - 10
     - Next epoch index (kept for snapshots, not used by a restore)
   * - 11
     - Bit 0 set when words 12 to 31 hold a loop state image
   * - 12 to 31
     - Loop state image (``loop_image_t``), bits 32k + 31 to 32k in word
       12 + k, laid out as the loop processor section states

Words 32 to 63 are not implemented and answer PSLVERR. Unlisted bits of
words 1, 4, 7 and 11 read as zero. The sequencer passes the loop state image
through unchanged.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x400
     - EPOCH_CTRL
     - RW
     - 0
     - Bit 0 ENABLE
   * - 0x404
     - EPOCH_PERIOD
     - RW
     - 40,920
     - Integer period P in ticks, 40,920 to 40,920,000 (1 kHz to 1 Hz).
       Any other value answers PSLVERR.
   * - 0x408
     - EPOCH_FRAC
     - RW
     - 0
     - Period fraction F in 2^-32 tick
   * - 0x40c
     - EPOCH_FIRST_LO
     - RW
     - 0
     - FIRST, bits 31:0
   * - 0x410
     - EPOCH_FIRST_HI
     - RW
     - 0
     - FIRST, bits 47:32 in 15:0
   * - 0x414
     - GRID_STATUS
     - RO
     - 0
     - Bit 0 an epoch is fixed and not yet reached, bit 1 arm refused,
       bit 2 stopped by time lost, bit 3 phase step waiting, bits 7:4 slots
       in use. Bits 1 and 2 clear on any write to EPOCH_CTRL.
   * - 0x418
     - NEXT_INDEX
     - RO
     - 0
     - Index of the next epoch to be fixed
   * - 0x41c
     - NEXT_TICK_LO
     - RO
     -
     - Tick of the epoch fixed and not reached, bits 31:0, defined only
       while GRID_STATUS bit 0 is set
   * - 0x420
     - NEXT_TICK_HI
     - RO
     -
     - Bits 47:32 in 15:0, defined like NEXT_TICK_LO
   * - 0x424
     - PUBLISHED
     - RO
     - 0
     - Epochs accepted by the DMA, wrapping
   * - 0x428
     - DROPPED
     - RO
     - 0
     - Epochs dropped, wrapping (the header drop field)
   * - 0x42c
     - GRID_STEP
     - RW
     - 0
     - Bits 15:0 phase step S in ticks, two's complement, -20,460 to
       20,460. Each accepted write arms the step. PSLVERR while a step
       waits or for a value out of range.
   * - 0x440
     - SEQ_CMD
     - WO
     - 
     - Bits 6:0 channel, bit 8 kind (0 start, 1 restore). A write with
       strobe 0 clear does nothing. PSLVERR while a SEQ_CMD request waits or
       is in service, or for a channel at or above ``NumChannels``.
   * - 0x444
     - SEQ_STATUS
     - RO
     - 0
     - Bit 0 a SEQ_CMD request waits or is in service, bit 1 last
       request failed, bits 4:2 cause (1 stamp
       refused, 2 source out of range, 3 seek error, 4 time lost), bit 8
       kind, bits 22:16 channel of the last request
   * - 0x448
     - SEQ_STAMP_LO
     - RO
     - 0
     - B_eff of the last request, bits 31:0
   * - 0x44c
     - SEQ_STAMP_HI
     - RO
     - 0
     - Bits 38:32 in 6:0
   * - 0x450
     - SEQ_EPOCH
     - RO
     - 0
     - Next epoch index written by the last request
   * - 0x800-0x87c
     - RESTORE
     - RW
     - 0
     - Restore slot words 0 to 31. Writes answer PSLVERR while a SEQ_CMD
       request waits or is in service.

Every register access is answered in the cycle after ``req``. Other
offsets in both windows answer PSLVERR.

Resets and concurrent requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A core reset empties every slot without counting, clears the grid, the
counters and the restore slot, empties the request queues and abandons the
request in service without a report or a ``done``. A snapshot record that
was streaming is cut off, and the DMA, which is reset with the unit, drops
it. The guard slots are not cleared, since every rollback follows a guard
snapshot of its slot after the reset. Nothing is taken from ``latch``,
``rcfg``, ``handover`` or the register bus while ``rst_n`` is low, and a
register access in the first cycle after reset is answered normally.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Writer reaches T_e and a write to EPOCH_PERIOD or EPOCH_FRAC
     - The value stored before that cycle is used for T_(e+1)
   * - Writer reaches T_e and a write to GRID_STEP
     - The step waits for the next epoch reached
   * - Writer reaches T_e and ``halt_valid`` for a channel
     - The epoch opens without the halted channel
   * - Latch and halt of one channel in one cycle
     - The latch is kept, then the channel leaves the other open epochs
   * - Latch for an epoch and ``time_lost``
     - The epoch is dropped, the record with it
   * - Stamp acknowledged in the cycle the pending epoch is reached
     - Either view gives the same next epoch index
   * - A rollback taken while other requests wait
     - The rollback is served next, after the request in service
   * - Requests from ``rcfg``, ``handover`` and a SEQ_CMD write in one cycle
     - A snapshot from ``rcfg`` enters the queue first and the handover
       waits a cycle. A rollback goes to its own queue, so the handover is
       taken too. The SEQ_CMD request enters after either
   * - ``cancel`` for a channel whose guard snapshot is in service
     - The snapshot finishes and reports ``done``
   * - Snapshot record refused by the DMA
     - The record is dropped and counted by the DMA, and the request
       finishes as done

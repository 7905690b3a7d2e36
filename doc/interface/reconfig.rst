Reconfiguration
---------------

A tracking channel changes its configuration without a restart. Every
per-channel configuration register exists in two banks, and the channel
uses one of them, the active bank, while software writes the other, the
shadow bank, through the channel window. A commit is stamped with B_eff
like every other request, and it takes effect at the target period of
ordering rule 4: the chip generator, the engine, the loop processor and the
scheduler's engine choice all change bank at the first sample of that
period. A dump therefore holds the sums of one configuration only, and an
integration never spans the change. A guarded commit also takes a snapshot
first and watches phase lock for N integrations, and rolls the channel back
in hardware when lock is lost.

The banked registers are CFG and SPACING of the scheduler part, 0x40-0x7c
of the code generator part and 0x80-0xbc of the loop processor part. The
reconfiguration part (0xe0-0xff) is not banked. STATUS bit 3 shows the
active bank. A start makes the shadow bank active at the channel's first
sample, as the scheduler section states.

Commits
~~~~~~~

Software writes the shadow bank and then writes CMD with bit 1 (commit) or
bit 2 (guarded commit). The write is answered once the scheduler has
stamped the commit, within the register bus's 64 cycles. It answers PSLVERR
and has no effect unless all of these hold:

* exactly one of CMD bits 0, 1 and 2 is set;
* the channel is tracking;
* it has no commit pending and no guard window open;
* it holds no stamped block (a start, restore or snapshot is not waiting at
  the scheduler);
* no copy-forward of the channel is still running in any unit;
* the shadow band (CFG bits 4 and 0) equals the active band, since a change
  of band needs a stop and a start;
* receiver time is valid, that is a block has completed since the core reset
  or the last time lost;
* for a guarded commit, one of the eight guard slots is free.

An accepted commit is stamped with B_eff, the block after the one the ring
writer is filling in the acceptance cycle. The stamp is readable in
STAMP_LO and STAMP_HI, STATUS bit 5 (commit pending) sets, and for a guarded
commit bit 6 (guard window open) sets too. From then on every write to a
banked register of the channel answers PSLVERR and changes nothing, and
reads return the shadow bank.

The scheduler holds the channel before block B_eff until the commit is
armed. Arming reads the channel's context and loop state as they stand at
the start of block B_eff, after every event of block B_eff - 1 has retired,
fixes the target period p_t and its secondary index, and, for a guarded
commit, writes the guard snapshot. The hold only delays the channel's
bursts and cannot change a record. TARGET shows p_t once the commit is
armed (RCFG_STATE bit 1). Commits are armed one at a time, lowest channel
first among those standing at their B_eff, so a commit waits at most a few
hundred cycles for each commit armed before it. Until its commit is armed a
channel holds a stamped block, so a snapshot stamp of the channel in that
window is refused like any second stamp.

Target period
~~~~~~~~~~~~~

The target period is the first period that starts at or after the stamped
block and starts an integration under both the old and the new integration
length, counted from the channel's bit phase:

.. code-block:: text

   p0  = first period whose dump sample is at or after tick 512 * B_eff
   p_t = (p0 + k) mod 2^32 for the smallest k >= 0 with
         ((p0 + k - S) mod 2^32) mod lcm(N_old, N_new) == 0

S and N_old are the bit start and the integration length in periods that
the loop processor applies to the channel's next dump in the active bank,
as set out under its coherent summing (with the bit sync source before bit
sync is found, S = 0 and N_old = 1). N_new is the shadow bank's integration
length, and 1 when that bank uses the bit sync source and bit sync is not
found. Both lengths are 1, 2, 4, 5, 10 or 20, and p_t lies at most 19
periods after p0.

As an example, a data channel tracks with 20 ms integration and a bit start
S = 7, and software commits a narrower spacing with 10 ms integration. The
stamp gives B_eff with p0 = 1,003. With a least common multiple of 20 the
target is period 1,007. The old integration of periods 987 to 1,006
completes with the old spacing, and the 10 ms integrations start at periods
1,007, 1,017 and so on.

The count from the bit start is taken modulo 2^32 exactly as the loop
processor takes it, and 2^32 is not a multiple of 5, 10 or 20. The wrap to
zero therefore starts an integration even where it is not reached in steps
of the length. With S = 1,015, p0 = 1,003 and 20 ms integrations in both banks, the
count at p0 is 2^32 - 12, no multiple of 20 lies between it and the wrap,
and the target is period 1,015, the bit start itself.

The target is fixed at arming. A bit phase found after arming does not move
it. When the new bank counts its bit phase differently (another bit start or
bit phase source), its first integration may end early, and the loop
processor then drops it as incomplete rather than mix configurations.

The secondary index of period p_t continues the old sequence,
``(sec(p_t - 1) + 1) mod SEC_LEN``, when both banks have the same SEC_LEN. When
the lengths differ it is ``p_t mod SEC_LEN_new``, formed at arming by a
sequential reducer, which keeps the secondary code aligned for software
that numbers periods so that period 0 starts the secondary code.

The context at the start of B_eff gives the window base in period p_b at chip
c_b, with W = L_old - c_b chips to the next period start. p0 is p_b + 1,
except that it is p_b + 2 when W is 1, or when W is 2 and the code fraction
is at or above the code word, because that start was dumped by the burst of
block B_eff - 1 (see `Dump`_). Lengths outside the legal set are not expected
from the loop processor. If one comes, the product of the two lengths takes
the place of their least common multiple.

The switch
~~~~~~~~~~

From block B_eff until the commit completes, every sample belongs to a code
period, and a sample of a period before p_t is processed entirely with the
old bank, a sample of p_t or later entirely with the new bank. For each
consumer this means:

.. list-table::
   :header-rows: 1

   * - Consumer
     - At the target period
   * - Chip generator
     - Window chips before offset W, the window offset of chip 0 of p_t,
       come from the old bank. Chips from W on are chips 0, 1, 2 and so on of
       the new bank's code in period p_t, with its secondary bit of index
       sec_t, and the sequence continues in the new bank. Two further chips
       are given with the window for the taps that reach across the
       boundary: an early tap of an old-period sample at offset W uses the
       old code's continuation (old chip 0 with the old sequence's next
       secondary bit), and a late tap of a new-period sample at offset W - 1
       uses the new code's chip L_new - 1 with secondary index
       ``(sec_t - 1) mod SEC_LEN_new``. No tap reaches further, since taps lie
       within one chip of the prompt.
   * - Engine
     - Tap spacing and the BOC flag follow the bank of each sample's period.
       The dump at the first sample of p_t, the switch dump, ends period
       p_t - 1, carries the old bank and the switch mark, and sums old
       products only. Every later dump carries the new bank. A latch
       carries the bank and the code word in force at its sample.
   * - Loop processor
     - Each dump is processed with the bank it carries. The switch dump
       therefore completes the last old integration with the old
       coefficients, and the first new-bank dump starts the new ones and
       clears the FLL history, as the loop processor section states. Loop
       words computed from the switch dump apply from the next block, as
       from any dump.
   * - Scheduler
     - From the write-back of the burst that holds the switch dump, the
       channel is issued to the engine of the new bank (CFG bit 1). An
       engine change is an ordinary commit. Because the engines keep no
       channel state, the move shows in no record.

The commit completes at the write-back of the first burst whose next window
base lies in period p_t or later. That is the burst of the switch dump,
unless the prompt at the first sample of the next block lies on chip 0 or 1
of p_t, and then it is the next burst. At that write-back the active bank
flips (STATUS bit 3), STATUS bit 5 clears and bit 11 (commit done) sets.
For a plain commit the copy-forward follows. Every unit copies the new
active bank of the channel into the shadow, and banked writes answer
PSLVERR until its copy is written. Software can then change one field at a
time.

The banked registers of a channel stay locked (``bank.lock``) from the
acceptance until 64 cycles after the last copy-forward pulse of any channel,
which covers a unit that copies only once the channel's queued events have
left its pipeline. A commit of the channel is refused while the lock holds.

The commit stays pending up to that write-back because the window base of
the burst after the switch can still lie in the old period, two chips
behind the prompt, and those chips must still come from the old bank.

Chip-rate change
~~~~~~~~~~~~~~~~

Modes 0 and 1 (CFG bits 3:2) run at 1.023 Mchip/s and mode 2 at
10.23 Mchip/s. A commit between the two changes the code word by ten, and
the burst that holds the switch dump carries a second code word V2 that
applies from the first sample of p_t. With V the burst's code word and n_d
the switch dump's sample:

.. code-block:: text

   up   (to 10.23):  conv(w) = min(10 * w, 0x4400_0000)
   down (to 1.023):  conv(w) = (w * 0x1999_999A) >> 32
   V2   = conv(V)
   P(n) = 2 * 2^32 + code_frac + n * V                  for n <= n_d
   P(n) = P(n_d) + (n - n_d) * V2                        for n > n_d
   E    = code_frac + n_d * V + (512 - n_d) * V2
   code_frac' = E mod 2^32,  base moves E >> 32 chips

Tap positions and the end of the burst follow from P(n) as in `Correlator
arithmetic`_. The switch dump's sample n_d is found with the old word, as
for any dump. The 160-chip window covers both rates.

The loop processor handles the switch dump as usual with the old bank and
then, because the mark carries the rate change, it converts its code
integrator and always issues a loop update:

.. code-block:: text

   up:    C = sat40(10 * C)
   down:  C = (C * 0x1999_999A) >>> 32
   update: car_fw  = the new carrier word if the dump completed an
                     integration, else the last carrier word issued
           code_fw = conv(the new code word if the dump completed an
                     integration, else the last code word issued)

The last words issued are those of the last loop update or loop init of the
channel. Without a completed integration the update's code word is
therefore V2. From the next complete dump on, the code word comes from the
converted integrator with the new bank's AID ratio. The carrier word does
not depend on the chip rate, and the carrier phase runs on without a step.

Guarded commits
~~~~~~~~~~~~~~~

A guarded commit takes the lowest free guard slot and N from GUARD_CFG at
acceptance. At arming the guard snapshot, the state image of the channel at
the start of B_eff (see `Snapshots`_), is written into the slot together
with the active bank. With GUARD_CFG bit 8 set it also goes to the snapshot
ring with source 1. The commit then runs as a plain commit except that the
copy-forward waits, because the shadow bank must keep the old
configuration for a rollback.

The guard snapshot can fail, for example when the code generator answers
its prompt seek with an error. The commit is then aborted at arming, before
any burst carries the switch. The hold at B_eff is released, the guard slot
is freed and the banked registers are unlocked. STATUS bit 5 and bit 6
clear, bit 12 (commit aborted) sets, and RESULT shows outcome 4 with cause
5 and a count of zero. TARGET keeps its old value. As for a halt before
completion, the old bank stays active and the shadow keeps what software
wrote, with no copy-forward, so software can commit again at once. A time
lost that spoils a guard snapshot also halts the channel, and that halt
ends the commit as described under `Halts`_.

The guard window opens at the target period. It counts the complete
integrations of the channel whose dumps carry the new bank, and after each
one it looks at the phase-lock flag (lock bit 0) as that integration left
it. Partial and incomplete integrations are not counted.

* If the flag is clear, that dump is the deciding dump and the channel rolls
  back.
* If the flag is set after the N-th integration, the guard passes. STATUS
  bit 6 clears and bit 14 (guard passed) sets in that dump's retire cycle,
  the slot is freed and the copy-forward runs.

A rollback acts at block b + 1, where b is the block of the deciding dump.
The scheduler holds the channel before block b + 1 before that dump's
events retire, so no burst of the new configuration follows the deciding
dump. The sequencer serves the rollback ahead of other waiting requests as
a restore of a tracking channel, with these inputs:

.. list-table::
   :header-rows: 1

   * - Step
     - Rollback
   * - Block
     - b + 1, reported in ROLLBACK_LO and ROLLBACK_HI (there is no stamp)
   * - Source
     - The guard image, with T_src = 512 x B_eff of the commit
   * - Propagation
     - D = 512 (b + 1) - T_src with the image's carrier and code words,
       as in the measurement section's restore steps
   * - Seek and bank
     - In the old bank, which becomes active again at block b + 1
   * - Loop init
     - The image's words and its loop state image (``full`` set)
   * - Context
     - The channel's own next epoch index is kept and the partial flag set,
       so the first dump after the rollback is partial

When the context write is done, the active bank flips back (STATUS bit 3),
the copy-forward runs, the slot is freed, STATUS bit 6 clears and bit 13
(rollback) sets. DECIDE_PERIOD holds the period that the deciding dump
ended. The channel stays in every epoch it belongs to.

The block b comes from the scheduler's own bookkeeping. The burst of the
deciding dump has issued and the channel cannot issue again before that dump
retires, so the channel's next block is b + 1 when the guard pulse arrives.
RESULT and RCFG_STATE count the deciding integration with the others.

The rolled-back state is an extrapolation with the words of the snapshot,
so its carrier phase is only as good as those words over the guard window.
A short window keeps that error small, and the loops restart from the first
whole integration after the partial dump.

Halts
~~~~~

Every halt of a channel (CMD stop, overrun, time lost or band lost) with a
commit pending or a guard window open ends it, unless the burst that holds
the switch dump has already been issued:

* the pending commit or the guard window is cancelled, and a guard
  snapshot that is still waiting at the sequencer is dropped;
* the guard slot is freed and the banked registers are unlocked;
* STATUS bit 12 (commit aborted) sets and RESULT records the cause;
* the bank that is active at the halt stays active.

When the commit had not yet completed, the old bank stays active and the
shadow keeps what software wrote, with no copy-forward. When the guard
window was open, the new bank stays active and the copy-forward runs, so
the shadow again equals the active bank. A halt while a rollback is with the
sequencer lets the rollback finish its steps, bank flip included, and
reports the outcome as aborted. The abort cause is the
first of time lost, band lost, overrun and stop that applies in the halt
cycle.

The issue of the switching burst, the burst whose block holds the switch
dump, is the point after which a halt no longer aborts the commit. A burst
is issued when it is taken into the engine's prefetch slot. From the cycle
of that issue on, the commit completes as usual: the active bank flips,
STATUS bit 11 sets, and a plain commit reports outcome 1 in RESULT and is
copied forward. A guarded commit completes too, and the halt then ends the
guard window that opens with it, so RESULT shows outcome 4 with the halt's
cause and a count of zero, STATUS bits 11 and 12 both set, the slot is
freed and the copy-forward runs. The halted channel's last dumps, its
context and every snapshot of it therefore agree with its active bank. We
chose this point because the switching burst's window is fetched with the
new bank's chips, and once it is issued it runs to its write-back whatever
happens to the channel.

The scheduler cannot tell at the issue whether a burst holds the switch
dump, because the engine finds the dump sample. Every burst issued while the
commit is armed carries the switch, and a halt while such a burst is in
flight (in the prefetch slot or on the engine) leaves the commit pending and
armed until that burst is written back. The write-back decides:

* if it holds the switch dump, or completes the commit as any write-back
  would, the commit completes as above, in the cycle after the write-back;
* otherwise its samples all lie before p_t and were processed with the old
  bank, and the commit is aborted with the halt's cause as in the list
  above.

A halt with no such burst in flight aborts the commit at once, unless the
switch dump has already been written back, and then the commit completes in
the cycle after the halt. As an example, a CMD stop that takes effect one
cycle before the switching burst would have been issued aborts the commit,
and the same stop one cycle later lets it complete at that burst's
write-back. While the commit is kept in this way the channel already shows
as halted, STATUS bit 5 stays set and a start stamp of the channel is
refused. An overrun can never fall in the cycle of the channel's own issue
or the cycle after, because an issue lowers the lag.

Snapshots
~~~~~~~~~

A snapshot records a channel's state image at the start of a block. It has
three sources:

.. list-table::
   :header-rows: 1

   * - Source
     - Request
     - Destination
   * - 0, software
     - SNAP_CMD bit 0 of the channel window
     - Snapshot ring
   * - 1, guard
     - Arming of a guarded commit, block B_eff of the commit
     - Guard slot, and the ring with GUARD_CFG bit 8
   * - 2, handover
     - A handover start from acquisition, state after the start's
       propagation
     - Snapshot ring

A software snapshot joins the sequencer's queue and is stamped when it is
served, with kind snapshot. Its B_eff is readable in STAMP_LO and
STAMP_HI. A starting or tracking channel is held before B_eff until its
context and loop state have been read (the sequencer's ``release_req``),
and the hold is released before the record is offered. A snapshot of an idle or halted channel holds nothing and records
the context as last written, so words 2 to 10 of the image are undefined
for a channel never started since power-up.

The image uses the restore slot layout of the measurement section, taken
from the context, the loop-word RAM and the loop processor's state at the
start of block B_eff:

* T_src = 512 x B_eff;
* carrier phase and cycles as in the context;
* the prompt's chip index, period number and secondary index, which are the
  window base moved on by two chips (the prompt of sample 0 is always two
  chips ahead of the base), crossing a period end in the bank of the period
  it enters;
* the code fraction, the carrier word and the code word;
* the channel's next epoch index;
* word 11 with bit 0 set, and the loop state image in words 12 to 31.

Words 0 to 31 of a snapshot record can be written unchanged into the
restore slot, and a restore then puts the channel back on that state, its
loop state included, propagated to the restore's own block.

The sequencer finds the prompt with a seek of the code generator in the
channel's active bank. When a pending commit's target period starts on
chip 0 or 1 of the prompt at B_eff, the period end is therefore crossed with
the active bank's secondary length, which differs from the target period's
own index only when the two banks have different secondary lengths.

The sequencer offers a record to the snapshot ring as one unit and does
not wait for AXI. The DMA accepts it only when its staging buffer has room
for all nine beats, and otherwise drops it and counts it in the ring's DROPS
(SNAP_STATUS bit 1). An AXI stall can cost snapshot records, but it cannot
hold a channel past its block or delay the sequencer's next request.
SNAP_STATUS bit 0 sets when a record is published. Records of different
requests appear in the order the requests were served. Two requests with
the same B_eff can appear in either order, and the model compares such
records as a set.

Snapshot record
~~~~~~~~~~~~~~~

A snapshot record is nine beats, a header beat and the 32 words of the
image (words 0 to 31 of the restore slot layout), four words to a beat.
Word 4k + j is in bits 32j + 31 to 32j of beat k + 1.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - Type, 0x2
   * - 6:4
     - Channel state when the context was read (0 idle, 1 starting,
       2 tracking, 3 halted)
   * - 7
     - Active bank when the context was read
   * - 14:8
     - Channel
   * - 15
     - Commit pending
   * - 17:16
     - Source (0 software, 1 guard, 2 handover)
   * - 18
     - Guard window open
   * - 19
     - Zero
   * - 22:20
     - Guard slot for source 1, otherwise zero
   * - 23
     - Zero
   * - 62:24
     - B_eff (for source 1 the commit's, for source 2 the start's)
   * - 127:63
     - Zero

A handover record shows the channel as starting, with the bank that the
start made active.

Restores of a tracking channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A software restore of a tracking channel (SEQ_CMD kind 1) runs as the
measurement section states. It keeps the active bank and seeks in it, and
it keeps the channel's next epoch index. The scheduler refuses its stamp
(SEQ_STATUS cause 1) while the channel has a commit pending or a guard
window open, because a restore would move the period numbers that the
commit's target depends on.

Reconfiguration unit
~~~~~~~~~~~~~~~~~~~~

lfg_reconfig keeps the commit state of every channel and the bookkeeping of
the eight guard slots, while the images of the slots sit in the sequencer.
The scheduler decides acceptance, holds the channel, carries the switch into
the bursts and flips the active bank, and the two talk over a link of their
own. The unit's ports are:

.. list-table::
   :header-rows: 1

   * - Port
     - Interface and modport
     - Use
   * - ``sched``
     - ``lfg_sched_rcfg_if.rcfg``
     - Link to the scheduler (below)
   * - ``bank``
     - ``lfg_bank_if.rcfg``
     - Reads ``active`` and the flip reports, drives ``copy_valid``,
       ``copy_chan`` and ``lock``
   * - ``guard``
     - ``lfg_guard_if.rcfg``
     - Lock flag after each complete integration
   * - ``integ``
     - ``lfg_integ_if.rcfg``
     - Bit start and both integration lengths at arming
   * - ``query``
     - ``lfg_code_query_if.requester``
     - Code and secondary lengths of both banks at arming, old bank first
   * - ``seq``
     - ``lfg_rcfg_seq_if.rcfg``
     - Guard snapshots, software snapshots and rollbacks
   * - ``reg_bus``
     - ``lfg_reg_if.unit``
     - Offsets 0xe0-0xff of every channel window

Every request (``integ.req``, ``query.req``, ``seq.req``) is held with its
fields until its ``ack`` and dropped in the cycle after. The one exception is
a guard snapshot whose channel halts before it is taken, which is withdrawn.
``seq.cancel`` pulses for one cycle with the channel when a halt ends a guard
snapshot that was requested and is not done, and a ``done`` for it after the
cancel is ignored. The sequencer is given one request at a time, rollbacks
first, then guard snapshots, then software snapshots. A software snapshot
asks for the ring (``to_ring`` 1). A rollback request carries the slot, the
block b + 1 and the old bank, and a guard snapshot the slot, ``to_ring`` from
GUARD_CFG bit 8, B_eff and the old bank. ``done_err`` is not expected for a
rollback. A guard snapshot answered with it aborts its commit, and the unit
then pulses ``arm_valid`` for the channel to release the hold while
``armed`` stays low, so the scheduler issues the channel's next block with no
switch.

A start flip of the scheduler carries a copy, and ``copy_valid`` then pulses
in the cycle of its ``flip_valid``. The unit's own copy-forwards go out one
per cycle in cycles without a start copy. Each is picked a cycle ahead, the
lowest channel among those waiting in that cycle, so a copy-forward goes out
at the earliest two cycles after the event that asks for it. A rollback's
copy-forward follows its flip back.

The link ``lfg_sched_rcfg_if`` carries:

.. list-table::
   :header-rows: 1

   * - Signals
     - From
     - Meaning
   * - ``accept_valid``, ``accept_chan``, ``accept_guarded``,
       ``accept_block``
     - Scheduler
     - A commit was accepted with its B_eff, one cycle before its register
       write is answered
   * - ``refuse_commit``, ``refuse_restore``, ``slot_free``, ``pending``,
       ``guard_open``
     - Unit
     - Per channel: a commit is refused (commit pending, guard open,
       rollback under way or banked registers locked); a restore stamp is
       refused (pending, guard or rollback); a guard slot is free; STATUS
       bits 5 and 6
   * - ``commit_parked``
     - Scheduler
     - Per channel: standing at B_eff under its commit hold, every event of
       B_eff - 1 retired
   * - ``ctx_req``, ``ctx_chan``, ``ctx_valid``, ``ctx_code``,
       ``ctx_code_frac``, ``ctx_code_fw``
     - Both
     - Arming read of the context, a request pulse and the data with the
       valid pulse
   * - ``arm_valid``, ``arm_chan``, ``arm_period``, ``arm_sec``
     - Unit
     - The commit is armed with p_t and its secondary index, and the hold is
       released. After a failed guard snapshot the pulse only releases the
       hold, and ``armed`` stays low. A halt of the channel in the cycle of
       the pulse wins over it
   * - ``armed``
     - Unit
     - Per channel: the bursts carry the switch
   * - ``switched``, ``rate_change``
     - Scheduler
     - Per channel: switch dump written back and commit not complete; the two
       banks differ in chip rate
   * - ``complete``
     - Scheduler
     - Per channel pulse: the commit completed and the active bank flipped
   * - ``flip_copy``
     - Scheduler
     - The flip reported in this cycle is a start's and takes a copy
   * - ``rb_hold_valid``, ``rb_hold_chan``
     - Unit
     - Hold the channel before its next block, one cycle after the deciding
       guard pulse
   * - ``rb_block_valid``, ``rb_block_chan``, ``rb_block``
     - Scheduler
     - That next block, b + 1, three cycles later
   * - ``rb_release_valid``, ``rb_release_chan``
     - Unit
     - Flip the bank back and release the rollback hold, one cycle after the
       sequencer's ``done``
   * - ``halt``, ``halt_cause``
     - Scheduler
     - Per channel: halted in this cycle, with the RESULT cause
   * - ``halt_keep``
     - Scheduler
     - Per channel, with ``halt``: the halt keeps the commit, because a
       burst with the switch is in flight, is issued in this cycle or
       completes the commit now, or the switch dump has been written back.
       The unit leaves the commit pending and records the cause.
   * - ``halt_end``
     - Scheduler
     - Per channel pulse: a kept commit's burst was written back without
       the switch dump, and the commit ends aborted with the recorded cause.
       A kept commit that completes is reported on ``complete`` instead.
   * - ``retire_valid``, ``retire_chan``
     - Scheduler
     - The loop processor's retires, for the retire cycle of a guard pass
   * - ``cause_set``
     - Unit
     - Per channel pulses of STATUS bits 11 to 14

Reconfiguration registers
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0xe0
     - GUARD_CFG
     - RW
     - 0x004
     - Bits 7:0 guard length N in complete integrations, 1 to 255 (0
       answers PSLVERR), bit 8 also write guard snapshots to the ring. Read
       when a guarded commit is accepted.
   * - 0xe4
     - SNAP_CMD
     - WO
     -
     - Bit 0 snapshot to the ring. PSLVERR while a software snapshot of the
       channel is queued or in service.
   * - 0xe8
     - RCFG_STATE
     - RO
     - 0
     - Bit 0 commit pending, bit 1 armed, bit 2 switch dump passed and
       commit not yet complete, bit 3 guard window open, bit 4 software
       snapshot queued or in service, bit 5 rollback with the sequencer,
       bit 6 the pending commit changes the chip rate, bits 10:8 guard slot,
       bit 11 guard slot held, bits 23:16 complete integrations counted in
       the guard window
   * - 0xec
     - TARGET
     - RO
     - 0
     - Target period p_t of the last armed commit
   * - 0xf0
     - RESULT
     - RO
     - 0
     - Bits 2:0 outcome of the last commit (0 none, 1 committed, 2 guard
       passed, 3 rolled back, 4 aborted), bits 6:4 abort cause (1 stop,
       2 overrun, 3 time lost, 4 band lost, 5 guard snapshot failed), bit 8
       guarded, bits 23:16 integrations counted when the guard ended
   * - 0xf4
     - DECIDE_PERIOD
     - RO
     - 0
     - Period ended by the dump that passed or rolled back the last guard
   * - 0xf8
     - ROLLBACK_LO
     - RO
     - 0
     - Block b + 1 of the last rollback, bits 31:0
   * - 0xfc
     - ROLLBACK_HI
     - RO
     - 0
     - Bits 38:32 in 6:0

A plain commit sets RESULT to 1 when it completes. A guarded commit sets it
to 1 at completion and then to 2, 3 or 4 when the guard ends. Unlisted bits
read as zero, and GUARD_CFG ignores writes to them. A SNAP_CMD write with bit
0 clear has no effect. Every access is answered three cycles after it is
taken, and a read returns the values of the cycle after the take.

The commit bits of the scheduler part's STATUS register have these
meanings. Each sticky cause sets the channel's pending bit.

.. list-table::
   :header-rows: 1

   * - STATUS bit
     - Meaning
   * - 5
     - Commit pending, from acceptance until the commit completes or is
       aborted
   * - 6
     - Guard window open, from acceptance of a guarded commit until it
       passes, its rollback is written or it is aborted
   * - 11
     - Commit done (sticky), set when the active bank flips to the new
       configuration
   * - 12
     - Commit aborted by a halt or a failed guard snapshot (sticky)
   * - 13
     - Rollback done (sticky)
   * - 14
     - Guard passed (sticky)

Resets and concurrent commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A core reset returns every channel to idle, clears every commit, guard
slot and register of the part, and reports nothing. A reset of the sample
domain alone reaches the channels as time lost, and each commit or guard
ends as aborted with cause 3. The register bus gives no ``ack`` while the
core is in reset, and an access in the first cycle after it is answered
normally.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Commit accepted in the cycle a dump of the channel is made or
       retires
     - The commit is stamped with B_eff as usual. The dump lies in a block
       before B_eff and cannot be the switch dump, and p_t follows the rule
       above whatever the dump's cycle.
   * - Commit accepted in the cycle a block completes
     - B_eff follows the scheduler's stamp rule (the last completed block
       before that cycle plus 2)
   * - Restore of a channel while the other engine migrates it
     - A migration is part of a commit. While the commit is pending, the
       restore's stamp is refused. Once the commit has completed, the
       channel is already issued to the new engine, and the restore's hold
       parks it before B_eff there. The restore acts at B_eff.
   * - Snapshot and restore of one channel
     - The sequencer serves them in the order they were accepted, and each
       is stamped when served, so the second gets its own B_eff. A channel
       holds one stamped block at a time.
   * - Snapshot of a channel with a commit pending or a guard open
     - Served normally. The record shows the state at its B_eff and the
       commit flags in the header.
   * - Ninth guarded commit while eight guard slots are in use
     - PSLVERR, no stamp and no effect on the other eight
   * - CMD with stop and a commit bit together
     - PSLVERR, neither acts
   * - Deciding dump of a guard and a halt of the channel in the same cycle
     - The halt wins. The guard is aborted and there is no rollback.
   * - The N-th integration of a guard leaves phase lock clear
     - Rollback, not a pass
   * - Rollbacks of two channels close together
     - Each acts at the block after its deciding dump and each channel is
       held until then. The order of service does not show in the
       observable records.
   * - Guard snapshot waiting at the sequencer and a halt
     - The request is dropped, also when it waits behind software
       snapshots, and the slot freed. The commit is aborted with the halt's
       cause and the old bank stays active.
   * - Halt and the issue of the switching burst (the burst whose block
       holds the switch dump)
     - A halt in a cycle before the issue aborts the commit, with the old
       bank active. A halt in the cycle of the issue or later lets the
       commit complete at that burst's write-back with the new bank active.
       A guarded commit then ends its guard window at once with the halt's
       cause (RESULT outcome 4, count 0).
   * - Halt while a burst with the switch is in flight but does not hold
       the switch dump
     - The commit stays pending until that burst's write-back and is then
       aborted with the halt's cause
   * - Halt in the cycle the commit completes (the cycle STATUS bit 11
       sets)
     - The commit has completed. A guarded commit's window is ended with
       the halt's cause.
   * - Halt while a rollback is with the sequencer, queued or in service
     - The rollback finishes, the bank flips back and is copied forward,
       STATUS bit 12 sets and bit 13 does not, and RESULT reports outcome 4
       with the halt's cause and the count of the guard window
   * - Software snapshot stamped for block b + 1 and a rollback at the same
       block
     - The snapshot is already in service when the rollback arrives, so it
       records the state before the rollback, and the rollback follows
   * - Commit that changes the integration length on a channel with a
       C/N0 window open
     - The switch dump empties the window, and the first integration that
       completes under the new length starts the new one. ``cn0`` and the
       signal-present flag hold their values until it closes. A rollback
       loads the guard image with the window and ``ilen`` of the snapshot,
       so the old window resumes. A commit that keeps the length leaves the
       window running.
   * - Epoch latch on the switch dump's sample
     - The dump comes first. The latch records the state applied to that
       sample, which lies in p_t, with the new bank and, for a chip-rate
       change, the code word V2.

.. list-table:: Reconfiguration errors
   :header-rows: 1

   * - Condition
     - Action
     - Report
   * - Lock lost inside a guard window
     - Rollback at the block after the deciding dump
     - STATUS bit 13, RESULT, channel pending
   * - Halt with a commit pending or a guard open
     - Commit or guard cancelled, slot freed, unless the switching burst
       has issued (see `Halts`_)
     - STATUS bit 12, RESULT cause
   * - Guard snapshot failed
     - Commit aborted at arming, slot freed, old bank kept
     - STATUS bit 12, RESULT cause 5
   * - Commit that cannot be taken now
     - PSLVERR, no effect
     - None

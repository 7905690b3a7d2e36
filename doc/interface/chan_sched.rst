Channel scheduler
~~~~~~~~~~~~~~~~~

The scheduler shares the two engines among the tracking channels. It keeps a
lag per channel, picks each engine's next channel round robin, prefetches that
burst one ahead while the engine runs the current one, and writes the engine
state back when the burst ends. It also stamps the sequencer's requests and
software's commits with their effective block, carries the bank switch of an
armed commit into the bursts, and halts channels that fall out of the ring.

Lag and block numbers
^^^^^^^^^^^^^^^^^^^^^

Every channel that is starting or tracking has a lag, the number of complete
blocks it has not yet issued. All lags increment on each ``blk_done`` (the
bands complete together) and a channel's lag decrements when its burst is
issued. The block of the next burst is therefore
``last completed block + 1 - lag`` and its ring slot is the last completed
slot minus ``lag - 1``, wrapped into 0 to 159. We never keep a block number per
channel.

A start sets the lag to -1 at the stamp (0 when a block completes in the same
cycle), so the lag becomes 0 when block B_eff begins and the first burst is
B_eff. A channel whose lag reaches 158 halts as overrun in that cycle. The
LAG register reads a negative lag as 0.

Issue order
^^^^^^^^^^^

A channel is ready for engine e when all of these hold:

* its state is starting or tracking and its lag is above zero;
* its active configuration selects engine e (CFG bit 1);
* it is in flight on neither engine;
* its event count is zero (see below);
* it is not held at its stamped block, and no rollback holds it;
* the sequencer is not reading or writing its context.

Each engine has a pointer. The next channel is the lowest ready channel at or
above the pointer, or the lowest ready channel when there is none above it.
After an issue the pointer moves to the channel after the issued one. A
channel is issued only while the engine's prefetch slot is empty, which it is
from the cycle after the engine accepts a descriptor. Issue order between the
two engines is free.

A ready channel is issued within (channels on its engine) x 68 cycles plus 200
cycles, provided each engine accepts a finished descriptor as the engine
section requires. Cycles in which an idle engine refuses a finished descriptor
do not count. The channel count is the largest seen while the channel waits,
so a halt of other channels on the engine does not shorten the bound of a
channel already waiting. A round-robin turn costs one burst slot, and the 200
cycles cover the prefetch latency (about 50 cycles with a window returned in
32 cycles) and the pick. The checker asserts this bound for every channel and
the throughput test measures the load below it.

Prefetch and descriptor
^^^^^^^^^^^^^^^^^^^^^^^

The descriptor merges the three parts of the context:

.. list-table::
   :header-rows: 1

   * - Field
     - Source
   * - ``chan``, ``bank``, ``block``
     - Control fields. ``bank`` is the channel's active bank at issue.
       Release 1.1 adds ``two_bit``, the width of the block in its ring
       slot, and reads the ring's 256-bit words (see `Two-bit samples and
       gain control`_).
   * - ``st``
     - Engine-state RAM, as written by the last write-back or context write
   * - ``words``
     - Loop-word RAM, as written by the last loop update or context write
   * - ``spacing``, ``boc``
     - Active bank of the scheduler's configuration (SPACING, CFG mode 1)
   * - ``sw``, ``sw_spacing``, ``sw_boc``, ``sw_rate``, ``sw_code_fw``
     - Bank switch of an armed commit (`Commit acceptance and the switch`_),
       all zero otherwise
   * - ``latch``, ``latch_off``
     - Epoch table (below)
   * - ``window``
     - Response of the engine's window generator
   * - samples
     - Ring words ``8 x slot`` to ``8 x slot + 7`` of the band in CFG bits 4
       and 0

The window request carries the channel, the active bank, ``st.code`` as the
base and ``advance = (st.code_frac + 512 x words.code_fw) >> 32``, truncated
to 8 bits (at most 137 for the specification's largest code word). The
request also carries ``code_frac = st.code_frac``, ``code_fw = words.code_fw``
and the descriptor's ``sw``, ``sw_rate`` and ``sw_code_fw``. Exactly one window
request per engine is outstanding at a time.

The latch is placed when one valid entry of the epoch table has
``index == st.next_epoch`` and a tick inside the block
(``tick >> 9 == block``), at ``latch_off = tick mod 512``. The table is read
once per burst, after the block and the context are known. An entry must still
be in the table when the channel reaches its block, which holds while the
epoch period is longer than a third of the channel's lag in ticks
(lag x 512 / 3). At 1 kHz (40,920 ticks) it holds for every lag below the
overrun limit.

Write-back and retirement
^^^^^^^^^^^^^^^^^^^^^^^^^

A write-back is held until the engine-state RAM's write port is free and
written there. The channel leaves flight when that write lands. Each
channel has a signed event count, which adds ``wb.events`` at the write-back
and subtracts one at every ``retire_valid`` (so it can be negative while
retires overtake the write-back). It stays between -2 and 2. A channel is
ready again only with the count at zero, which is rule 2 of the ordering
rules. Loop updates are written into the loop-word RAM in the cycle they
arrive, ahead of any other writer.

Stamps and holds
^^^^^^^^^^^^^^^^

``stamp_ack`` pulses one cycle after the request is taken, with
``stamp_block`` and ``stamp_err``. B_eff is the last completed block plus 2.
Every stamp is answered, and an error stamp has no effect. A stamp answers
``stamp_err`` when:

* the channel number is 96 or more (16 in the reduced build);
* no block has completed since reset or since the last ``time_lost``;
* ``time_lost`` pulses in the same cycle;
* the channel already holds a stamped block, including the hold of a commit
  that is not yet armed;
* the kind is commit (commits come from CMD, never from the sequencer);
* a start names a channel that is starting, tracking or has a start pending,
  or a halted channel whose commit, guard window or rollback has not ended
  (see `Halts`_);
* a restore names an idle channel, or a channel with a commit pending, a guard
  window open or a rollback under way.

An accepted stamp holds the channel before block B_eff. A start, a restore
and a snapshot of a starting or tracking channel keep the hold until
``release_req``, so a snapshot can read the loop state after the context. A
snapshot of any other channel raises no hold. The stamp is readable in
STAMP_LO and STAMP_HI.

Context access
^^^^^^^^^^^^^^

``rd_req`` and ``wr_req`` are held until ``rd_valid`` or ``wr_ack``. Both wait
until the channel is parked: no burst in flight, event count zero and, for a
starting or tracking channel with a hold, standing at block B_eff. A snapshot
therefore reads the state at the start of block B_eff and a restore writes
it there. ``rd_valid`` comes three cycles after the channel parks when the read
port is free. A write puts ``wr_state`` into the engine-state RAM and
``wr_words`` into the loop-word RAM, then pulses ``wr_ack``. ``rd_status`` gives
the channel's state, active bank, commit pending and guard open flags
alongside ``rd_valid``. The read port serves the prefetches first, then the
sequencer, then the arming read of a commit, then register reads.

With ``wr_start`` set on a channel whose start stamp is pending, the channel
becomes starting, its active bank flips one cycle after ``wr_ack`` and
``bank.flip_valid`` reports it one cycle later, or later when other flips are
reported first. A ``wr_start`` on a channel without a pending start
writes the context and starts nothing. The state becomes tracking when the
first burst issues. A ``release_req`` for a channel whose start stamp is still
pending (no start write came) drops the start, leaves the channel idle and
reports a halt to the measurement unit.

Membership and halts
^^^^^^^^^^^^^^^^^^^^

``member[c]`` is high while the channel has a start pending or is starting or
tracking, and its lag is zero or more. It rises two cycles after the
``blk_done`` that completes block B_eff - 1, so the measurement unit must
sample it in the ``word_done`` cycle of an epoch tick or the cycle after. It
falls in the cycle after a halt.

A channel with a start pending, starting or tracking halts on CMD stop, on an
overrun, on ``time_lost`` and on ``band_lost[b]`` when the active CFG selects
band b. A halt sets the state to halted, drops any hold and pending start and sets
the lag to 0. A burst already issued still completes and is written back,
and when it carries the switch of an armed commit the halt does not end the
commit before that write-back (see `Halts`_).
Each halt is reported once on ``halt_valid``/``halt_chan``, lowest channel
first, one per cycle, so after a ``time_lost`` the last report comes within
96 cycles. ``chan_irq_set[c]`` pulses in the cycle after a sticky cause of
channel c sets. A stop sets no cause.

Commit acceptance and the switch
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A CMD write with bit 1 or 2 is decided by the control logic within a few
cycles, against the conditions of the Commits subsection of
`Reconfiguration`_. The shadow band is compared with the active band when the
write is taken. An accepted commit is stamped like a
sequencer request (B_eff is the last completed block plus 2, readable in
STAMP_LO and STAMP_HI) and holds the channel before B_eff. The reconfiguration
unit arms it once the channel is parked there and then releases the hold.
From then on, and until the commit completes, every descriptor and window
request of the channel carries the switch:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``sw``
     - ``valid`` 1, ``bank`` the shadow bank, ``period`` p_t, ``sec`` the
       secondary index of p_t
   * - ``sw_spacing``, ``sw_boc``
     - SPACING and CFG mode 1 of the shadow bank
   * - ``sw_rate``
     - RATE_UP or RATE_DOWN when CFG modes 0/1 and 2 meet in the two banks and
       the switch dump has not yet been written back, RATE_SAME otherwise
   * - ``sw_code_fw``
     - ``conv(words.code_fw)`` of `Chip-rate change`_ with a rate change,
       ``words.code_fw`` otherwise

``bank`` stays the old active bank until completion. The conversion is made
in four pipeline stages from four 16x16 products, so the window request of
every burst leaves about three cycles later than it would without it.

The scheduler matches each write-back with the descriptor its engine took,
in order. A write-back with ``sw_dump`` that does not complete the commit
moves the channel to the engine of the shadow bank from its next burst on. The
write-back whose ``st.code.period`` is p_t or later (``period - p_t`` taken
modulo 2^32 and read as signed) completes the commit: the active bank flips
in the next cycle and the channel is issued from the new bank from then on. A
halted channel whose commit was kept at the halt completes in the cycle after
the write-back of its burst with the switch when that write-back holds the
switch dump or completes the commit, or in the cycle after the halt when the
switch dump had been written back and no burst was in flight.

A rollback hold is raised by the reconfiguration unit after the deciding
guard pulse. It holds the channel before its next block, which is b + 1 since
the burst of the deciding dump has issued and no other can issue before the
dump retires, and it is released together with the flip back.

Configuration banks
^^^^^^^^^^^^^^^^^^^

CFG and SPACING exist in two banks per channel. Software reads and writes the
shadow bank (the one not in ``bank.active``). The active bank changes at a
start, at the completion of a commit and at a rollback. ``bank.active`` changes
in the cycle after the event, and ``flip_valid``/``flip_chan`` report the
flips one channel per cycle, lowest channel first, so a report can come a few
cycles after the change when several channels flip together. Every unit copies
the active bank into the shadow on ``copy_valid``/``copy_chan``. For a start
the copy comes in the cycle of the ``flip_valid`` report, after a plain commit,
a passed or aborted guard and a rollback the reconfiguration unit sends it.
CFG and SPACING writes answer PSLVERR in the copy cycle and while
``bank.lock`` holds the channel. The engine choice and band are read from the
active bank at every issue, except that a channel whose switch dump has been
written back runs on the shadow bank's engine until its commit completes.

Channel window registers
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table:: Scheduler part
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - CMD
     - WO
     -
     - Bit 0 stop, bit 1 commit, bit 2 guarded commit. A commit write answers
       PSLVERR unless exactly one of the three bits is set and the conditions
       of the Commits subsection of `Reconfiguration`_ hold. A stop of an
       idle or halted channel has no effect.
   * - 0x04
     - STATUS
     - RO, W1C
     - 0
     - Bits 2:0 state (0 idle, 1 starting, 2 tracking, 3 halted), bit 3
       active bank, bit 4 engine of the active bank, bit 5 commit pending,
       bit 6 guard window open; sticky causes (W1C): bit 8 overrun, bit 9 time
       lost, bit 10 band lost, bit 11 commit done, bit 12 commit aborted, bit
       13 rollback, bit 14 guard passed, bit 15 loss of lock. A write clears
       the cause bits written as one and ignores the rest. A cause set by
       hardware in the cycle of the write stays set.
   * - 0x08
     - STAMP_LO
     - RO
     - 0
     - Last B_eff stamp of the channel, bits 31:0
   * - 0x0c
     - STAMP_HI
     - RO
     - 0
     - Bits 38:32 of the stamp in 6:0
   * - 0x10
     - CFG
     - RW
     - 0
     - Bit 0 band, bit 1 engine, bits 3:2 signal mode (0 BPSK
       1.023, 1 BOC(1,1), 2 BPSK 10.23; 3 answers PSLVERR)
   * - 0x14
     - SPACING
     - RW
     - 16,384
     - Tap spacing d in 2^-16 chip, 3,277 to 32,768 (others answer PSLVERR)
   * - 0x18
     - LAG
     - RO
     - 0
     - Blocks complete and not yet issued
   * - 0x1c
     - NEXT_EPOCH
     - RO
     -
     - Index of the channel's next epoch, read from the context as last
       written, undefined before the channel's first start

Offsets 0x20 to 0x3f answer PSLVERR. Status bits 7 and 16 to 31 read 0.

Scheduler global page
^^^^^^^^^^^^^^^^^^^^^

A read of CYCLES returns the free-running cycle count and, in the same cycle,
copies the four engine counters into the registers that BUSY0 to BURSTS1 read,
so one CYCLES read followed by those reads gives a consistent set. A busy
fraction is BUSYn / CYCLES after a clear.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x1000
     - CYCLES
     - RO
     - 0
     - Core cycles since reset or the last clear
   * - 0x1004
     - BUSY0
     - RO
     - 0
     - Cycles with engine 0 ``busy``, as captured by the last CYCLES read
   * - 0x1008
     - BUSY1
     - RO
     - 0
     - Same for engine 1
   * - 0x100c
     - BURSTS0
     - RO
     - 0
     - Bursts issued to engine 0, as captured by the last CYCLES read
   * - 0x1010
     - BURSTS1
     - RO
     - 0
     - Same for engine 1
   * - 0x1014
     - MAX_LAG
     - RO
     - 0
     - Largest lag of a channel at the issue of its burst, or 158 after an
       overrun
   * - 0x1018
     - CTRL
     - WO
     -
     - Bit 0 clears CYCLES and the four engine counters, bit 1 clears
       MAX_LAG. A count in the clearing cycle is kept.

Other offsets of the page answer PSLVERR. Every access is answered two
cycles after it is taken, NEXT_EPOCH reads when
the context read port grants them (within a few cycles) and commit writes
when the control logic has decided them (within a few cycles). The access is
decided in the cycle before its answer. When a bank flip or a copy-forward of
the addressed channel falls in the cycle it is taken, the access is taken
again in the next cycle, which adds two cycles.

Reset
^^^^^

A core reset returns every channel to idle with lag 0, clears holds, causes,
counters, both configuration banks and the commit bookkeeping, and drops any
prefetched descriptor.
The first register access after reset is answered normally.

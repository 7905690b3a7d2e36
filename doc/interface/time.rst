Time
----

The time unit stamps the PPS input with receiver time and drives the PPS
output at a programmable offset from the top-of-second epochs of the epoch
grid. Its sample-domain half sits beside the tick counter and holds the input
synchronizer, the stamp and the output comparator. Its core half holds the
registers and turns each fixed top-of-second epoch into a target tick. One
request and acknowledge handshake carries targets and cancels to the sample
domain, and another carries stamps and output events back.

Steering of the epoch grid belongs to the measurement unit. Software steers
the period fraction with EPOCH_FRAC and applies a one-time phase step with
GRID_STEP (see the measurement section). Both act only on epochs not yet
fixed, and the PPS output follows the grid, so it moves with them.

PPS input
~~~~~~~~~

``pps_in`` passes through a two-flop synchronizer on ``smp_clk``. A rising
edge, the input sampled low and then high, is stamped with the tick of the
first ``smp_clk`` edge that sampled it high, that is the tick of the sample
captured on that same edge. For example, if ``pps_in`` rises between the edge
at which the tick counter becomes 999 and the one at which it becomes 1,000,
the stamp is 1,000. An input that changes close to a clock edge can be
stamped one tick late.

The stamp then crosses to the core. PPS_IN_LO and PPS_IN_HI take it,
PPS_IN_COUNT increments and TIME status bit 0 sets, at most 12 sample cycles
after the stamped edge. An edge that comes while the previous stamp has not
yet crossed is not stamped, so edges less than 16 ticks apart can be lost. An
input that is already high when the sample-domain reset ends is not an edge.

PPS output
~~~~~~~~~~

A top-of-second epoch is one whose index equals PPS_INDEX when the
measurement unit fixes it while PPS_CTRL.OUT_EN is set. At that fix the unit
computes the target

.. code-block:: text

   target = (T_e + OFFSET) mod 2^48        (OFFSET signed)

and PPS_INDEX advances by PPS_EVERY, so every PPS_EVERY-th epoch gives a
pulse. With the usual 1 kHz grid whose epoch 0 lies on a second boundary,
PPS_INDEX = 0 and PPS_EVERY = 1,000 give one pulse per second. Software writes
PPS_INDEX with an index that is not yet fixed (NEXT_INDEX of the grid or a
later one). An index already passed matches only after the index wraps.

``pps_out`` rises on the ``smp_clk`` edge at which the tick counter becomes
the target and stays high for PPS_WIDTH ticks, so it is high while the
counter reads target to target + PPS_WIDTH - 1. A pulse that fires while the
previous one is still high keeps the output high, and the width counts again
from the new target. TIME status bit 2 sets and PPS_OUT_COUNT increments for
every pulse.

The target is sent to the sample domain as soon as its epoch is fixed. The
measurement unit fixes epoch e + 1 when the ring writer reaches T_e, and the
target reaches the comparator at most 128 ticks after T_e. A target whose
tick is at or before the tick counter when it reaches the comparator is late.
It gives no pulse, TIME status bit 1 sets and PPS_STATUS records cause 1. A
negative offset must therefore be shorter than the lead, P' - 128 ticks,
where P' is the interval from the previous epoch (EPOCH_PERIOD, or that plus a
phase step). At 1 kHz an offset of -40,000 ticks is always on time, and one of
-40,920 (a target on the previous epoch's tick) never is.

The sample domain holds two targets: the one armed in the comparator and one
waiting behind it. A new target loads into the comparator at once when it is
free. Otherwise it waits, and it loads only after the armed pulse has fired
or been cancelled, so a new schedule never replaces a pulse still to come.
With 1 Hz epochs and an offset of +10 ms (409,200 ticks), the target of
second k + 1 arrives about 990 ms before the pulse of second k fires. It waits
in the second register and is armed right after that pulse. Every offset
below one PPS interval (PPS_EVERY epochs) less 128 ticks fits in the two
registers. A target that finds both full is dropped and reported late with
cause 2.

In the core a target waits in one send register until the handshake takes
it, about six sample cycles after the previous word. A target computed while
that register is still full, which happens only when the sample clock stalls,
is dropped and reported late with cause 2.

Clearing OUT_EN and time lost both cancel. The target being computed or
waiting in the core is dropped and a cancel is sent, which clears both
sample-domain registers within 12 sample cycles. A pulse that is already high
completes its width. Time lost also clears OUT_EN and sets PPS_STATUS bit 3,
so software re-arms the grid, writes PPS_INDEX and sets OUT_EN again once
receiver time is valid.

Resets
~~~~~~

A reset of the sample domain alone sets ``pps_out`` low at once and drops
both targets, any stamp or event not yet sent to the core, and the input
edge state. The tick counter restarts from 0, so the core then sees time lost
and cancels as above. While the sample domain is in reset the core drops the
targets it computes, without a report. A target computed after the sample
domain is up again but before the core sees time lost lies in the old time
base. It can be armed for that short time and is cancelled with time lost.

A reset of the core alone returns every register and counter to its reset
value, so OUT_EN is clear. The sample domain sees the core go down within
three sample cycles and then drops both targets and any stamp or event not
yet sent. A pulse that is already high completes its width, and input edges
are not stamped while the core is down. No register access is answered while
the core is in reset, and the first access after it is answered normally.

Latency and concurrent events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Events that meet
     - Outcome
   * - Fix of the PPS_INDEX epoch in the cycle that writes OUT_EN
     - The fix sees the value before the write. A write that sets OUT_EN
       schedules nothing for that fix. A write that clears it cancels, and
       PPS_INDEX does not advance.
   * - Fix of the PPS_INDEX epoch in the cycle of ``time_lost``
     - Nothing is scheduled and PPS_INDEX does not advance
   * - Write of OUT_EN in the cycle of ``time_lost``
     - Time lost wins, OUT_EN is clear
   * - A cancel reaching the comparator on the edge its target would fire
     - The cancel wins and no pulse comes out
   * - Two output events (pulse or late) within 16 ticks
     - They travel in one report, so PPS_OUT_COUNT and the status bit
       count them once
   * - A ``pps_in`` edge while the previous stamp has not yet been sent to
       the core
     - The edge is neither stamped nor counted, and the previous stamp is
       kept. The next edge after the send is stamped.

Registers
~~~~~~~~~

Every register access is answered in the cycle after ``req``. Other offsets
in the window answer PSLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x500
     - PPS_CTRL
     - RW
     - 0
     - Bit 0 OUT_EN. Cleared by time lost. Writing it from 1 to 0 cancels
       every target.
   * - 0x504
     - PPS_OFFSET
     - RW
     - 0
     - Signed offset of the pulse from its epoch tick, in ticks. A change
       applies to targets computed after it.
   * - 0x508
     - PPS_WIDTH
     - RW
     - 4,092,000
     - Bits 23:0 pulse width in ticks, 1 to 16,777,215 (100 ms at reset). A
       write that leaves it zero answers PSLVERR. Each target takes the
       width in force when it is computed.
   * - 0x50c
     - PPS_EVERY
     - RW
     - 1,000
     - Bits 15:0 epochs between pulses, 1 to 65,535. Zero, or any write
       while OUT_EN is set, answers PSLVERR.
   * - 0x510
     - PPS_INDEX
     - RW
     - 0
     - Index of the next top-of-second epoch. It advances by PPS_EVERY at
       every match. A write while OUT_EN is set answers PSLVERR.
   * - 0x514
     - PPS_STATUS
     - RO
     - 0
     - Bit 0 a target is armed in the comparator, bit 1 a target waits
       behind it (both seen through a synchronizer), bit 2 a target is being
       computed or waits in the core, bit 3 output stopped by time lost
       (cleared by any write to PPS_CTRL), bits 5:4 cause of the last late
       report (1 passed, 2 no free register)
   * - 0x518
     - PPS_TARGET_LO
     - RO
     - 0
     - Last target computed, bits 31:0
   * - 0x51c
     - PPS_TARGET_HI
     - RO
     - 0
     - Bits 47:32 in 15:0
   * - 0x520
     - PPS_IN_LO
     - RO
     - 0
     - Last PPS input stamp, bits 31:0. Reading it captures bits 47:32 for
       PPS_IN_HI.
   * - 0x524
     - PPS_IN_HI
     - RO
     - 0
     - Stamp bits 47:32 in 15:0, as captured by the last PPS_IN_LO read
   * - 0x528
     - PPS_IN_COUNT
     - RO
     - 0
     - Stamps taken, wrapping
   * - 0x52c
     - PPS_OUT_COUNT
     - RO
     - 0
     - Pulses fired, wrapping

The unit's TIME class sets are ``time_irq_set`` bit 0 (PPS input captured),
bit 1 (PPS output late) and bit 2 (PPS output fired), one-cycle pulses in the
core domain.

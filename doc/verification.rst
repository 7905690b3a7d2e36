Verification
============

Formal proofs
-------------

The proofs run in SymbiYosys at four channels, each on a harness in
``dv/formal`` that drives the unit's inputs freely and keeps its own view of
what the specification allows. ``make formal`` runs every ``.sby`` file there
and fails unless every task of every file passes. The whole target takes
about 6 minutes. The table lists the runs we made, with wall-clock times on
a shared machine. An unbounded result is a k-induction proof, and a bounded
one holds only up to the depth given.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Engine
     - Depth
     - Result
     - Make target
   * - ``async_fifo.sby``
     - Asynchronous FIFO at depth 8. Words are read in the order written
       and the FIFO never overflows, through resets of either side or both
     - abc bmc3
     - Bounded, 48 steps
     - Pass (2 to 3 min)
     - ``make formal``
   * - ``sample_in_fifo.sby``
     - Ring writer behind the sample FIFOs: ring addresses, block
       boundaries and the tick of every word written
     - smtbmc yices, k-induction
     - Unbounded (k = 12)
     - Pass (10 s)
     - ``make formal``
   * - ``chan_sched_service.sby``
     - A channel is never in flight on both engines. A ready channel issues
       within N (67 + 2 N) cycles, with N channels on its engine, which is
       below the specification's N x 68 + 200 cycles
     - smtbmc yices, k-induction
     - Unbounded (k = 6)
     - Pass (30 s)
     - ``make formal``
   * - ``meas_latch.sby``, task ``latch``
     - An epoch is offered only when every expected channel has latched or
       halted, with the tick, index, channel mask and count of that epoch,
       and never twice
     - smtbmc yices, k-induction
     - Unbounded (k = 1)
     - Pass (under 1 min)
     - ``make formal``
   * - ``meas_latch.sby``, task ``stream``
     - The published unit streams the header and then one record per
       latched channel in ascending order, each record carrying the epoch
       index it was latched for
     - smtbmc bitwuzla, k-induction
     - Unbounded (k = 2)
     - Pass (30 s to 2 min)
     - ``make formal``
   * - ``meas_latch.sby``, task ``latch_halt``
     - A latch and a halt of one channel in one cycle keep the latch
     - abc bmc3
     - Bounded, 12 steps
     - Fail, counterexample at step 5 (15 s)
     - ``make formal``

The DMA proofs in the same folder are run by ``make formal`` as well and are
not part of this table. No proof covers the rule that a dump never mixes old
and new configuration fields, because reconfiguration is not built yet.

Measurement unit
~~~~~~~~~~~~~~~~

The harness instantiates the epoch slots with four channels and all eight
slots. The grid is replaced by free reaches whose indices count up from zero
and free ticks, and every latch carries its epoch index as a tag in the
carrier cycle field. Indices and ticks are only copied and compared by the
slots, so we keep them to 5 and 4 significant bits. That limits each run to
31 epochs after a reset, in which the ring of slots wraps three times.
Resets are free after the first cycle. One
epoch W, one slot and one channel are chosen freely at every reset. Our view
of W follows the specification's rules for membership, latches, halts and
time lost, and the slot RAM model stores only the watched entry, so a record
read from the wrong slot or channel shows a wrong tag.

Two things are assumed of the inputs. A latch for an epoch never arrives in
the cycle in which the writer reaches the epoch tick, because it comes from
the burst that holds that tick. A latch and a halt of one channel never meet
in one cycle in the ``latch`` and ``stream`` tasks. The ``latch_halt`` task
lifts that assumption and fails: the slots apply the halt first and drop the
latch, where the specification keeps it. This is an open fault of the RTL.

Channel scheduler
~~~~~~~~~~~~~~~~~

The harness holds the control fields and both round-robin pickers at four
channels, with the engine choice chosen freely at each reset and resets
free after the first cycle. Prefetch and engine are abstract: a burst takes
at most 64 cycles and a prefetch at most 51, either may end early, and the
engine always accepts a finished descriptor. The loop processor retires each
event within 4 cycles, and stamps, starts and releases are free.

The bound is built in three steps that are proved together. Each engine
makes its next pick within 66 cycles of its last issue, plus 2 cycles for
every pick cancelled because its channel had just halted for overrun, and a
channel cancels at most once in that time. Round robin lets at most the
other channels of the engine issue ahead of a waiting channel. A turn
therefore costs at most 67 cycles and 2 more per cancelled pick, and at four
channels on one engine a ready channel issues within 300 cycles, against
472 for the specification's bound. The prefetch limit matters, because a
prefetch longer than a burst would lengthen every turn.

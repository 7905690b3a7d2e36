DMA rings
~~~~~~~~~

The DMA writes three rings in memory: observables (0), snapshots (1) and
acquisition results (2). Each ring has a base address, a size in bytes, a
published write pointer, a software read pointer, an enable, a threshold and a
drop counter. Pointers are byte offsets from the base and multiples of 16. The
ring is empty when the two pointers are equal, and at most ``SIZE - 16`` bytes
are ever filled, so the ring is full when the write pointer is 16 bytes behind
the read pointer.

Units and admission
^^^^^^^^^^^^^^^^^^^

A producer offers a whole unit on its record stream: one record, or for
observables a whole epoch of ``2 + 2 x channels`` beats. The DMA keeps its own
reservation pointer, which runs ahead of the published pointer by the units
that are accepted and not yet published. A unit of B beats is accepted when
all of these hold:

* the ring is enabled;
* B is not zero;
* the bytes reserved ahead of ``RD_PTR`` plus ``16 x B`` are at most
  ``SIZE - 16``;
* for the snapshot and acquisition rings, the ring's staging buffer has room
  for all B beats (64 beats per ring) and fewer than eight accepted units are
  waiting there to be cut into bursts.

Otherwise the unit is dropped, counted in ``DROPS`` and reported on the
ring's drop pulse. As an example, an observable ring of 16,384 bytes that
software does not read holds five epochs of 96 channels (5 x 3,104 = 15,520
bytes), and the sixth epoch is dropped. A snapshot or acquisition unit of more
than 64 beats is always dropped.

The answer (``unit_ready`` with ``unit_accept``) comes five cycles after the
first cycle of ``unit_valid``. ``RD_PTR`` is sampled in the cycle after the
first, so a read pointer written while an offer is being decided is seen by
the next offer only. A write to ``BASE_LO``, ``BASE_HI``, ``SIZE`` or
``CTRL``, or an error response on the ring, restarts the decision, and the
answer then comes five cycles after the restart. The observable ring never drops a unit
for want of staging: while eight of its units are waiting, its answer is
held back instead.

After an accept the producer sends the B beats. The snapshot and
acquisition rings take every beat as it comes (``beat_ready`` is high through
the unit). The observable ring streams from the measurement unit's slot RAM at
the DMA's pace, and ``beat_ready`` is low while its staging buffer is full,
which happens only while the AXI write channels are backpressured.

Bursts
^^^^^^

Staged beats are cut into bursts. A burst never holds beats of two units, and
its length is the smallest of 16, the beats left in the unit, the beats to the
next 4 KB boundary and the beats to the ring end, so a unit that wraps is
split at the ring end and continues at the base. A burst is offered for the
address channel only when all its beats are staged. The three rings are
served round robin, starting after the ring served last, so a ring with a
burst ready waits for at most two bursts of the others. Up to eight bursts are
in flight (from the address handshake to the response), all on ID 0, and W
data follows address order. ``awcache`` is 0011, ``awprot`` 000, ``wstrb``
all ones, and ``bready`` is high at every cycle out of reset. The master may
present W data of a burst before its address handshake completes.

Publication
^^^^^^^^^^^

The published write pointer (``WR_PTR``) moves over a unit when the response
to the unit's last burst is OKAY, because responses arrive in order and every
earlier burst has then been answered OKAY too. ``WR_PTR`` and the ring's publish
pulse change two cycles after that response handshake. Software owns everything between ``RD_PTR`` and ``WR_PTR``, and always
finds whole units there.

The threshold pulse of a ring is raised three cycles after a publish pulse
when ``FILL`` (then computed with the current ``RD_PTR``) is at or above
``THRESHOLD`` bytes. A threshold of 0 disables it. ``FILL`` follows the
pointers two cycles late.

Error responses
^^^^^^^^^^^^^^^

An error response (SLVERR, DECERR, or any response other than OKAY) on a
burst of a unit that is still in flight drops that unit and every later unit
of the ring already accepted, whether its beats are still being received,
staged or in flight. Each dropped unit is counted once in ``DROPS`` (the ring's
``STATUS`` units-in-flight count is added in one step). The reservation
rewinds to ``WR_PTR``, the ring is stopped (``CTRL`` enable cleared, ``STATUS``
bit 1 set) and the ring's error pulse is raised. Bursts already issued still
complete, with their W data, and their responses are consumed without effect.
Beats that the producer still sends for a dropped unit are taken and thrown
away. Units offered while the ring is stopped are dropped and counted. The
memory beyond ``WR_PTR`` may hold parts of dropped units, and software must
not read past ``WR_PTR``.

Writing ``CTRL`` with the enable set clears ``STATUS`` bit 1 and restarts the
ring, and the next accepted unit is written at ``WR_PTR``. An error response
in the same cycle as a ``CTRL`` write leaves the ring stopped.

Clearing the enable without an error stops admission only. Units already
accepted are still written and published.

Interrupt set pulses
^^^^^^^^^^^^^^^^^^^^

Each ring has four one-cycle set pulses towards the register block.

.. list-table::
   :header-rows: 1

   * - Pulse
     - Raised when
     - Status bit it sets
   * - ``ring_published[r]``
     - A unit is published
     - Snapshot written (ring 1) where the register block uses it
   * - ``ring_threshold[r]``
     - ``FILL`` after a publish is at or above ``THRESHOLD``
     - EPOCH_STATUS bit 2, SNAP_STATUS bit 2, ACQ_STATUS bit 2
   * - ``ring_dropped[r]``
     - One or more units are counted in ``DROPS``
     - EPOCH_STATUS bit 1, SNAP_STATUS bit 1, ACQ_STATUS bit 1
   * - ``ring_axi_err[r]``
     - The ring is stopped by an error response
     - ERROR_STATUS bit 3, 4 or 5

Reset
^^^^^

The DMA and its AXI port are in the core domain, and the port's reset is the
core's synchronized reset. The DMA's flops reset on every rising edge of
``clk`` at which that reset is low, and from the first such edge
``awvalid``, ``wvalid``, ``bready``, ``unit_ready`` and ``beat_ready`` are
low and the register bus gives no ``ack``. ``bready`` rises on the first
edge at which the reset is high again. ``awvalid`` and ``wvalid`` stay low
until a ring has been set up and enabled, so neither rises on that edge. At
the top level, counting the first edge that samples the new level of
``rst_n`` as the first, the outputs fall on the third rising edge after
``rst_n`` falls and ``bready`` rises on the third after ``rst_n`` rises. A
reset of the sample domain alone does not reach the DMA.

A core reset forgets every unit, whether it is being offered, received,
staged, planned, issued or waiting for its response. The master gives up on
its bursts at once. It sends no further beat and waits for no response, and
a burst that it abandons is neither published nor counted in ``DROPS``.
Note that ``awvalid`` and ``wvalid`` fall here without a handshake, which
AXI4 allows only because the interface is in reset.

.. list-table::
   :header-rows: 1

   * - State of a burst at the reset
     - What the master does
     - Memory afterwards
   * - Address offered, not yet accepted
     - Drops ``awvalid``. Beats sent ahead of the address are not completed
     - Unchanged by the burst
   * - Address accepted, no beat sent
     - Never sends the beats
     - Unchanged by the burst
   * - Some beats sent, ``wlast`` not sent
     - Never sends the rest
     - The beats that the slave took may or may not be written, the rest
       unchanged
   * - Every beat sent, response outstanding
     - Holds ``bready`` low in reset and never takes the response
     - The burst may be written whole or in part

After the reset every ring register holds its reset value (see `DMA
registers`_). ``BASE_LO``, ``BASE_HI``, ``SIZE``, ``WR_PTR``, ``RD_PTR``,
``THRESHOLD``, ``DROPS`` and ``FILL`` read 0, every ring is disabled with
``STATUS`` 0, and no interrupt pulse is raised for the forgotten units. The
DMA writes nothing to memory until software sets a ring up and enables it
again. Units published before the reset stay in memory as they were written,
but ``WR_PTR`` is lost with the reset, so software that wants them must read
the pointers before it resets the core.

Software restarts a ring as after power-up: it writes ``BASE_LO``,
``BASE_HI``, ``SIZE`` and ``THRESHOLD``, and then ``CTRL`` with the enable
set. The first accepted unit is written at the base. The register bus
answers an access in the first cycle after the reset normally, in the third
cycle of its request. A unit offered before its ring is enabled, even in the
first cycle after the reset, is answered as usual and dropped, so ``DROPS``
counts it.

Memory side
^^^^^^^^^^^

Because the master forgets its bursts, the AXI slave must be reset with the
core, as AXI4 expects of every component on one ``ARESETn``. The slave's
reset must overlap the core's reset by at least one cycle, and while in
reset the slave must drive ``bvalid`` low (as AXI4 requires) and also
``awready`` and ``wready`` low. It must leave reset holding no burst and no
response. A slave whose reset is the block's own ``rst_n``, directly or
through its own synchronizer, meets this, because ``rst_n`` is held low for
at least 16 cycles (see `Clocks and resets`_). Either side may then leave
reset first. A slave that is not reset could answer an abandoned burst after
the core restarts, or take new beats as the rest of an abandoned burst, and
the DMA would publish the wrong data.

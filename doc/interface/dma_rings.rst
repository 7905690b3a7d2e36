DMA rings
~~~~~~~~~

There are three rings: observables (0), snapshots (1) and acquisition results
(2). Each has a base address, a size in bytes, a published write pointer, a
software read pointer, an enable, a threshold and a drop counter. Pointers are
byte offsets from the base, multiples of 16. The ring is empty when the two
pointers are equal, and at most ``SIZE - 16`` bytes are ever filled.

A producer offers a whole unit: one record, or for observables a whole epoch.
The DMA accepts the unit only if the ring is enabled and has room for all of
it beyond every unit already accepted; for the snapshot and acquisition rings
it also needs staging space for the whole unit, so a producer never waits
inside a unit. Otherwise the unit is dropped and counted. Observable epochs
stream from the epoch slots at the DMA's pace, which is why they need no
staging space.

Bursts are up to 16 beats, never cross a 4 KB boundary or the ring's end (a
unit that wraps is split there), and up to 8 bursts are outstanding, all on ID
0. W data follows AW order. The published write pointer advances over a unit
only when every response of that unit and of every earlier unit was OKAY.

An error response (SLVERR or DECERR) drops the failing unit and every later
unit already accepted, counts each of them once in the drop counter, rewinds
the reservation to the published write pointer, stops the ring (clears its
enable and sets its error status bit) and raises the error interrupt. Bursts
already issued still complete and their responses are consumed. Units
offered while the ring is stopped are dropped and counted. Software
re-enables the ring, and writing resumes at the published pointer.

The threshold status bit of a ring sets when its fill level after a publish is
at or above ``THRESHOLD`` bytes (a threshold of 0 disables it).

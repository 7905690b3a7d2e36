DMA registers
~~~~~~~~~~~~~

Ring r has its registers at 0x300 + 0x40 r for r = 0 to 2. An access to
offsets 0x28 to 0x3c, or to the window at 0x3c0, answers PSLVERR. Every
access is answered in the third cycle of the DMA's register bus request,
and a write takes effect at the end of that cycle.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - BASE_LO
     - RW
     - 0
     - Base address bits 31:4 in 31:4; bits 3:0 read zero and ignore writes
   * - 0x04
     - BASE_HI
     - RW
     - 0
     - Base address bits 39:32 in 7:0; bits 31:8 read zero and ignore writes
   * - 0x08
     - SIZE
     - RW
     - 0
     - Ring size in bytes in 24:0, a multiple of 16, at least 64 and at most
       2^24
   * - 0x0c
     - WR_PTR
     - RO
     - 0
     - Published write pointer in 23:0
   * - 0x10
     - RD_PTR
     - RW
     - 0
     - Software read pointer in 23:0
   * - 0x14
     - CTRL
     - RW
     - 0
     - Bit 0 enable. Writing 1 also clears STATUS bit 1.
   * - 0x18
     - STATUS
     - RO
     - 0
     - Bit 0 enabled, bit 1 stopped by an error response, bits 31:16 units
       accepted and not yet published
   * - 0x1c
     - THRESHOLD
     - RW
     - 0
     - Fill level in bytes in 24:0 for the threshold pulse, 0 disables it
   * - 0x20
     - DROPS
     - RW
     - 0
     - Dropped units. A write stores the value, and drops in the same cycle
       are added to it.
   * - 0x24
     - FILL
     - RO
     - 0
     - Bytes from RD_PTR to WR_PTR in 23:0, two cycles behind the pointers

Byte strobes select the bytes that a write changes, and the checks below
apply to the value after the merge. These writes answer PSLVERR and change
nothing:

* any write to WR_PTR, STATUS or FILL;
* BASE_LO, BASE_HI or SIZE while the ring is enabled or has units in flight
  (STATUS bits 31:16 not zero);
* SIZE that is not a multiple of 16, below 64 or above 2^24;
* RD_PTR that is not a multiple of 16 or not below SIZE;
* CTRL with the enable set while SIZE is 0.

Writing SIZE sets WR_PTR, RD_PTR and the reservation to 0, so the ring starts
empty. Software must only move RD_PTR forward, up to WR_PTR, because the DMA
takes every byte between WR_PTR and RD_PTR as free.

DMA registers
~~~~~~~~~~~~~

Ring r has its registers at 0x300 + 0x40 r.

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
     - Base address bits 31:4 in 31:4; bits 3:0 read zero
   * - 0x04
     - BASE_HI
     - RW
     - 0
     - Base address bits 39:32 in 7:0
   * - 0x08
     - SIZE
     - RW
     - 0
     - Ring size in bytes, a multiple of 16, at least 64 and at most 2^24
   * - 0x0c
     - WR_PTR
     - RO
     - 0
     - Published write pointer
   * - 0x10
     - RD_PTR
     - RW
     - 0
     - Software read pointer
   * - 0x14
     - CTRL
     - RW
     - 0
     - Bit 0 enable. Writing BASE or SIZE while enabled answers PSLVERR.
       Enabling a ring whose pointers are both 0 starts it empty.
   * - 0x18
     - STATUS
     - RO
     - 0
     - Bit 0 running, bit 1 stopped by an error response, bits 31:16 units in
       flight
   * - 0x1c
     - THRESHOLD
     - RW
     - 0
     - Fill level in bytes for the threshold status bit
   * - 0x20
     - DROPS
     - RW
     - 0
     - Dropped units. A write stores the value, and a drop in the same cycle
       is added to it.
   * - 0x24
     - FILL
     - RO
     - 0
     - Bytes between RD_PTR and WR_PTR

Writing RD_PTR with a value that is not a multiple of 16 or not below SIZE
answers PSLVERR. Writing SIZE resets both pointers to 0.

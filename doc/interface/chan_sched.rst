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
     - Bit 0 stop, bit 1 commit, bit 2 guarded commit
   * - 0x04
     - STATUS
     - RO, W1C
     - 0
     - Bits 2:0 state (0 idle, 1 starting, 2 tracking, 3 halted), bit 3
       active bank, bit 4 engine in use, bit 5 commit pending, bit 6 guard
       window open; sticky causes (W1C): bit 8 overrun, bit 9 time lost,
       bit 10 band lost, bit 11 commit done, bit 12 commit aborted, bit 13
       rollback, bit 14 guard passed, bit 15 loss of lock
   * - 0x08
     - STAMP_LO
     - RO
     - 0
     - Last B_eff stamp, bits 31:0
   * - 0x0c
     - STAMP_HI
     - RO
     - 0
     - Bits 38:32 of the stamp in 6:0
   * - 0x10
     - CFG
     - RW
     - 0
     - Bit 0 band, bit 1 engine, bits 3:2 signal mode (0 BPSK 1.023,
       1 BOC(1,1), 2 BPSK 10.23; 3 answers PSLVERR)
   * - 0x14
     - SPACING
     - RW
     - 16,384
     - Tap spacing d in 2^-16 chip, 3,277 to 32,768
   * - 0x18
     - LAG
     - RO
     - 0
     - Blocks complete and not yet processed
   * - 0x1c
     - NEXT_EPOCH
     - RO
     - 0
     - Index of the channel's next epoch

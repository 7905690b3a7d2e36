.. list-table:: Code generator part
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x40
     - CODE_CFG
     - RW
     - 0
     - Bit 0 source (0 LFSR, 1 memory), bit 1 combine (A ^ B), bit 2 Galois A,
       bit 3 Galois B
   * - 0x44
     - CODE_LEN
     - RW
     - 1,023
     - Primary code length in chips
   * - 0x48
     - MEM_BASE
     - RW
     - 0
     - Code RAM word address of chip 0
   * - 0x4c-0x58
     - LFSR_A_FB, LFSR_A_OUT, LFSR_A_SEED, LFSR_A_RESET
     - RW
     - 0, 0, 0, 1,023
     - Register A feedback mask, output mask, seed (13:0), reset length
   * - 0x5c-0x68
     - LFSR_B_FB, LFSR_B_OUT, LFSR_B_SEED, LFSR_B_RESET
     - RW
     - 0, 0, 0, 1,023
     - Register B, same layout
   * - 0x6c
     - SEC_LEN
     - RW
     - 1
     - Secondary code length, 1 to 100
   * - 0x70-0x7c
     - SEC_CODE0-3
     - RW
     - 0
     - Secondary code bits, bit i of the code at bit i mod 32 of word i / 32

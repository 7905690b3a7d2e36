Sample input registers
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x200
     - BAL_CTRL
     - RW
     - 0x0a
     - Bits 4:0 window length N, the window is 2^N words (N from 1 to 20;
       other values answer PSLVERR)
   * - 0x204
     - BAL_L1
     - RO
     - 0
     - Band 0 last window: bits 15:0 positive sign-I count / 2^(N-10)...
       see below
   * - 0x208
     - BAL_L5
     - RO
     - 0
     - Band 1, same layout
   * - 0x20c
     - BAL_SEQ
     - RO
     - 0
     - Number of windows completed, modulo 2^32
   * - 0x210
     - WORD_LOST
     - RO
     - 0
     - Bits 15:0 band 0 and 31:16 band 1 lost-word counts, saturating

The balance counts of one window are held as 32-bit totals in BAL_I_L1
(0x214), BAL_Q_L1 (0x218), BAL_I_L5 (0x21c) and BAL_Q_L5 (0x220), all read-only;
BAL_L1 and BAL_L5 hold the same counts scaled to 16 bits each (I in 15:0, Q
in 31:16) by dropping N-10 low bits when N is above 10.

Register access
~~~~~~~~~~~~~~~

The APB slave decodes the address in the setup cycle. A global or interrupt
register answers in the first access cycle, so such a transfer takes exactly
two cycles. A write to one of them takes effect at the end of the setup
cycle, and a read returns the value held during the setup cycle. A unit
window raises that unit's register bus request in the first access cycle and
holds PREADY low until the unit acknowledges, so a forwarded transfer takes at
least four cycles. The full 20-bit address is forwarded unchanged. Units must
acknowledge within 64 cycles, and the slave has no timeout of its own.

PREADY is low while the core is in reset and in the cycle after. A transfer
whose access phase is still open when the reset ends is decoded again and
completed as a new transfer. PRDATA is zero for writes and for errors.

The C header ``include/lfg_regs.h`` gives every offset and field of the map.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4c464711
     - Bits 31:8 the block identifier 0x4c4647 ("LFG"), bits 7:4 the major
       and bits 3:0 the minor version (1.1; release 1.0 reads 0x4c464710)
   * - 0x004
     - BUILD
     - RO
     - see text
     - Bits 7:0 channels, 15:8 acquisition lanes / 8, 19:16 snapshot
       milliseconds
   * - 0x008
     - SCRATCH
     - RW
     - 0
     - Software scratch
   * - 0x00c
     - TICK_LO
     - RO
     - 0
     - Ring writer tick, low 32 bits; reading it captures the high half
   * - 0x010
     - TICK_HI
     - RO
     - 0
     - Ring writer tick bits 47:32 as captured by the last TICK_LO read
   * - 0x014
     - TIME_STATUS
     - RO
     - 0
     - Bit 0 receiver time valid, bit 1 time lost

BUILD reads 0x00048060 in the full build (96 channels, 128 eights of lanes,
4 ms) and 0x00011010 in the reduced build. The ring writer tick is
``wr_tick`` of the sample input, so it advances by 64 with every word of
the bands written. TIME_STATUS bit 0 is high while the ring writer is in sequence. Bit
1 sets when the time-lost state is entered and clears when receiver time is
valid again, that is when the ring writer has restarted. The sticky record
of the event is ERROR_STATUS bit 0.

Interrupts
~~~~~~~~~~

Each class has a status register of sticky bits (W1C) and an enable register
(RW, reset 0). A class output is high while any enabled status bit is set.
The outputs are registered, so an output follows its status and enable one
cycle later. A hardware set in the cycle of a clearing write wins, and byte
strobes apply to W1C writes as to RW writes. The channel class has no status
bits of its own. A channel's pending bit sets when any sticky cause of its
channel STATUS sets, and CHAN_STATUS bit 0 is the OR of the pending bits
whose mask bit is set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
   * - 0x100 / 0x104
     - EPOCH_STATUS / EPOCH_ENABLE
     - 0 epoch published, 1 epoch dropped, 2 observable ring threshold
   * - 0x108 / 0x10c
     - SNAP_STATUS / SNAP_ENABLE
     - 0 snapshot written, 1 snapshot dropped, 2 snapshot ring threshold,
       3 restore or start done, 4 restore failed
   * - 0x110 / 0x114
     - ACQ_STATUS / ACQ_ENABLE
     - 0 search done, 1 result dropped, 2 acquisition ring threshold,
       3 handover done, 4 capture done, 5 capture aborted, 6 search or
       handover failed
   * - 0x118 / 0x11c
     - CHAN_STATUS / CHAN_ENABLE
     - 0 any unmasked channel pending (RO) / 0 class enable
   * - 0x120 / 0x124
     - TIME_STATUS / TIME_ENABLE
     - 0 PPS input captured, 1 PPS output late, 2 PPS output fired
   * - 0x128 / 0x12c
     - ERROR_STATUS / ERROR_ENABLE
     - 0 time lost, 1 band 0 word lost, 2 band 1 word lost, 3 observable ring
       AXI error, 4 snapshot ring AXI error, 5 acquisition ring AXI error,
       6 band 0 gain at a limit, 7 band 1 gain at a limit
   * - 0x140-0x148
     - CHAN_PENDING0-2
     - Channel c pending at bit c mod 32 of word c / 32 (W1C)
   * - 0x150-0x158
     - CHAN_MASK0-2
     - Channel interrupt enables, same layout (RW)

Bits above those listed are zero and ignore writes. In the reduced build the
pending and mask bits of channels 16 to 95 are zero. Any other offset in
0x000-0x1ff answers PSLVERR, and so does a write to ID, BUILD, TICK_LO,
TICK_HI, TIME_STATUS or CHAN_STATUS. The header names the interrupt registers
with the prefix ``LFG_IRQ_`` to keep the time class apart from the global
TIME_STATUS.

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
     - 0x4c464701
     - Block identifier and version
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
     - Captured ring writer tick, bits 47:32
   * - 0x014
     - TIME_STATUS
     - RO
     - 0
     - Bit 0 receiver time valid, bit 1 time lost (until core reset or
       the next valid word after a sample-domain reset)

Interrupts
~~~~~~~~~~

Each class has a status register of sticky bits (W1C) and an enable register
(RW, reset 0). A class output is high while any enabled status bit is set.
The channel class uses a per-channel pending vector instead, set when any
channel status cause sets.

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
       3 handover done
   * - 0x118 / 0x11c
     - CHAN_STATUS / CHAN_ENABLE
     - 0 any channel pending (RO summary) / 0 class enable
   * - 0x120 / 0x124
     - TIME_STATUS / TIME_ENABLE
     - 0 PPS input captured, 1 PPS output late, 2 PPS output fired
   * - 0x128 / 0x12c
     - ERROR_STATUS / ERROR_ENABLE
     - 0 time lost, 1 band 0 word lost, 2 band 1 word lost, 3 observable ring
       AXI error, 4 snapshot ring AXI error, 5 acquisition ring AXI error
   * - 0x140-0x148
     - CHAN_PENDING0-2
     - Channel c pending at bit c mod 32 of word c / 32 (W1C)
   * - 0x150-0x158
     - CHAN_MASK0-2
     - Channel interrupt enables, same layout (RW)

Bits above those listed are zero and ignore writes.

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
     - Primary code length in chips, 1,023 to 10,230
   * - 0x48
     - MEM_BASE
     - RW
     - 0
     - Code RAM word address of chip 0, bits 9:0
   * - 0x4c-0x58
     - LFSR_A_FB, LFSR_A_OUT, LFSR_A_SEED, LFSR_A_RESET
     - RW
     - 0, 0, 0, 1,023
     - Register A feedback mask, output mask and seed (bits 13:0), and reset
       length R (bits 13:0, 8 to 16,383)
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
       (SEC_CODE3 holds bits 99:96 in 3:0)

Code generator registers
^^^^^^^^^^^^^^^^^^^^^^^^

The registers read and write the channel's shadow bank. A write merges the
strobed bytes into the register and then checks the whole bank entry. It
answers PSLVERR and changes nothing when a bit outside the register's field is
set, when CODE_LEN, a reset length or SEC_LEN leaves its range, or when the
source is memory and the code runs past the RAM end, that is MEM_BASE +
ceil(CODE_LEN / 256) > 1,024. Because the check covers the entry, a memory code
near the RAM end is best written as CODE_LEN, then MEM_BASE, then CODE_CFG. A
reset length below 8 is refused because the generator makes eight chips a
cycle and allows one reload per register in each group of eight.

When the reconfiguration unit requests a copy of a channel (``copy_valid``
of the bank interface, which a start pulses together with its bank flip), the
unit copies the channel's active entry into the shadow. Until that copy is
written (a few cycles, longer if many channels are copied together), shadow
writes of the channel answer PSLVERR, and a shadow read returns the old shadow
entry. A bank flip alone copies nothing. Shadow writes also answer PSLVERR
while the channel's ``lock`` bit is set, that is while a commit is pending or
a guard window is open. A write that is in progress when its channel flips,
is marked for a copy or is locked also answers PSLVERR and has no effect.
Reads never answer PSLVERR inside the part.

A core reset returns every register of both banks to its reset value. The code
RAM keeps its contents.

Code RAM window
^^^^^^^^^^^^^^^

Addresses 0x20000 to 0x27fff map the code RAM as described under memory codes.
A read returns the 32-bit slice of the RAM word. A write changes the bytes
whose strobe is set and leaves the other 224 bits of the RAM word alone (the
RAM wrapper reads the word and writes it back merged). Every aligned address
of the window answers without error.

Code state and the chip sequence
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The code state at a chip position holds the period number, the chip index
within the period, the secondary index of that period, and for each register
its state and its count of chips since its last load. The state gives the
chip's value directly: for an LFSR code the primary chip is
``parity(lfsr_a & OUT_A) ^ (combine & parity(lfsr_b & OUT_B))``, and for a
memory code it is the RAM bit named by the chip index. The chip value is the
primary chip XOR bit ``sec`` of the secondary code.

One chip forward, the state changes as follows:

#. If the chip is the last of the period, the next state is chip 0 of period
   + 1, the secondary index moves on (back to 0 after SEC_LEN - 1), both
   registers are loaded with their seeds and both counts are 0.
#. Otherwise the chip index increments, and for each register, if its count
   + 1 equals its reset length, the register is loaded with its seed and its
   count is 0. If not, the register steps once (see LFSR codes) and its count
   increments.

Register B steps and reloads even when the combine bit is clear. For memory
codes both register states and both counts are always 0. A state whose count
is not below its reset length, or whose chip is not below the code length, is
outside the contract.

Chip window
^^^^^^^^^^^

A request carries the state at the window base and ``advance``, which must be
below 160 (the largest code word moves the base 136 chips). The response
carries:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``chips[j]``
     - Chip value at position base + j, for j from 0 to 159, stepping the
       state as above across any period end
   * - ``wrap``
     - 1 when the chip at some offset W from 1 to 159 is chip 0 of a period
       (a base on chip 0 is not flagged)
   * - ``wrap_off``
     - That offset W when ``wrap`` is 1, otherwise 0
   * - ``next``
     - The full code state at base + ``advance``

Since a period has at least 1,023 chips, at most one period starts inside a
window. The chips after a period start carry the next secondary bit, and those
before it the base period's bit.

Each engine has its own window generator. Its ``req_ready`` is high only while
it holds no request, so it takes one request at a time. A response to a window
that does not switch bank comes at most 28 cycles after acceptance for an LFSR code and in about half that for a
memory code, inside the interface's 32. The configuration entry is read
from the bank named in the request in the first cycle or two after acceptance.
An LFSR request spends four cycles finding the register's eight-chip matrix
and then makes eight chips a cycle for 20 cycles. A memory request reads three
RAM words (the base chip's word, the one after it and the code's first word).

Bank switch in a window
^^^^^^^^^^^^^^^^^^^^^^^

While a commit of the channel is armed and not complete, the request carries
``sw`` with the new bank, the target period p_t and its secondary index. The
window switches only when ``base.period + 1`` equals ``sw.period`` and a
period starts inside the window, at offset W. Such a window is made in two
passes. The first runs the request's bank from the base to offset W, and the
second runs the new bank from chip 0 of p_t. The response then carries:

.. list-table::
   :header-rows: 1

   * - Field
     - Value in a switched window
   * - ``chips[j]``
     - For j below W, the old bank's chip as in an ordinary window. From W on,
       chip j - W of the new bank's code in p_t, with secondary bit
       ``sw.sec``
   * - ``wrap``, ``wrap_off``
     - 1 and W
   * - ``switched``
     - 1
   * - ``old_next``
     - The old code's chip at W: its chip 0 with secondary index
       ``(base.sec + 1) mod SEC_LEN_old``
   * - ``new_prev``
     - The new code's chip L_new - 1 with secondary index
       ``(sw.sec - 1) mod SEC_LEN_new``
   * - ``advance``
     - The advance used, see below
   * - ``sw_sample``
     - The first sample n from 0 to 511 with
       ``(2 * 2^32 + code_frac + n * code_fw) >> 32 >= W``, or 512 when no
       sample reaches W
   * - ``next``
     - The state at base + ``advance``. It lies in the new bank, in period
       p_t with chip ``advance - W`` and secondary index ``sw.sec``, once
       ``advance`` is W or more

In any other window ``switched``, ``old_next`` and ``new_prev`` are 0,
``sw_sample`` is 512 and ``advance`` is the request's. The switch sample is
found for every switched window, because the engine picks each sample's bank
by it. When the chip rate changes (``sw_rate`` is not ``RATE_SAME``) and the
burst makes the switch dump, the base moves by ``E >> 32`` with
``E = code_frac + n_d * code_fw + (512 - n_d) * sw_code_fw`` and n_d the
switch sample. Otherwise it moves by the request's ``advance``. The burst
makes the switch dump when a sample reaches W and the prompt of the block's
previous sample did not (W of 3 or more, or W of 2 with ``code_frac`` below
``code_fw``, see `Dump`_). A start at W of 1, or of 2 with ``code_frac`` at or
above ``code_fw``, was dumped by the burst before, which already changed the
rate, so the window keeps the request's advance although its switch sample
is 0.

We find n_d by a binary search over the sample index, two cycles a bit
because the prompt is 42 bits wide, and form E by shift and add. The new
code's last chip comes from a third code RAM read for a memory code, and for
an LFSR code from a loop that reduces L_new - 1 by each register's reset
length and raises the step matrix to that count by squaring. All of this runs
beside the two passes, except that a chip-rate change must know the advance
before the passes start, since the capture of ``next`` depends on it. A
switched window is therefore answered within 48 cycles, and within 80 with a
chip-rate change (the code_gen_switch test of ``make test`` measures 35 and
66). Only the window of a commit's switch pays this, once per commit. The
acquisition fill's window generator never switches.

Code length query
^^^^^^^^^^^^^^^^^

The ``query`` port (``lfg_code_query_if.generator``) gives the reconfiguration
unit the code length and secondary length of one bank of a channel at the
arming of a commit. The requester holds ``req``, ``chan`` and ``bank`` until
``ack``. The unit reads the bank entry on the configuration RAM's read port
at the lowest priority, and ``ack`` pulses two cycles after the read is
granted, with ``code_len`` and ``sec_len`` valid in that cycle and held until
the next query. A query therefore never delays a window, and waits at most a
few cycles behind them.

Seek
^^^^

For a seek request (chip c, secondary index s, period p, advance a of up to 40
bits, bank b) the unit computes, from bank b of the channel, with L the code
length and N the secondary length:

* ``q = (c + a) / L`` and the new prompt chip ``k = (c + a) mod L``,
* period ``p + q`` modulo 2^32 and secondary index ``(s + q) mod N``,
* the base two chips behind the prompt: chip ``k - 2``, or, when k is below 2,
  chip ``k + L - 2`` of period ``p + q - 1`` with the secondary index one
  back (N - 1 after 0),
* each register's count as the base chip modulo its reset length, and its
  state as the seed stepped that many times. Memory codes answer 0 for both.

The response is the state at the base. ``rsp_err`` is set, with a zero state,
only for a channel number at or above ``NumChannels``. The division is long
division, one quotient bit a cycle, and the register stepping makes eight
chips a cycle, so a seek takes at most about 2,110 cycles. ``req_ready`` is high only while no seek is in
progress.

Acquisition fill
^^^^^^^^^^^^^^^^

The fill port streams the primary code of one channel's bank to the
acquisition unit, from chip 0 to chip L-1 without the secondary code. The bank
is the channel's active bank when ``active`` is 1 and its shadow bank
otherwise, taken when the request is accepted. Beat w carries chips 8w to
8w+7 in bits 0 to 7, the last beat has ``data_last`` and ``length`` = L, and
chips past L in the last beat are zero. ``req_ready`` is high only while no
fill is in progress. A channel number at or above ``NumChannels`` is refused
with a single beat that has ``data_last`` and ``err``.

The fill path has a window generator of its own, which steps the code 152
chips a request, and it sends each window's 19 beats while the next window is
made. From acceptance to the last beat, a fill of a 1,023-chip LFSR code takes
219 cycles and one of a 10,230-chip LFSR code 1,980 (``code_gen_fill`` in
``make test``), when no reader of higher priority meets its configuration
reads. The first beat comes within 64 cycles of acceptance, and no two beats of
a fill are more than 64 cycles apart.

The path does not wait for the seek generator, so a fill takes the same 219
cycles while a seek runs. A seek reads the configuration RAM once, as it
starts, and a seek taken in the same cycle as a configuration read of the fill
path goes first and delays the fill by one cycle.

Resets and ordering
^^^^^^^^^^^^^^^^^^^

No request is taken while the core is in reset, from the first reset cycle
on, and a request presented in the first cycle after reset is accepted one
cycle later. A window or seek accepted before a reset gets no response. A code length
query that is still held when the reset ends is read again and answered.

The two window generators, the seek path, the fill path's window, the fill
path, the register window and the code length query share one read port of
the configuration RAM, in that order of priority. A switched window reads it
twice, once for each bank. The window generators, the fill path's window and the
register window share the code RAM port the same way. A fill accepted before a
reset gets no further beats. A
register access therefore waits a few cycles at most and always answers
within the 64 cycles of the register bus. A code RAM write and a window read
of the same word in one cycle give the old word to the window.

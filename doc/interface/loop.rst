Loop processor
--------------

One loop processor serves every channel. It takes the dump and latch events
of both engines, sums dumps into integrations, runs the discriminators and
loop filters at the end of each complete integration, and writes new carrier
and code words back to the scheduler. Latch events leave it as latch records
for the measurement unit, carrying the channel's status as it stood after the
channel's previous events. Everything below is integer arithmetic. A right
shift written ``>>>`` is arithmetic and rounds toward minus infinity (floor),
``>>`` is the same on a value that cannot be negative, and ``sat_n(v)``
limits v to the n-bit two's complement range. Products and sums are exact
unless a width is named.

Events and ordering
~~~~~~~~~~~~~~~~~~~

Each engine's events enter a FIFO of eight entries. One event issues per
cycle at most, taken from the two FIFO heads in round-robin order. An event
issues only when no earlier event of its channel is still in the pipeline, so
the events of one channel are handled strictly in the order the engines
emitted them, and a latch always sees the state written by the dump before
it. Every event retires exactly 56 cycles after the cycle in which it
issues. In its retire cycle a dump pulses ``retire_valid`` and, if it
completed an integration or changed the chip rate, also ``upd_valid`` with
the new words. A latch pulses ``retire_valid`` and the latch record on
``lfg_latch_if``. A channel's next event can issue in the
cycle after the retire.

The FIFOs cannot fill. An engine emits at most one dump and one latch per
burst, a burst takes at least 64 cycles, and a channel's first event of a
burst never waits for the scoreboard (the scheduler issues the burst only
after the previous one retired). The second event of a burst waits at most
56 cycles plus a few cycles of arbitration, so a FIFO holds at most four
events. A checker assertion holds this in simulation.

A loop init (``lfg_loop_init_if``) and an image read
(``lfg_loop_image_if``) take the same path. Each issues when the channel has
no event queued or in the pipeline, and ``ack`` or ``valid`` pulses in its
retire cycle. Inits issue ahead of image reads, and both ahead of waiting
events.

State per channel
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``acc[k]``
     - 10 x 32
     - Coherent sums of the ten dump values, k as in the dump event
   * - ``cnt``
     - 5
     - Periods summed into ``acc`` (saturates at 31)
   * - ``acc_ok``
     - 1
     - The integration in ``acc`` started on a boundary with nothing skipped
   * - ``last_bank``
     - 1
     - Bank of the last dump
   * - ``prev_i``, ``prev_q``, ``prev_ok``
     - 16, 16, 1
     - Normalized prompt of the last complete integration, for the FLL
   * - ``prompt_i``, ``prompt_q``, ``pscale``
     - 24, 24, 2
     - Coherent prompt of the last complete integration in the record
       scale of `Latch records`_, and that scale
   * - ``sign``, ``sign_ok``
     - 1, 1
     - Sign of the last dump's prompt I
   * - ``hist[b]``
     - 20 x 8
     - Bit-sync histogram, saturating at 255
   * - ``bs_found``, ``bs_phase``
     - 1, 5
     - Bit sync found and the bin that found it
   * - ``F``
     - 40
     - Carrier frequency integrator, cycles per sample times 2^40
   * - ``R``
     - 40
     - Frequency rate integrator, change of ``F`` per integration times 2^16
   * - ``C``
     - 40
     - Code frequency integrator, chips per sample times 2^40, without aiding
   * - ``base``
     - 32
     - Carrier word at the loop init, the zero of the code aiding
   * - ``pli``
     - 16
     - Phase-lock indicator, mean absolute phase error in 2^-16 cycle
   * - ``lock``
     - 3
     - Phase lock, signal present and side-peak flags (record bits 0, 1, 3)
   * - ``sp_cnt``
     - 4
     - Side-peak counter
   * - ``slips``
     - 16
     - Slip count, wrapping
   * - ``s2``, ``s4``, ``n``
     - 24, 40, 8
     - C/N0 moment sums and the count in the current window
   * - ``cn0``
     - 16
     - Last C/N0 estimate, dB-Hz times 256
   * - ``last_car``, ``last_code``
     - 32, 32
     - Carrier and code words of the channel's last loop update or loop init
   * - ``wid``, ``cn0_wait``
     - 1, 1
     - Sample width of the last dump (1 for two-bit) and the C/N0 restart
       mark, see `Loop processor with two-bit samples`_
   * - ``ilen``
     - 3
     - Length code of the last dump's integration, the code that gave N in
       `Coherent summing`_ (0 while bit sync is not found under the bit sync
       source)

A channel that was never initialized since reset reads as all zeros.

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

Each channel has two banks of these registers. APB reads and writes reach
the shadow bank (the one not active in ``lfg_bank_if``). Every event uses the
bank it carries. When ``copy_valid`` names a channel, the active bank is
copied into the shadow once none of that channel's events is queued or in the
pipeline. Until the copy is written, and while ``lock`` is set for the
channel, writes to its loop registers answer PSLVERR. A flip alone copies
nothing, so after a guarded commit the shadow keeps the old configuration
for a rollback. Unlisted bits read as zero and ignore writes. A write whose
merged value breaks a rule in the table answers PSLVERR and changes nothing.
Offsets 0xc0-0xdf answer PSLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x80
     - LOOP_CFG
     - RW
     - 0x0502
     - Bits 1:0 PLL order (1 to 3, 0 answers PSLVERR), bit 2 component
       (0 data, 1 pilot), bits 6:4 integration length code, bits 10:8 bit
       length code, bits 13:12 bit phase source (0 software, 1 bit sync,
       2 secondary code, 3 answers PSLVERR), bit 16 side-peak detection.
       Length codes 0 to 5 mean 1, 2, 4, 5, 10 and 20 code periods, 6 and 7
       answer PSLVERR. On the data component the integration length must
       divide the bit length, or the write answers PSLVERR.
   * - 0x84
     - BIT_START
     - RW
     - 0
     - Period number at which a data bit starts (software source)
   * - 0x88
     - PLL_K1
     - RW
     - 0
     - PLL proportional gain: bits 15:0 K, bits 20:16 shift s
   * - 0x8c
     - PLL_K2
     - RW
     - 0
     - PLL gain into ``F``, same layout
   * - 0x90
     - PLL_K3
     - RW
     - 0
     - PLL gain into ``R``, same layout
   * - 0x94
     - FLL_K1
     - RW
     - 0
     - FLL gain into ``F``, same layout
   * - 0x98
     - FLL_K2
     - RW
     - 0
     - FLL gain into ``R``, same layout
   * - 0x9c
     - DLL_K1
     - RW
     - 0
     - DLL proportional gain, same layout
   * - 0xa0
     - DLL_K2
     - RW
     - 0
     - DLL gain into ``C``, same layout
   * - 0xa4
     - AID
     - RW
     - 0x00080000
     - Carrier aiding: bits 15:0 ratio A, bits 20:16 shift (8 to 31, lower
       values answer PSLVERR)
   * - 0xa8
     - LOCK_CFG
     - RW
     - 3
     - Bits 2:0 smoothing shift of the phase-lock indicator
   * - 0xac
     - LOCK_THR
     - RW
     - 0x10000800
     - Bits 15:0 lock-on level, bits 31:16 lock-off level (must not be below
       the lock-on level)
   * - 0xb0
     - CN0_CFG
     - RW
     - 0x40
     - Bits 3:0 prompt shift, bits 6:4 window w (1 to 7, the window is 2^w
       integrations; 0 answers PSLVERR)
   * - 0xb4
     - CN0_OFFSET
     - RW
     - 0x1e00
     - Bits 15:0 signed offset in dB times 256, normally -10 log10(T)
   * - 0xb8
     - CN0_THR
     - RW
     - 0x20002300
     - Bits 15:0 signal-present on level, bits 31:16 off level (must not be
       above the on level), dB-Hz times 256
   * - 0xbc
     - BS_THR
     - RW
     - 16
     - Bits 7:0 bit-sync count threshold, 1 to 255

Coherent summing
~~~~~~~~~~~~~~~~

Integrations are whole code periods and start where the period number,
counted from the bit start, is a multiple of the integration length. For a
dump of period p (the period that ended) with sums ``x[k]``, bank and partial
flag, the processor uses the bit start S and the length N:

* software source: S = BIT_START and N from the integration length code;
* secondary code source: S = 0 (software numbers periods so that period 0
  starts the secondary code) and N as above;
* bit sync source: S = ``bs_phase`` and N as above once ``bs_found`` is set,
  and S = 0, N = 1 before.

The dump then computes:

.. code-block:: text

   boundary = ((p + 1 - S) mod 2^32) mod N == 0
   acc'     = partial ? 0 : acc + x            (32-bit, per k)
   cnt'     = min(cnt + 1, 31)
   complete = boundary and acc_ok and not partial and cnt' == N
   if boundary:  acc, cnt, acc_ok = 0, 0, 1
   else:         acc, cnt, acc_ok = acc', cnt', acc_ok and not partial

The engine saturates every dump sum to 24 bits in either sample width, so
with at most 20 dumps in an integration ``acc`` stays within 20 x 2^23 =
167,772,160 in magnitude, below 2^28, and the 32-bit sums never wrap. The
same holds for the coherent prompt and the inputs of the discriminators
below, so no width of the loop processor depends on the sample width.

A complete dump runs the discriminators on ``acc'``. Every other dump only
updates the sums and the bit-sync histogram, so a partial dump and the rest
of its integration never reach the loops. On the data component N divides
the bit length, so an integration never spans a bit edge. S, N and the bank
come from the configuration bank in the dump event, and the bank changes
only at a boundary of both lengths. The first dump that carries a different
bank from ``last_bank`` clears ``prev_ok`` before anything else, and every
dump sets ``last_bank``. The first complete integration under the new bank
therefore runs with ``e_f = 0``, whether it ends on that dump or later. For
example, with 4-period integrations and the flip at period 60, the dump of
period 60 clears the history and the complete dump of period 63 has no FLL
term.

Bit sync
~~~~~~~~

Let B be the bit length in periods and P_I the prompt I value of the dump.
For every dump that is not partial, with the bit sync source and
``bs_found`` clear, the bin b = p mod B counts one when the channel was in
phase lock before the dump, ``sign_ok`` is set and the sign of P_I differs
from ``sign``. The bin saturates at 255. When the count reaches BS_THR,
``bs_found`` is set and ``bs_phase`` = b, and the histogram stops. Every
non-partial dump sets ``sign`` to the sign of P_I and ``sign_ok``, and a
partial dump clears ``sign_ok``. With a 20-period bit only bins 0 to 19 are
used.

Normalization and powers
~~~~~~~~~~~~~~~~~~~~~~~~

A complete dump scales its ten coherent sums with one shift. Let m be the OR
over k of ``acc'[k] ^ (acc'[k] >>> 31)`` and len(m) the position of its top
set bit plus one (0 for m = 0). The shift is e = max(0, len(m) - 14) and
``v[k] = acc'[k] >>> e``, so every v lies in -2^14 to 2^14 - 1. The tap
powers are ``W_t = v[2t]^2 + v[2t+1]^2`` for taps t = VE, E, P, L, VL.

Discriminators
~~~~~~~~~~~~~~

**CORDIC.** ``atan(x, y)`` runs on 32-bit signed values of magnitude at most
2^29. If x < 0, the inputs are negated and z starts at 2^31 in four-quadrant
mode or 0 in two-quadrant mode; otherwise z starts at 0. If x and y are then
both 0, the result is z. Otherwise both are shifted left by 28 - (len(m) - 1),
where m = x OR (y ^ (y >>> 31)). When len(m) is 30 that amount is -1, and
both are shifted right by one (``>>> 1``) instead. Then 16 iterations follow
for i = 0 to 15:

.. code-block:: text

   if y >= 0:  x, y, z = x + (y >>> i), y - (x >>> i), z + A[i]
   else:       x, y, z = x - (y >>> i), y + (x >>> i), z - A[i]
   A[i] = round(atan(2^-i) * 2^32 / (2 * pi))

z is kept modulo 2^32 and read as a signed angle in cycles times 2^32. The
magnitude in x is not used, so the CORDIC gain needs no correction. The error
against the exact angle is below 2^15 (about 8 x 10^-6 cycle).

The PLL inputs are sums of at most 20 dumps of 24 bits, so they stay below
2^28. The FLL inputs are products of normalized values in -2^14 to 2^14 - 1,
and only one input reaches 2^29: all four prompts at -2^14 give
``dot = 2^29`` with ``cross = 0``, which takes the right shift.

**PLL.** ``theta_p = atan(acc'[P_I], acc'[P_Q])``, two-quadrant (Costas) on the
data component and four-quadrant on the pilot. The phase error is
``e_p = theta_p >>> 16``, in 2^-16 cycle.

**FLL.** With ``(a, b)`` the previous normalized prompt (``prev_i``,
``prev_q``) and ``(c, d) = (v[P_I], v[P_Q])``, ``cross = a*d - b*c`` and
``dot = a*c + b*d``. If the FLL history is valid,
``e_f = atan(dot, cross) >>> 16`` in the same quadrant mode as the PLL, else
``e_f = 0``. After the dump ``prev_i, prev_q = c, d`` and ``prev_ok = 1``. A
boundary dump that is not complete clears ``prev_ok``.

**DLL.** The normalized early-minus-late power ``D = (W_E - W_L) / (W_E + W_L)``
is formed with a reciprocal:

.. code-block:: text

   den = W_E + W_L;  num = W_E - W_L;  if den == 0: e_c = 0
   k   = len(den) - 1
   dn  = den shifted to [2^14, 2^15): den << (14 - k) or den >> (k - 14)
   nn  = num shifted by the same amount (>>> when shifting right)
   r0  = RECIP[dn[13:8]],  RECIP[i] = round(2^23 / (129 + 2 i)), i = 0..63
   t   = (2^31 - dn * r0) >> 15
   r1  = min((r0 * t) >> 15, 65535)
   e_c = clamp((nn * r1) >>> 15, -32767, 32767)

``e_c`` is D in units of 2^-15. On BPSK with early-late spacing 2d the code
error is about ``e_c * (1 - d) / 2^16`` chips.

**Side peak.** With side-peak detection set, a complete dump counts ``sp_cnt``
up (to 15) when ``W_VE > W_P`` or ``W_VL > W_P`` and down (to 0) otherwise.
The side-peak flag sets when ``sp_cnt`` reaches 15 and clears when it reaches
0. With detection off, both are 0.

Loop filters
~~~~~~~~~~~~

A coefficient register holds K (unsigned) and s, and its term for an error e
is ``(e * K) >>> s``, a 32-bit value. Write t1, t2, t3 for the PLL_K1, K2 and
K3 terms of ``e_p``, g1 and g2 for the FLL terms of ``e_f``, and c1, c2 for
the DLL terms of ``e_c``. A complete dump updates, with ``sat40`` on each
integrator:

.. code-block:: text

   order 3:  R = sat40(R + t3 + g2)
             F = sat40(F + (R >>> 16) + t2 + g1)      (R already updated)
   order 2:  F = sat40(F + t2 + g1)
   order 1:  F = sat40(F + g1)
   car_fw  = sat40(F + t1) >>> 8
   C       = sat40(C + c2)
   aid     = ((car_fw - base) * A) >>> shift       (car_fw - base modulo 2^32, signed)
   code_fw = clamp((C + aid + c1) >>> 8, 0, 0x44000000)

The new words go to the scheduler and apply from the block after the one
that held the dump. In order 1 and 2, R keeps its value.

Software derives the registers from the loop noise bandwidth B_n (Hz), the
integration time T (s) and the sample rate f_s = 40.92 MHz, with
u = 2^24 / f_s. Every value ``G`` below is realized as ``K / 2^s`` with K
below 2^16 and s as small as that allows.

.. list-table::
   :header-rows: 1

   * - Register
     - Order 1
     - Order 2
     - Order 3
   * - PLL_K1
     - w u, w = 4 B_n
     - 1.414 w u, w = B_n / 0.53
     - 2.4 w u, w = B_n / 0.7845
   * - PLL_K2
     - unused
     - w^2 T u
     - 1.1 w^2 T u
   * - PLL_K3
     - unused
     - unused
     - w^3 T^2 u 2^16
   * - FLL_K1
     - v u, v = 4 B_f
     - v u, v = 4 B_f
     - 1.414 v u, v = B_f / 0.53
   * - FLL_K2
     - unused
     - unused
     - v^2 T u 2^16

For the DLL with bandwidth B_c, gain q (chips of code error per unit of D,
(1 - d) / 2 on BPSK) and w = B_c / 0.53, DLL_K1 is 1.414 w q u 2 and DLL_K2
is w^2 T q u 2. AID is 2^8 times the ratio of chip rate to carrier
frequency (for L1 C/A, 1 / 1540 gives A = 43577 with shift 18).

As an example, a third-order 10 Hz PLL at 1 ms has w = 12.75, so PLL_K1 =
30.6 u = 12.54 (K = 51376, s = 12), PLL_K2 = 0.0733 (K = 38420, s = 19) and
PLL_K3 = 55.65 (K = 56988, s = 10). A first-order FLL of 10 Hz at 1 ms has
FLL_K1 = 16.40 (K = 33587, s = 11); at 1 ms its Costas discriminator spans
plus or minus 250 Hz, which covers a 200 Hz pull-in.

Lock, slips and C/N0
~~~~~~~~~~~~~~~~~~~~

A complete dump updates the phase-lock indicator,
``pli = pli + ((|e_p| - pli) >>> LK)`` with LK from LOCK_CFG. Phase lock sets
when ``pli`` is at or below the lock-on level and clears when it is above the
lock-off level. Each clearing of phase lock adds one to ``slips`` and pulses
``lock_lost_valid`` with the channel in the retire cycle.

The reset levels of LOCK_THR (lock-on 1/32 cycle, lock-off 1/16 cycle) and
LOCK_CFG (LK = 3) hold lock on the weakest signal the block supports, given
in the tables below for each integration time on one-bit samples. It is the
weakest signal, in steps of 0.25 dB, at which the indicator is at or below
the lock-on level in at least 99% of integrations and the false-loss rate is
at most 1.4e-9 per integration. That rate is the worst the 1 to 5 ms rows
give at 45 dB-Hz less 10 log10(T), the coherent SNR of the accuracy target's
case, and it comes from the pilot at 5 ms and 38 dB-Hz. The loop bandwidth
must stay at or below B_n T = 0.05, so that the loop's own jitter adds
little to the discriminator noise.

.. list-table::
   :header-rows: 1

   * - Integration
     - Weakest signal, data / pilot
     - Widest PLL bandwidth
     - ``pli`` mean and deviation, data / pilot (cycle)
   * - 1 ms
     - 45.25 / 45.25 dB-Hz
     - 10 Hz
     - 0.0201 / 0.0201, 0.0039 / 0.0040
   * - 2 ms
     - 42.25 / 42.25 dB-Hz
     - 10 Hz
     - 0.0204 / 0.0203, 0.0040 / 0.0041
   * - 4 ms
     - 39.75 / 39.75 dB-Hz
     - 10 Hz
     - 0.0200 / 0.0201, 0.0041 / 0.0040
   * - 5 ms
     - 39 / 39 dB-Hz
     - 10 Hz
     - 0.0200 / 0.0200, 0.0039 / 0.0040
   * - 10 ms
     - 36.5 / 36.5 dB-Hz
     - 5 Hz
     - 0.0199 / 0.0200, 0.0040 / 0.0041
   * - 20 ms
     - 34.5 / 34.75 dB-Hz
     - 2.5 Hz
     - 0.0198 / 0.0191, 0.0041 / 0.0043

At those signals the reset levels give:

.. list-table::
   :header-rows: 1

   * - Integration
     - At or below lock-on, chain, data / pilot
     - Same, float model
     - False-loss rate per integration, data / pilot
     - Mean time between false losses, data / pilot
   * - 1 ms
     - 99.3 / 99.3%
     - 99.5 / 99.5%
     - 5.9e-14 / 1.5e-11
     - 530 / 2.0 years
   * - 2 ms
     - 99.1 / 99.1%
     - 99.5 / 99.3%
     - 1.7e-13 / 2.5e-11
     - 380 / 2.5 years
   * - 4 ms
     - 99.3 / 99.3%
     - 99.3 / 99.3%
     - 5.0e-14 / 1.3e-11
     - 2,500 / 9.6 years
   * - 5 ms
     - 99.4 / 99.4%
     - 99.3 / 99.4%
     - 4.4e-14 / 1.2e-11
     - 3,600 / 13 years
   * - 10 ms
     - 99.4 / 99.3%
     - 99.3 / 99.3%
     - 3.0e-14 / 1.3e-11
     - 11,000 / 25 years
   * - 20 ms
     - 99.5 / 99.7%
     - 99.3 / 99.2%
     - 2.0e-14 / 1.5e-12
     - 32,000 / 410 years

The float model closes a third-order PLL with a 10 Hz FLL and a 1 Hz DLL
around this loop processor, seeds 1 and 2, each over 3,800 integrations
after a pull-in of 200 (``python3 dv/model/lock_levels.py``). It gives the
``pli`` figures and its own count of integrations at or below lock-on. On
seed 1 alone seven of the twelve signals came out 0.25 dB weaker, so the
figures are good to about one step. The
other figures come from the chain described below, taken at the coherent
SNR whose indicator has the float model's mean, and we require 99% in both
counts. The lock-on share decides every row, and the false-loss rate stays
far below its limit, so the mean of ``pli`` comes out near 0.020 cycle
everywhere. Against 45 dB-Hz less 10 log10(T) the rows need 0.25 dB more
at 1 and 2 ms, 0.75 and 1 dB at 4 and 5 ms, 1.5 dB at 10 ms and 2.5 to
2.75 dB at 20 ms, because the loop's jitter, the 10 Hz FLL and the code
error raise the float model's mean. At 20 ms the float model's count falls
below the chain's, and on the pilot it decides the row (98.7% at
34.5 dB-Hz, where the chain gives 99.5%). There the deviation of ``pli`` is
also 5% (data) and 13% (pilot) above the chain's, because the loop's error
changes slowly against the indicator's memory and the chain takes the
integrations as independent. The false-loss rates of the 20 ms row are
probably optimistic for the same reason.

We derive the levels from the 1 ms case at 45 dB-Hz, the case of the
carrier-phase accuracy target. After the one-bit loss of 2/pi, C/N0 T is
20.1, the phase noise of the discriminator is 1/sqrt(2 x 20.1) = 0.158 rad
or 0.0251 cycle, and ``|e_p|`` has a mean of 0.0200 cycle and a deviation of
0.0151 cycle. With LK = 3 the indicator is a mean over about 15
integrations, so it settles at 0.0204 cycle with a deviation of 0.0040
cycle, and at 0.0207 cycle in the float model, where the loop's jitter
adds to the noise. The release 1.1 levels (0.020 and 0.040 cycle) put the
lock-on level at that mean and the lock-off level five deviations above it,
and the indicator rose above 0.040 cycle in about one integration in
60,000, once a minute at 1 ms.

The lock-on level of 1/32 cycle lies 2.7 deviations above the mean, so
without the loop's jitter the indicator is at or below it in 99.2% of
integrations. In closed loop at 45 dB-Hz the chain gives 98.9% on data and
98.8% on the pilot, just short of 99%, so the 1 ms row starts at
45.25 dB-Hz. At 45 dB-Hz the flag still
sets after the pull-in and holds, with false-loss rates of 4.3e-13 (data)
and 5.5e-11 (pilot) per integration. After a loop init (``pli`` = 1/4
cycle) the pull-in takes about 25 integrations at LK = 3. The lock-off level
of 1/16 cycle is what a channel that has lost lock passes on its way to 1/8
cycle (Costas) or 1/4 cycle (pilot), in about four integrations on the data
component and two on the pilot. A guard window should therefore be at least
a few integrations longer than that.

The false-loss rate is the probability per integration that a locked
indicator rises above the lock-off level on noise alone. We compute it from
the indicator's stationary distribution, a Markov chain over its value with
the exact phase distribution of a noisy prompt
(``dv/model/lfg_model/locklevels.py``, checked by ``make test``). The
pilot's rate is set by a single integration whose phase lands near half a
cycle, with a probability of the order of e^-20, which lifts the indicator
by 1/16 cycle alone. The Costas discriminator folds such a phase into a
quarter cycle, which is why the data component's rates are two to three
orders of magnitude lower. A smaller LK raises the rate at 45 dB-Hz and
1 ms to 1e-7 (LK = 2) and 2.4e-4 (LK = 1), so the shorter smoothing suits
only stronger signals or short runs.

A channel near the weakest 20 ms signal should be committed with its FLL
off. The first integration under a new bank has no FLL history, and a 10 Hz
FLL at 20 ms moves the rate integrator ``R`` by large steps that the next
FLL update would have taken back. In the float model a pilot at 34.75 dB-Hz
on the loop of the table, 100 integrations after a loop init, lost lock in
the guard window in two runs of eight, both when the commit narrowed the
PLL to 2 Hz and when it flipped to an unchanged bank. The same channels
without FLL held lock through the narrowing in all eight runs.

The C/N0 estimate uses the moments of the prompt power over 2^w complete
integrations. The shift is ``c_eff = c + two_bit``, with c from CN0_CFG and
``two_bit`` from the dump event, so a two-bit dump takes one more bit:

.. code-block:: text

   a   = sat16(acc'[P_I] >>> c_eff);  b = sat16(acc'[P_Q] >>> c_eff)
   pw  = min((a*a + b*b) >> 8, 65535)
   s2 += pw;  s4 += pw*pw;  n += 1
   when n >= 2^w:
     Q = s2*s2;  M = s4 << w;  X = 2*Q - M;  V = M - Q
     if X <= 0:       cn0 = 0
     elif V <= 0:     cn0 = 65535
     else:
       Pd = SQRT16(X);  S = 16*s2 + Pd
       L  = LOG2(Pd) + LOG2(S) - LOG2(V) - 2^19
       cn0 = clamp(((L >>> 8) * 12330 >>> 12) + CN0_OFFSET, 0, 65535)
     s2, s4, n = 0, 0, 0

With the means m2 = s2 / 2^w and m4 = s4 / 2^w, X is 2^2w (2 m2^2 - m4),
the signal power squared, and V is 2^2w (m4 - m2^2), the variance of the
power. The noise power is ``16 m2 - 16 sqrt(2 m2^2 - m4)``, which equals
``256 V / (2^w S)``, so L is log2 of signal over noise times 2^16. We take
the noise from V because at 36 dB of signal-to-noise ratio per integration
the difference ``16 m2 - Pd`` is 1/4,000 of ``Pd`` and would need a square
root good to 10^-6. Taken from V, the noise inherits only half the relative
error of ``SQRT16``, and the estimate stays within 0.03 dB of the exact
moments formula on the same powers (``make test``).

Before any of this, every dump compares its ``two_bit`` with ``wid``. A
change empties the window and sets ``cn0_wait``, and while ``cn0_wait`` is
set a complete dump skips the steps above, so ``cn0`` and the signal-present
flag hold. A boundary dump clears ``cn0_wait`` after its own step, so the
new window starts with the next integration. `Loop processor with two-bit
samples`_ states the rule with an example.

A change of the integration length changes the scale of the moments as a
width switch does: the prompt power grows with the square of N. Every dump,
partial or not, therefore also runs

.. code-block:: text

   if ilen_code != ilen:  s2, s4, n = 0, 0, 0
   ilen = ilen_code

before the steps above, where ``ilen_code`` is the length code that gave N
for this dump. No wait is needed, because N changes only at a boundary of
both lengths (a bank flip, or bit sync found, after which the first complete
integration starts at a boundary of the new length). The first integration
that completes under the new length is the first of the new window, and
``cn0`` and the signal-present flag keep their last values until that window
closes. A bank flip that keeps N leaves the window running. For example, a
channel on 1 ms integrations with w = 4 that commits to 20 ms at period 400
empties its window at the dump of period 400, the dump of period 419 puts
the first 20 ms power in the window, and the dump of period 719 closes it
with a new estimate. Until then the records carry the last 1 ms estimate. A
plain loop init sets ``ilen`` to 0, and the first dump then empties a window
that is already empty. The window rule below and the width rule act on the
same dump in either order with the same result.

The window length w comes from the bank in the dump event. A flip can
shrink it while the old window is part full, and the next complete dump then
closes the window with all n powers, using the new w (from window 7 down to
1, n = 128). Every step above is exact for such a window, where s2 stays
below 2^23, Q and M below 2^46, and X and V lie between -2^46 and 2^47.

The power saturates once ``a*a + b*b`` reaches 2^24, so software chooses c
to keep the strongest expected prompt below 2^12. On a one-bit band a wiped
sample adds about 4.8 to the prompt of a 55 dB-Hz signal (the wipe's signal
gain of 48.07 times the signal's one-bit amplitude), so a 1 ms prompt
reaches about 2^17.6 and needs c = 6, and every doubling of the integration
time adds one. For an integration of T ms, c = 6 + ceil(log2 T), for
example 11 at 20 ms. `Prompt range`_ gives the rule for signals up to
60 dB-Hz. The extra bit of ``c_eff`` covers the larger prompt of
a two-bit band, so the same c serves both widths. The noise of a weak signal
then still spans about 150 steps of ``a`` at 1 ms and 21 at 20 ms, so the
truncation of ``pw`` costs nothing measurable. The testbenches of signals up
to 55 dB-Hz follow that rule.

``SQRT16(X)`` is 16 sqrt(X) from a table with linear interpolation. Let k =
len(X) - 1 and j = floor((k - 14) / 2); ``y = X >> 2j`` (or ``X << -2j``) lies in
2^14 to 2^16 - 1. With i = y[15:10] and f = y[9:0],
``q = Q[i] + (((Q[i+1] - Q[i]) * f) >> 10)``, and the result is
``q << (j - 4)`` or ``q >> (4 - j)``. The table is
``Q[i] = round(256 sqrt(1024 i))`` for i = 16 to 64.

``LOG2(Y)`` is log2(Y) times 2^16. Let k = len(Y) - 1 and y = Y shifted so
its top bit is bit 15 (``Y << (15 - k)`` or ``Y >> (k - 15)``); with i = y[14:9]
and f = y[8:0] it is ``k * 2^16 + G[i] + (((G[i+1] - G[i]) * f) >> 9)``, with
``G[i] = round(2^16 log2(1 + i / 64))`` for i = 0 to 64. The constant 12330 is
round(2^12 x 10 log10 2), so cn0 is dB-Hz times 256.

The signal-present flag sets when a new estimate is at or above the on level
and clears when one is below the off level. The lock flags in latch records
are:

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
   * - 0
     - Phase lock
   * - 1
     - Signal present
   * - 2
     - Bit phase known (bit sync found, or a software or secondary-code source)
   * - 3
     - Side peak suspected

Pull-in and narrowing
~~~~~~~~~~~~~~~~~~~~~

A bank flip carries ``F``, ``R`` and ``C`` over unchanged, so a narrow loop
starts from whatever the wide loop before it left there. A 10 Hz third-order
PLL without FLL keeps phase lock through the flip only if ``F`` is within a
few hertz of the carrier and ``R`` close to the true Doppler rate. The
phase-lock flag shows neither, and the block reports ``F`` and ``R`` only in
snapshot records. While an FLL assists, ``F`` wanders by several hertz. A
third-order loop, and FLL_K2 in particular, winds ``R`` up while it closes
the frequency error of a handover, and ``R`` then takes hundreds of
milliseconds to come back.

Software therefore pulls a channel in on one bank and narrows it by two
guarded commits, each made once phase lock has held for a run of
consecutive epochs at 1 ms. The lock levels are 22.5 and 33.75 degrees
(LOCK_THR 0x18001000) throughout, and every loop integrates over 1 ms until
the narrow one:

.. list-table::
   :header-rows: 1

   * - Step
     - Loop
     - Committed after
   * - Pull-in
     - Second-order PLL (50 Hz) with a first-order FLL (30 Hz, FLL_K1 only)
     - The start
   * - Settling
     - The same PLL without FLL
     - 3 epochs of phase lock
   * - Narrow
     - Third-order PLL (10 Hz) without FLL
     - 20 epochs of phase lock after the settling guard passed

The second order never writes ``R``, so it keeps the zero of the loop init
until the narrow loop builds it up from there. Note that ``R`` counts per
integration, so a later change of integration length scales the rate it
stands for by the ratio of the lengths. From a settled loop that error is
below the true rate itself, and on a data component software lengthens the
integration only once the bit phase is known (lock flag bit 2).

Latch records
~~~~~~~~~~~~~

A latch event produces one ``obs_t``: the channel and the latch event's
fields unchanged, ``prompt_i``, ``prompt_q`` and ``pscale`` of the last
complete integration, ``cn0``, the four lock flags and ``slips``, all as
left by the channel's earlier events.

The coherent prompt of an integration needs up to 29 bits, while a record
has 24 for each of prompt I and Q. A complete dump stores the prompt in a
block scale, so that records carry it unsaturated on every signal the block
tracks while a weak signal keeps every bit:

.. code-block:: text

   m      = (acc'[P_I] ^ (acc'[P_I] >>> 31)) | (acc'[P_Q] ^ (acc'[P_Q] >>> 31))
   pscale = min(3, max(0, len(m) - 23))
   prompt_i = sat_24(acc'[P_I] >>> pscale);  prompt_q = sat_24(acc'[P_Q] >>> pscale)

The prompt is therefore ``prompt * 2^pscale``, exact for ``pscale`` 0 and
within 2^pscale - 1 below it otherwise. The fields saturate only where
``|acc'| >= 2^26``, far above the strongest signal the block supports
(`Prompt range`_). We kept the 24-bit fields and
the record layout, and put the scale in record bits that were zero, so
software written for release 1.1 reads every record whose scale is 0 as
before. A fixed shift per integration length would have cost a weak 20 ms
signal two bits, and a smaller wipe table could not reach 60 dB-Hz at 20 ms
on a two-bit band without a loss of carrier-phase resolution. A dump and a
latch on the same sample are seen in that order, so the latch includes that
dump.

Prompt range
~~~~~~~~~~~~

The strongest signal the block supports is 60.6 dB-Hz, in either sample
width, with any code and integration time. Up to that level every dump sum,
coherent sum, record field and C/N0 power stays below its limit, provided
software chooses c as below. The bound is the 24-bit dump sum of a 10 ms code
period on a two-bit band, which the mean prompt reaches at 60.6 dB-Hz. At
60 dB-Hz that dump is about 7,820,000, nine noise deviations below the limit.

We compute every level from the mean prompt of a signal tracked in phase and
code. A wiped sample adds 48.07 times the quantizer's gain times the signal's
amplitude in noise, ``sqrt(2 C/N0 / 40.92 MHz)``. The gain is ``sqrt(2/pi)``
on a one-bit band and 1.80 on a two-bit band at the default magnitude target,
so a sample adds 8.48 (one-bit) or 19.10 (two-bit) at 60 dB-Hz, and the
prompt of a period is that times its number of samples. The chain is linear
in the signal's amplitude, which a quantizer is not for a strong signal, so
the tables give no level above 70 dB-Hz. ``make test`` checks every level
and bound below against the model.

The dump sums of a 1 ms code period never saturate, because they stay below
68 x 40,920 = 2,782,560 on one-bit samples and 204 x 40,920 = 8,347,680 on
two-bit samples. A 10 ms code period (409,200 samples) reaches 2^23 at
67.7 dB-Hz (one-bit) and 60.6 dB-Hz (two-bit). The table gives the level at
which the coherent prompt of a 1 ms code reaches the record's limit, 2^23
for a field without the scale (release 1.1) and 2^26 with it. "Never" means
that the engine's bound on the dump sums keeps the prompt below the limit.

.. list-table::
   :header-rows: 1

   * - Integration
     - One-bit, no scale
     - One-bit, with scale
     - Two-bit, no scale
     - Two-bit, with scale
   * - 1 ms
     - Never
     - Never
     - Never
     - Never
   * - 2 ms
     - Never
     - Never
     - Above 70 dB-Hz
     - Never
   * - 4 ms
     - Above 70 dB-Hz
     - Never
     - 68.6 dB-Hz
     - Never
   * - 5 ms
     - Above 70 dB-Hz
     - Never
     - 66.6 dB-Hz
     - Never
   * - 10 ms
     - 67.7 dB-Hz
     - Never
     - 60.6 dB-Hz
     - Above 70 dB-Hz
   * - 20 ms
     - 61.6 dB-Hz
     - Never
     - 54.6 dB-Hz
     - Above 70 dB-Hz

A 10 ms code gives the same levels without the scale. With the scale its
records never saturate, because the coherent sum of at most two dumps stays
below 2^24, so it meets the limit of its dump first. For example, a
60 dB-Hz signal on a two-bit band with 20 ms integrations gives a coherent
prompt of about 15,630,000 with either code, and the records carry it with
``pscale`` 1 where a field without the scale would saturate.

The C/N0 power ``pw`` saturates where the prompt reaches 2^(12 + c_eff).
The rule of `Lock, slips and C/N0`_, c = 6 + ceil(log2 T), was made for
55 dB-Hz and lets ``pw`` saturate above 57.6 dB-Hz (one-bit) and 56.5 dB-Hz
(two-bit) at 1, 2 and 4 ms. For signals up to 60 dB-Hz software uses
c = 7 + floor(log2 T), which takes one more bit at 1, 2 and 4 ms:

.. list-table::
   :header-rows: 1

   * - Integration T
     - c
     - ``pw`` saturates above, one-bit / two-bit
   * - 1 ms, 2 ms, 4 ms
     - 7, 8, 9
     - 63.6 / 62.6 dB-Hz
   * - 5 ms, 10 ms, 20 ms
     - 9, 10, 11
     - 61.6 / 60.6 dB-Hz

A weak signal at 1 ms then keeps about 75 steps of ``a`` for its noise, half
of what the 55 dB-Hz rule leaves and still more than the 21 steps at 20 ms.

Commits
~~~~~~~

Three ports serve the reconfiguration unit. Their timing is part of the
contract, and the Reconfiguration section states how they are used.

.. list-table::
   :header-rows: 1

   * - Port
     - Behaviour
   * - ``lfg_guard_if``
     - For every dump that completes an integration, ``valid`` pulses exactly
       two cycles before that dump's retire cycle, with the channel, the
       dump's bank and period, and ``locked``, the phase-lock flag (lock bit
       0) as that integration left it
   * - ``lfg_integ_if``
     - ``req`` is held until ``ack``, which pulses once, at most a few
       cycles later unless copy-forwards are waiting. ``bit_start`` and
       ``len_old`` are S and N that the next dump of the channel would use in
       the active bank (S = 0 and N = 1 before bit sync is found under the
       bit sync source). ``len_new`` is the shadow bank's length, and 1 when
       the shadow bank uses the bit sync source and bit sync is not found
   * - ``lfg_loop_image_if``
     - ``req`` is held until ``valid``, which pulses once, in the retire
       cycle of the read, with the image of the channel

A switch dump whose event carries ``sw`` and a rate of up or down is first
processed as any dump with the bank it carries. Then the code integrator is
converted and a loop update is issued whether or not the dump completed an
integration:

.. code-block:: text

   up:       C = sat40(10 * C)
   down:     C = (C * 0x1999_999A) >>> 32
   car_fw  = complete ? the new carrier word : last_car
   code_fw = conv(complete ? the new code word : last_code)
   conv(w) = min(10 * w, 0x4400_0000) going up, (w * 0x1999_999A) >> 32 going down

Every update sets ``last_car`` and ``last_code`` to the words it issued.
For example, a switch dump up on a channel whose last update gave a code
word of 0x0010_0000, and that completes no integration, issues its last
carrier word with code word 0x00A0_0000 and multiplies C by ten.

Loop init
~~~~~~~~~

A loop init for channel c with words (car_fw, code_fw) and ``full`` clear
sets ``F = car_fw * 2^8``, ``C = code_fw * 2^8``, ``base = car_fw``,
``pli = 16384``, ``last_car = car_fw`` and ``last_code = code_fw``, and
clears every other field. With ``full`` set the loop state comes from the
image instead, as the next subsection states. The first dump after a start
or restore is partial, so the loops restart on the first whole integration.

Loop state image
~~~~~~~~~~~~~~~~

The loop state image carries a channel's loop state through a snapshot and
back in through a restore or rollback. It holds every field of the state
table except the coherent sums (``acc``, ``cnt``, ``acc_ok``) and the last
words, which the carrier and code words of the state image already hold. In
the restore slot and in snapshot records the image takes words 12 to 31 of
the state image, and in ``loop_image_t`` word 12 + i occupies bits
32 i + 31 to 32 i. Signed fields keep their two's complement bits, and the
lock flags sit as in latch records. Bits not listed read as zero and are
ignored by a load.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 12
     - 31:0
     - ``F`` bits 31:0
   * - 13
     - 31:0
     - ``R`` bits 31:0
   * - 14
     - 31:0
     - ``C`` bits 31:0
   * - 15
     - 7:0, 15:8, 23:16, 31:24
     - ``F``, ``R`` and ``C`` bits 39:32, and ``n``
   * - 16
     - 31:0
     - ``base``
   * - 17
     - 15:0, 31:16
     - ``pli`` and ``cn0``
   * - 18
     - 15:0, 19:16, 24:20, 25
     - ``slips``, ``sp_cnt``, ``bs_phase`` and ``bs_found``
   * - 18
     - 26, 27, 28
     - Phase lock, signal present and side peak (``lock``)
   * - 18
     - 29, 30, 31
     - ``last_bank``, ``sign`` and ``sign_ok``
   * - 19
     - 15:0, 31:16
     - ``prev_i`` and ``prev_q``
   * - 20
     - 23:0, 24
     - ``prompt_i`` and ``prev_ok``
   * - 21
     - 23:0, 25:24
     - ``prompt_q`` and ``pscale``
   * - 22
     - 23:0, 31:24
     - ``s2`` and ``s4`` bits 39:32
   * - 23
     - 31:0
     - ``s4`` bits 31:0
   * - 24 to 28
     - 8 i + 7 to 8 i
     - ``hist[4 j + i]`` in word 24 + j, for i = 0 to 3
   * - 29
     - 0, 1, 4:2
     - ``wid``, ``cn0_wait`` and ``ilen``
   * - 30, 31
     -
     - Zero

An image read (``lfg_loop_image_if``) returns the fields as they stand after
the channel's last retired event. The sequencer asks only for a channel
with no event queued or in the pipeline, so the image is that of the start
of the snapshot's block. The read takes the init's path through the
pipeline and ``valid`` pulses in its retire cycle. A channel never
initialized since reset reads as all zeros.

A loop init with ``full`` set loads every image field except ``prev_ok`` and
``sign_ok``, which it clears together with ``acc``, ``cnt`` and ``acc_ok``.
``last_car`` and ``last_code`` come from the init words, as without
``full``. The history flags are cleared because the restored channel
resumes at another sample than the one the image was taken at, and the
first dump after it is partial: the first whole integration then runs with
``e_f = 0``, and bit sync compares no sign across the gap. The integrators,
the phase-lock indicator and lock flags, the side-peak counter, the slip
count, bit sync, the open C/N0 window and the last prompt carry on from the
image, so a restored channel reports phase lock at once and its slip count
continues. For example, a rollback loads the guard image, and its first
complete integration runs the old bank's loops from the integrators that
the snapshot held, with no FLL term.


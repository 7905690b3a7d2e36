Two-bit samples and gain control
--------------------------------

Everything in this section comes with release 1.1. The RTL of release 1.0
takes sign bits only and has none of the ports, registers or fields below.

Each band can take two-bit samples, a sign and a magnitude bit for I and for
Q, and the block closes a gain control loop through the front end. The loop
counts the magnitude bits that are set and moves an 8-bit gain word until
they are set on a programmed fraction of the samples, about a third, where
the threshold sits near one standard deviation of the noise and two-bit
quantization loses least (about 0.55 dB, against 1.96 dB for one bit). A
larger gain word asks the front end for more gain.

Two things keep the records a function of ticks and register writes, as in
the first release. A change of width is stamped with a block, like a commit.
Each gain word carries the tick from which it applies, and the sample domain
puts it on the port at exactly that tick, so the samples that the front end
returns do not depend on when the core got round to its work. The
transaction model therefore predicts every gain word, its tick and every
record.

Sample format
~~~~~~~~~~~~~

The packer always captures both bits of each component, in either width. A
word holds 64 samples in 256 bits: the low half is the one-bit word of the
first release, and the high half holds the magnitudes in the same order.

.. list-table::
   :header-rows: 1

   * - Bits of the word
     - Content of sample k (k = 0 to 63)
   * - 2k
     - Sign of I (0 means positive, 1 negative)
   * - 2k + 1
     - Sign of Q
   * - 128 + 2k
     - Magnitude of I (1 means the sample's value is 3, 0 means 1)
   * - 128 + 2k + 1
     - Magnitude of Q

A FIFO entry is 304 bits, the word in bits 255:0 and the tag (the tick of
sample 0) in bits 303:256. The FIFOs keep their eight entries. Each ring is
1,280 words of 256 bits. A front end with one-bit outputs ties the magnitude
inputs low.

Width mode
~~~~~~~~~~

Each band is in one-bit or two-bit mode (WIDTH bit 0). The ring writer
writes the magnitude half as zeros on a one-bit band, so every consumer reads
one format and the records of a one-bit band are exactly those of the first
release. The gain loop and the sign-balance monitor see the words before this
step.

A WIDTH write is stamped with its effective block, B_eff = the last
completed block plus 2, where a block that completes in the cycle the write
is taken does not count yet. That is the block after the one the ring writer
is filling, the same rule the scheduler uses for commits. The new width
applies from the first word of block B_eff, that is from the ring writer's
completion of block B_eff - 1 on, and WIDTH_STAMP reports B_eff. Writes taken
while the same block is filling share its B_eff, and the last value written
is the one that applies. A write that leaves the width as it is changes
nothing but the stamp.

A switch is a change of the width in force. Each ring slot keeps the width
of the block written in it, and each burst carries the width of its block
(``two_bit``), so an engine or loop processor sees the switch at the block
where it happened, however far behind the channel runs. A width generation
bit that toggled at every switch would always equal the width bit, since
both are 0 after a core reset, so the bursts carry the width bit itself.

A WIDTH write answers PSLVERR and has no effect when:

* no block has completed since the core reset or the last time lost, or
  time lost happens in the same cycle;
* fewer than 799 blocks have completed since the last switch took effect,
  counted as for the stamp, so a block that completes in the cycle the
  write is taken does not count yet. The next switch is then at least 800
  blocks (409,600 samples) after the last one, longer than the longest code
  period (409,200 samples), so every tracking channel dumps at least once in
  every width and sees every switch. Until the first switch after a core
  reset this rule does not apply.

A write still pending when time is lost takes effect at once, so the ring
restarts in the width last written.

Correlator arithmetic with two-bit samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine weights a sample by 3 when its magnitude bit is set and by 1
otherwise. Sample values i and q are therefore plus or minus 1 or 3, with the
sign from the sign bit, and the wipe is unchanged, ``wi = i * cos + q * sin``
and ``wq = q * cos - i * sin`` with the table of `Correlator arithmetic`_.
On a one-bit band the magnitudes are zero, and ``|wi|`` and ``|wq|`` take the
values ``|cos + sin|`` and ``|cos - sin|`` of the table's pairs, that is 6,
21, 32, 43, 53, 60, 65 or 68. On a two-bit band they are
``|a * cos + b * sin|`` with a and b plus or minus 1 or 3, 31 values from 4
to 204. A part reaches 204 when both magnitude bits are set at an index
whose cosine and sine are 37 and 31 in some order and the two terms have the
same sign, for example i = q = +3 at index 3 gives
``wi = 3 * 37 + 3 * 31 = 204``.

Each tap adds ``wi * r`` and ``wq * r``, and the accumulators saturate in
both widths. The engine takes the samples in groups of eight, group g
holding samples 8g to 8g + 7 of the block, and for each tap and part forms
the group sum s_g of the products before the dump sample and the group sum
s'_g of the products from the dump sample on (s'_g is zero in a group
without a dump):

.. code-block:: text

   acc = sat24(acc + s_g)         for every group
   at the dump:  the ten sums are acc;  then acc = s'_g

``sat24`` limits to -8,388,608 to 8,388,607. A group sum is at most 544 in
magnitude on a one-bit band (8 x 68) and 1,632 on a two-bit band (8 x 204).
A period lasts at most 409,200 samples (10,230 chips at 1.023 Mchip/s), so
its sum could reach 27,825,600 on one-bit and 83,476,800 on two-bit
samples, beyond the 24 bits the accumulators have. The sums of a period are
exact unless it lasts more than 123,361 samples on a one-bit band
(8,388,607 / 68, about 3.01 ms) or more than 41,120 samples on a two-bit
band (8,388,607 / 204). No code of 1 ms can saturate in either width,
even with code Doppler, while codes of 2 ms and more on a
two-bit band, and of 4 ms and 10 ms on a one-bit band, can saturate on a
noise-free test vector matched to the replica.

A real signal stays well below the limit. The float model gives the mean prompt of a
period as the number of samples times the wipe's signal gain (48.07, the
mean magnitude of the table's pairs times the loss of the dithered bins),
the quantizer's gain and the signal's amplitude in noise. At 55 dB-Hz a
wiped sample adds about 4.77 to the prompt on a one-bit band (gain
``sqrt(2 / pi)``) and 10.74 on a two-bit band at the default target (gain
1.80), so the prompt of a 10 ms period is about 1.95 million and 4.40
million, with a noise deviation of about 31,000 and 59,000, against
8,388,607. A 10 ms period on a two-bit band reaches the limit only above
about 60.6 dB-Hz.

The accumulate stage saturates after each group. The scheduler reads the
256-bit ring words into the burst and adds the block's ``two_bit`` to the
descriptor, and the engine copies it into the dump event. Acquisition keeps
using sign bits only: the ring writer's word tap carries the low half of
each word, so snapshots and searches are those of the first release (on a
two-bit band the snapshot loses about 1.4 dB against two-bit tracking). The
sign-balance monitor counts sign bits as before.

Loop processor with two-bit samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On a two-bit band at the default target the prompt of a weak signal is about
2.25 times its one-bit value and the noise power about 3.67 times. Every
value downstream of the accumulators can therefore be larger than on a
one-bit band. The table gives the bound of each against its width, at the
scale of the 32-phase wipe.

.. list-table::
   :header-rows: 1

   * - Value
     - One-bit bound
     - Two-bit bound
     - Width and result
   * - Product ``wi * r``, ``wq * r``
     - 68
     - 204
     - 9 bits signed
   * - Group sum of eight products
     - 544
     - 1,632
     - 12 bits signed
   * - Dump sum (one period, at most 409,200 samples)
     - 27,825,600 before saturation, 8,388,607 after
     - 83,476,800 before saturation, 8,388,607 after
     - 24 bits, saturating
   * - Coherent sum ``acc`` (at most 20 dumps)
     - 167,772,160 (20 x 2^23)
     - 167,772,160 (20 x 2^23)
     - 32 bits, below 2^28, so the CORDIC input bound of `Discriminators`_
       holds unchanged
   * - Coherent sum over 20 ms of 1 ms periods
     - 55,651,200
     - 166,953,600
     - 32 bits
   * - Normalized ``v[k]`` and powers ``W_t``
     - -2^14 to 2^14 - 1, below 2^29
     - Same (e takes the larger sums)
     - Unchanged
   * - ``prompt_i``, ``prompt_q`` (records)
     - About 3,900,000 for 20 ms at 55 dB-Hz, ``pscale`` 0
     - About 8,790,000 for 20 ms at 55 dB-Hz, recorded with ``pscale`` 1
     - 24 bits in the block scale of `Latch records`_
   * - C/N0 ``a``, ``b``, ``pw``, ``s2``, ``s4``, ``X``
     - ``sat16``, at most 65,535, below 2^23, 2^39, 2^45
     - Same, because of the shift rule below
     - Unchanged
   * - ``pli``, ``e_p``, ``e_f``, ``e_c``
     - Angles and a ratio
     - Same, they do not depend on scale
     - Unchanged

We rechecked every width of the loop processor for the 32-phase wipe, whose
dump sums are about 3.7 times those of the eight-phase table of release 1.1
(48.07 against 13). The saturation of the dump sums keeps the coherent sums
and the CORDIC, FLL and DLL inputs within their widths, and the
discriminators, the phase-lock indicator and the lock flags work on angles,
normalized values and ratios, so none of them depends on the scale. The
C/N0 moments stay within their widths once c follows the rule of `Lock,
slips and C/N0`_, which takes two more bits than in release 1.1. The
record's 24-bit prompt is the one width that the new scale outgrows. A
two-bit band at 55 dB-Hz with 20 ms integrations gives a prompt of about
8.79 million, beyond 8,388,607, so records carry the prompt in a block scale,
and `Prompt range`_ gives the level at which each width reaches its limit.
The loop itself works on the 32-bit coherent sums and is not affected.

The C/N0 prompt shift follows the width. A complete dump uses
``c_eff = c + two_bit`` in place of c, where c comes from CN0_CFG and
``two_bit`` from the dump event:

.. code-block:: text

   a = sat16(acc'[P_I] >>> c_eff);  b = sat16(acc'[P_Q] >>> c_eff)

The extra bit takes the prompt's growth of 2.25 (1.17 bits), so the rule of
`Lock, slips and C/N0`_ for choosing c holds in both widths (a 1 ms two-bit
prompt at 55 dB-Hz reaches about 2^18.7, and 2^11.7 after a shift of 7),
and the noise in ``pw`` is 3.67 / 4 = 0.92 times its one-bit value. On a
one-bit band ``c_eff`` is c and nothing changes.

A width switch changes the scale of the moments, so the C/N0 window is
restarted. Each channel's loop state gains two fields, ``wid`` (the width of
the channel's last dump) and ``cn0_wait``. Every dump, partial or not, first
runs

.. code-block:: text

   if two_bit != wid:  s2, s4, n = 0, 0, 0;  cn0_wait = 1
   wid = two_bit

and then the steps of the first release. A complete dump runs the C/N0 step
only while ``cn0_wait`` is clear, and a boundary dump clears ``cn0_wait``
after its own step. The new window therefore starts with the first
integration that begins at or after the channel's first dump in the new
width, and it never holds an integration with samples of both widths.
``cn0`` and the signal-present flag keep their last values until the new
window has its 2^w integrations. Phase lock and the slip count depend on
``pli`` alone, which does not depend on scale, so a switch neither sets nor
clears them. The transient of a gain step is not masked: a C/N0 window that
spans one reports what it measured.

For example, with 4-period integrations whose boundaries end periods 103,
107 and so on, the first two-bit dump is the one of period 101. It clears
the window. The dump of period 103 completes the integration of periods 100
to 103, whose C/N0 step is skipped, and clears ``cn0_wait``, and the
integration of periods 104 to 107 is the first of the new window.

A plain loop init sets ``wid`` and ``cn0_wait`` to 0, which on a two-bit band
costs nothing, because the first integration counted after a start begins at
a boundary after its partial dump in any case. The loop state image carries
``wid`` in bit 0 and ``cn0_wait`` in bit 1 of word 29, and a full init loads
them, so a restore across a switch restarts the window at its first dump. A
channel whose band has been one-bit since its loop init, and that was not
restored from an image taken in two-bit mode, keeps both at 0, so its word 29
stays zero as in the first release. After a switch back to one-bit,
``cn0_wait`` stays 1 until the channel's next boundary dump, and after a
restore ``wid`` holds the image's value until the first dump.

Gain loop
~~~~~~~~~

One loop runs per band in the core domain, on the words the ring writer
writes for that band, with their magnitude bits as captured (before a
one-bit band's magnitudes are cleared). It works in either width. Let m(w)
be the number of set magnitude bits of word w, I and Q together, 0 to 128.

**Windows.** Windows of 2^N words run back to back from a start word s.
Window j holds words s + j 2^N to s + (j + 1) 2^N - 1, and its count is
M, the sum of m(w) over them, 0 to 2^(N+7). The start word is the first word
written after a core reset or a time lost, or the first word of block B_eff
of a gain register write (8 B_eff). Every start word is the first word of a
block.

**Update.** At the end of each window, after its last word w_e, with the
configuration in force:

.. code-block:: text

   e = TARGET - (M << (9 - N))                       (17 bits signed)
   automatic:
     u = I + (e >>> S)                               (18 bits signed)
     I = min(max(u, MIN * 256), MAX * 256 + 255)
     at_min = u < MIN * 256;  at_max = u > MAX * 256 + 255
     word = I >> 8
   manual:  word = MANUAL,  I = MANUAL * 256 + 128
   frozen:  I and word hold

``>>>`` is an arithmetic shift that rounds toward minus infinity. I is the
16-bit gain integrator, TARGET the target fraction in units of 2^-16, S the
error shift, MIN and MAX the limits and MANUAL the manual word, all from
GAIN_CFG, GAIN_LIMIT and GAIN_MANUAL. ``M << (9 - N)`` is the measured
fraction in units of 2^-16, so e is the fraction error and the loop's gain
per window does not depend on N. Because I is clamped, the integrator never
winds up beyond a limit: at the minimum it holds at MIN * 256, and the first
window whose error has the other sign starts to raise it again. Every window end sets
GAIN_COUNT to M and advances its sequence, in every mode. An automatic
window end with ``at_min`` sets GAIN_STATUS bit 17, one with ``at_max`` bit
18, and either sets the band's bit of ERROR_STATUS (6 for band 0, 7 for band
1). In manual mode the limits are not applied; a change to automatic mode
starts from MANUAL * 256 + 128, and its first update applies the limits.

As an example, with N = 6, S = 5 and TARGET = 0x5555 (21,845), a window
whose 8,192 magnitude bits hold 3,100 set ones gives
e = 21,845 - 24,800 = -2,955 and ``e >>> 5`` = -93, so an integrator at
32,896 (word 128) goes to 32,803 (word 128); the next such window takes it
to 32,710, word 127.

**Configuration writes.** Writes of GAIN_CFG, GAIN_LIMIT and GAIN_MANUAL are
stamped with B_eff by the rule of `Width mode`_ and reported in GAIN_STAMP.
They take effect together at the ring writer's completion of block
B_eff - 1. At that point a window that ends with the block's last word is
first updated under the old configuration. Then the new values take force,
a window still open is dropped without an update or a count, and windows
start again from word 8 B_eff. The new mode acts as follows: manual sets
``I = MANUAL * 256 + 128`` and the word to MANUAL, automatic and frozen keep
I and the word. A manual word written in automatic or frozen mode is stored
and used when the mode next becomes manual. The registers read back the last
value written, pending or in force. A write still pending when time is lost
takes effect at once.

**Words and ticks.** The core sends a word to the sample domain at each of
these points, and the word's apply tick t_a is the first sample it governs:

.. list-table::
   :header-rows: 1

   * - Point
     - Word sent
     - t_a
   * - End of a window in automatic mode, last word w_e
     - The updated word
     - 64 (w_e + 2)
   * - A gain register write taking effect at block B_eff
     - The word after the change, even when it did not change
     - 512 B_eff + 64
   * - Ring writer restart after a core reset or a time lost, first word w0
     - The current word
     - 64 (w0 + 2)

When two points fall on one word (a window ending with the last word of the
block before B_eff, or a window of one word ending at w0), one word is sent,
the one after both. In manual and frozen modes only the last two rows send
words. GAIN_STATUS shows the current word from the point it is decided, and
GAIN_TICK the t_a it was sent with.

The lead, one word (64 ticks) after the end of the word at which a word is
decided, is there to cover the crossing. The window's last sample is
captured at tick 64 w_e + 63 and the port must take the word at tick
64 w_e + 127. In between, the FIFO push takes one sample cycle, the write
pointer's synchronizer, the ring writer, the count and the update take
under 20 core cycles (two ticks), and the handshake's request synchronizer
three sample cycles, so the word is in the sample domain within about 8
ticks and the lead leaves more than 50 ticks (about 600 core cycles) to
spare. Points are at least one word apart and a transfer takes about six
sample cycles, so in normal operation the handshake is free when a word is
decided. When the core has fallen behind the samples (after ``clk`` stopped
for a while, the ring writer writes the queued words a few cycles apart), a
word can be decided while the previous one is still crossing. It then waits
in one send register, and a later word replaces a waiting one, which is
never sent. Such words are late in any case.

**Output register.** The sample domain holds one received word with its
t_a. The band's port (``l1_gain`` or ``l5_gain``) takes the word on the
``smp_clk`` edge at which the tick counter becomes t_a - 1, so the port holds
it during the sample period in which the front end forms sample t_a. Let the
word enter the sample domain on the edge at which the counter becomes c. It
is on time when c is before t_a - 1 (by the order of `Time base`_). It is
late when c is t_a - 1 or later: the port then takes it on the next edge,
and the acknowledge carries the late report back, which sets GAIN_STATUS bit
16. A word can only be late when the core falls more than
50 ticks behind the samples, for example when ``clk`` stops for a while. As
the port takes words in order and t_a only grows, a word has always gone to
the port before the next one arrives.

Bench front end
~~~~~~~~~~~~~~~

The settling target of the gain loop is stated against a front end law that
the testbench and the model both apply:

* The gain in dB is 0.25 (G - 128) for port word G, so word 128 is the
  nominal 0 dB and the 256 words span -32 to +31.75 dB (64 dB).
* The quantizer takes the sign of the amplified sample and sets the
  magnitude bit when the amplified sample's absolute value is at or above a
  fixed threshold T.

The generator writes each band's components as signed 16-bit integers x,
signal plus noise at the 0 dB reference level, before gain and
quantization, in one file per band (``band<b>_levels.hex``, one 32-bit word
per sample with I in bits 31:16 and Q in bits 15:0). It rounds each value
towards minus infinity, so the sign of x is exactly the sign bit of the
one-bit file made from the same seed. We apply the gain as a change of the threshold, which is the
same law in integers: for port word G,

.. code-block:: text

   sign bit      = 1 when x < 0
   magnitude bit = 1 when |x| >= THR[G]
   THR[G]        = ceil(4096 * 10^((128 - G) / 80))

so T is 4,096 at the reference level, THR[128] = 4,096, THR[255] = 106 and
THR[0] = 163,065 (never reached). The generator computes the table once and
writes it beside the sample file (``gain_threshold.hex``, 256 entries), and the testbench and the model both read
it, so they cannot differ by rounding. Sample t is quantized with the word
that the port held in the sample period before the edge that captures it.
With every word on time, that is the word of the latest t_a at or before t. The generator sets
the noise to a standard deviation of 4,234 per component, which gives a
magnitude fraction of one third at word 128. A level step of +6 or -6 dB
multiplies every later x by 10^(6/20) or its inverse, rounded and limited to
the 16-bit range (a limit at +6 dB acts at 3.9 standard deviations and
changes no bit). Note that a larger downward step can round a small negative
value to 0 and so flip its sign bit against the one-bit file, which a step
of 6 dB never does.

Default window and shift
~~~~~~~~~~~~~~~~~~~~~~~~

For Gaussian noise of standard deviation sigma and threshold x sigma, the
magnitude fraction is p = erfc(x / sqrt(2)), and p = 1/3 at x = 0.967. A
gain change of g dB divides x by 10^(g/20), so near the target

.. code-block:: text

   dp/dg = 2 x phi(x) ln(10) / 20 = 0.0557 per dB     (phi the normal density)

which is 1.39 percentage points per word. An update changes I by e / 2^S,
that is the word by e 2^(8-S) / 2^16, and the gain by
0.25 x 2^(8-S) times the fraction error in dB. The loop gain per window is
therefore

.. code-block:: text

   a = 0.0557 x 0.25 x 2^(8-S) = 0.0139 x 2^(8-S)

We take N = 6 and S = 5. A window is 64 words, 4,096 samples or 100.1 us,
a is 0.111 and the time constant is 100.1 us / 0.111 = 0.90 ms. A +6 dB step
moves the fraction from 33.3% to 62.8% and a -6 dB step to 5.4%, errors of
29 and 28 points, and shrinking them to 2 points takes ln(29 / 2) = 2.7 time
constants, 2.4 ms. Iterating the update on the expected fraction of the law
above, window by window from the settled word and with the lead of one word,
gives 2.5 ms for both steps, a quarter of the 10 ms allowed. The words then
settle at 104 and 152, 24 words (6 dB) from 128. The count of a window has a
standard deviation of 0.52 points, which moves the gain by less than
0.03 dB. One word step moves the
fraction by 1.39 points, so the nearest word is within 0.7 points of the
target, and the low bits of I make the word alternate between the two
nearest words.
S of 1 or 0 gives a loop gain of 1.8 or more per window and rings or
diverges. The reset value of GAIN_CFG holds N = 6, S = 5 and TARGET = 0x5555
(one third); the reset mode is manual.

The settling target is measured on the samples that the front end
returns: the fraction of set magnitude bits over consecutive intervals of
512 words (0.80 ms) from the step on (the tests place the step on a block
boundary) must be within 2 points of
TARGET / 2^16 in every interval that starts 10 ms or more after the step,
and the settling time reported is the start of the first interval from
which every later one is within.

Registers
~~~~~~~~~

Each band has a page of width and gain registers in the sample input window,
band b at 0x240 + 0x40 b. The table gives band 0; band 1 is at the same
offsets plus 0x40 (0x280 to 0x2bf). Offsets 0x21c-0x23f, 0x274-0x27f,
0x2b4-0x2bf and 0x2c0-0x2ff answer PSLVERR. A write is stamped in the cycle in which the
unit takes it.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x240
     - WIDTH
     - RW
     - 0
     - Bit 0 two-bit mode. Stamped, see `Width mode`_ for the writes that
       answer PSLVERR. Reads the last value written.
   * - 0x244
     - WIDTH_STATUS
     - RO
     - 0
     - Bit 0 width in force, bit 1 a write is pending (stamped, not yet in
       force), bit 2 a WIDTH write would now answer PSLVERR because fewer
       than 799 blocks have completed since the last switch
   * - 0x248
     - WIDTH_STAMP_LO
     - RO
     - 0
     - B_eff of the last accepted WIDTH write, bits 31:0
   * - 0x24c
     - WIDTH_STAMP_HI
     - RO
     - 0
     - Bits 38:32 of that B_eff in 6:0
   * - 0x250
     - GAIN_CFG
     - RW
     - 0x55550560
     - Bits 1:0 mode (0 manual, 1 automatic, 2 frozen, 3 answers PSLVERR),
       bits 7:4 window N (0 to 9, the window is 2^N words; 10 to 15 answer
       PSLVERR), bits 11:8 error shift S, bits 31:16 TARGET, the target
       fraction in units of 2^-16. Stamped.
   * - 0x254
     - GAIN_LIMIT
     - RW
     - 0x0000ff00
     - Bits 7:0 MIN, bits 15:8 MAX. A write that leaves MIN above MAX
       answers PSLVERR. Stamped.
   * - 0x258
     - GAIN_MANUAL
     - RW
     - 0x80
     - Bits 7:0 MANUAL, the word in manual mode. Stamped.
   * - 0x25c
     - GAIN_STATUS
     - RO, W1C
     - 0x80
     - Bits 7:0 current word, bits 9:8 mode in force, bit 10 a gain write is
       pending; sticky (W1C): bit 16 late word, bit 17 window ended at the
       minimum, bit 18 window ended at the maximum. A write clears the
       sticky bits written as one and ignores the rest.
   * - 0x260
     - GAIN_COUNT
     - RO
     - 0
     - Bits 16:0 M of the last complete window, bits 31:24 windows completed
       modulo 256, both changing together
   * - 0x264
     - GAIN_STAMP_LO
     - RO
     - 0
     - B_eff of the last accepted GAIN_CFG, GAIN_LIMIT or GAIN_MANUAL
       write, bits 31:0
   * - 0x268
     - GAIN_STAMP_HI
     - RO
     - 0
     - Bits 38:32 of that B_eff in 6:0
   * - 0x26c
     - GAIN_TICK_LO
     - RO
     - 0
     - t_a of the current word, bits 31:0. Reading it captures bits 47:32
       for GAIN_TICK_HI.
   * - 0x270
     - GAIN_TICK_HI
     - RO
     - 0
     - Bits 47:32 of t_a in 15:0, as captured by the last GAIN_TICK_LO read

Unlisted bits read as zero and ignore writes. The checks of a stamped write
use its value merged under the byte strobes. The stamped writes answer
PSLVERR and change nothing while no block has completed since the core
reset or the last time lost, and in the cycle of a time lost. In the
interrupt block, ERROR_STATUS and ERROR_ENABLE gain bit 6 (band 0 gain at a
limit) and bit 7 (band 1 gain at a limit), set with GAIN_STATUS bit 17 or 18
of the band. The ID
register of release 1.1 reads 0x4c464711.

Resets
~~~~~~

The gain word goes to the sample domain through the handshake wrapper with
its reset exchange, as on the PPS path. Neither side completes a transfer
while the other is in reset, and both sides come back idle together, so an
acknowledge left over from before a reset can never complete a new transfer.
A word that the core could not hand over because the sample domain was in
reset is dropped, and the resend below replaces it.

A reset of the core alone returns every register of this section to its
reset value: one-bit mode, manual mode with MANUAL = 128 and I = 32,896. The
sample domain sees the core go down within three sample cycles and then
drops a word still waiting for its tick. A word whose tick comes first goes
to the port as usual. The port keeps its word through the reset. When the
ring writer restarts on its first word w0 after the reset, the core sends
word 128 with t_a = 64 (w0 + 2). The port therefore shows:

.. list-table::
   :header-rows: 1

   * - From
     - ``l1_gain``, ``l5_gain``
   * - Before the reset
     - The band's word as the loop set it
   * - The reset, until the edge at which the tick counter becomes
       64 (w0 + 2) - 1
     - The word on the port when the reset came, or a word that was waiting
       and whose tick came before the sample domain saw the reset
   * - That edge on
     - 128, until software sets the loop up again

A reset of the sample domain alone sets every gain port to 128 when it takes
effect, drops a word waiting for its tick and restarts the tick counter from
0. The core keeps its loop state, mode, configuration and integrator, and
counts no word until the ring writer restarts. The core sees time lost on
the first word of the new time base, the open windows are dropped and the
ring writer restarts on w0 (normally word 0, the first word after the
reset). The core then sends its current word with t_a = 64 (w0 + 2), that is
tick 128 for w0 = 0, and windows restart at w0. The port therefore shows 128
from the reset until the edge at which the tick counter becomes
64 (w0 + 2) - 1, and the core's word from there. A time lost for any other
reason (a word lost on any band) restarts the windows and resends the
current word in the same way, while the port keeps its word.

Every register of this section answers the first access after either reset
normally.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - WIDTH write taken in the cycle that completes block k
     - B_eff is k + 1. The new width applies from the next word the ring
       writer writes, word 8 (k + 1).
   * - WIDTH write and a commit, snapshot, restore or start stamp of a
       channel on that band in the same cycle
     - Both get the same B_eff, and each acts as it would alone. A snapshot
       reads the state at the start of B_eff, before any sample of the new
       width. A restore or start runs its first burst, at B_eff, in the new
       width, and the C/N0 rule restarts the window at its first dump if the
       image's ``wid`` differs. A commit lands on its target period, at or
       after tick 512 B_eff. When the flip and the width change meet at one
       dump, the width check runs first and the flip's window rule then
       finds the window empty. The order inside the cycle is not visible.
   * - WIDTH write while another WIDTH write of the band is pending
     - Both are stamped with the same block, because the first takes effect
       only when the block before it completes, and the last value written
       applies
   * - Gain register write taken while the ring writer writes the last word
       of a window
     - The window ends and updates under the old configuration. The write
       applies at B_eff, the block after the one being filled. When the
       window ended with the last word of block B_eff - 1, one word is sent,
       with t_a = 512 B_eff + 64.
   * - Writes of two or three gain registers while one block is filling
     - They share B_eff, take effect together and send one word
   * - GAIN_MANUAL written in frozen mode
     - Stamped and stored. The word holds, and at B_eff the held word is sent
       again with t_a = 512 B_eff + 64. MANUAL is used when the mode next
       becomes manual.
   * - GAIN_CFG write that changes only TARGET, N or S in automatic mode
     - The open window is dropped at B_eff, windows restart at word 8 B_eff
       and I carries on. The unchanged word is sent with t_a =
       512 B_eff + 64.
   * - WIDTH or gain register write in the cycle of a time lost
     - PSLVERR, no effect
   * - Write still pending at a time lost
     - Takes effect at once, and the restart runs under it
   * - Clearing write of GAIN_STATUS in the cycle a sticky bit sets
     - The bit stays set
   * - A word reaching the sample domain when its tick has passed
     - Late: the port takes it on the next edge and GAIN_STATUS bit 16 sets
   * - Core reset while a word waits for its tick in the sample domain
     - The word is dropped unless its tick comes within the three sample
       cycles before the sample domain sees the reset

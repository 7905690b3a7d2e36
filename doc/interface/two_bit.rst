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
where it happened, however far behind the channel runs. A switch is what the
plan calls a new width generation: the generation bit toggles at every
switch and starts at 0 with the one-bit reset value, so it always equals the
width bit, and the design carries the width bit.

A WIDTH write answers PSLVERR and has no effect when:

* no block has completed since the core reset or the last time lost, or
  time lost happens in the same cycle;
* fewer than 799 blocks have completed since the last switch took effect.
  The next switch is then at least 800 blocks (409,600 samples) after the
  last one, longer than the longest code period (409,200 samples), so every
  tracking channel dumps at least once in every width and sees every switch.

A write still pending when time is lost takes effect at once, so the ring
restarts in the width last written.

Correlator arithmetic with two-bit samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine weights a sample by 3 when its magnitude bit is set and by 1
otherwise. Sample values i and q are therefore plus or minus 1 or 3, with the
sign from the sign bit, and the wipe is unchanged, ``wi = i * cos + q * sin``
and ``wq = q * cos - i * sin`` with the table of `Correlator arithmetic`_.
The magnitudes of ``wi`` and ``wq`` are 3, 7, 17, 21, 27, 31, 41 or 51. A
product reaches its largest value, 51, when both magnitude bits are set at a
wipe index whose cosine and sine are 12 and 5 in some order and the two
terms have the same sign, for example i = q = +3 at index 0 gives
``wi = 3 * 12 + 3 * 5 = 51``. On a one-bit band the magnitudes are zero and
every product is 7 or 17 in magnitude, as before.

Each tap adds ``wi * r`` and ``wq * r`` as before, but the accumulators now
saturate. The engine takes the samples in groups of eight, group g holding
samples 8g to 8g + 7 of the block, and for each tap and part forms the group
sum s_g of the products before the dump sample and the group sum s'_g of the
products from the dump sample on (s'_g is zero in a group without a dump):

.. code-block:: text

   acc = sat24(acc + s_g)         for every group
   at the dump:  the ten sums are acc;  then acc = s'_g

``sat24`` limits to -8,388,608 to 8,388,607. A group sum is at most 408 in
magnitude (8 x 51). A period lasts at most 409,200 samples, so on a two-bit
band its sum could reach 409,200 x 51 = 20,869,200, beyond the 24 bits the
accumulators have. Any period of 164,482 samples or fewer (8,388,607 / 51)
never saturates, which covers every code of 1 ms and 4 ms, such as 1,023 and
4,092 chips at 1.023 Mchip/s and 10,230 chips at 10.23 Mchip/s. Only codes of
more than 4,112 chips at 1.023 Mchip/s can reach it, and then only when the
mean product over the period is above 20.5, about eight times what the
prompt of a 55 dB-Hz signal adds (about 2.7 per sample on a two-bit band at
the default target). On a one-bit band a period sums at most 409,200 x 17 =
6,956,400, so saturation never acts and the sums are exactly those of the
first release.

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
winds up beyond a limit: at the minimum it holds at MIN * 256, and a window
with positive error raises the word again at once. Every window end sets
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
sample cycles, so the handshake is always free when a word is decided.

**Output register.** The sample domain holds one received word with its
t_a. ``lN_gain`` takes the word on the ``smp_clk`` edge at which the tick
counter becomes t_a - 1, so the port holds it during the sample period in
which the front end forms sample t_a. A word is late when the tick counter
already reads t_a - 1 or later (by the order of `Time base`_) at the edge
that takes the word into the sample domain. The port then takes it on the
next edge, and the acknowledge carries the late report back, which sets
GAIN_STATUS bit 16. A word can only be late when the core falls more than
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
quantization. We apply the gain as a change of the threshold, which is the
same law in integers: for port word G,

.. code-block:: text

   sign bit      = 1 when x < 0
   magnitude bit = 1 when |x| >= THR[G]
   THR[G]        = ceil(4096 * 10^((128 - G) / 80))

so T is 4,096 at the reference level, THR[128] = 4,096, THR[255] = 106 and
THR[0] = 163,065 (never reached). The generator computes the table once and
writes it beside the sample file, and the testbench and the model both read
it, so they cannot differ by rounding. Sample t is quantized with the word
that the port held in the sample period before the edge that captures it,
that is with the word of the latest t_a at or before t. The generator sets
the noise to a standard deviation of 4,234 per component, which gives a
magnitude fraction of one third at word 128. A level step of +6 or -6 dB
multiplies every later x by 10^(6/20) or its inverse, rounded and limited to
the 16-bit range (a limit at +6 dB acts at 3.9 standard deviations and
changes no bit).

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
about 29 points, and shrinking them to 2 points takes ln(29 / 2) = 2.7 time
constants, 2.4 ms. Stepping the law above window by window from the settled
word gives 2.5 ms for both steps (final words 104 and 151), a quarter of
the 10 ms allowed. The count of a window has a standard deviation of 0.52
points, which moves the word by less than 0.03 dB, and the word steps of
1.39 points leave the fraction within 0.7 points of the target on average.
S of 1 or 0 gives a loop gain of 1.8 or more per window and rings or
diverges. The reset value of GAIN_CFG holds N = 6, S = 5 and TARGET = 0x5555
(one third); the reset mode is manual.

The settling target is measured on the samples that the front end
returns: the fraction of set magnitude bits over consecutive intervals of
512 words (0.80 ms) from the word of the step on must be within 2 points of
TARGET / 2^16 in every interval that starts 10 ms or more after the step,
and the settling time reported is the start of the first interval from
which every later one is within.

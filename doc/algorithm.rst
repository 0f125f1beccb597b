Pecos-TIADC calibration algorithm
=================================

In TRACK mode Pecos-TIADC learns the offset, gain and skew of its sixteen
lanes from the signal itself. It watches the corrected output through the
statistics tap, gathers lane sums, lane powers and neighbour products over a
block of short capture windows, and then runs three projected LMS loops that
move every lane towards the lane mean. The new coefficients go through the
shadow bank and a commit, like a host write in FOREGROUND. No lane is a
reference. The loops hold the lane mean of every coefficient at zero, so a
common offset, gain or delay is left to the system.

This document specifies the algorithm bit-exactly, as the RTL and the C++
reference model implement it. Ports, formats, the register map and the
coefficient bank are specified in the *Pecos-TIADC interface specification*,
whose conventions (cycle numbering, ``>>>``, ``sat``) we use here. We write
``lead(x)`` for the position of the leading one of a positive integer x, so
``2^lead(x) <= x < 2^(lead(x)+1)``, and ``bits(x) = lead(x) + 1``. A shift by a
negative amount is a shift the other way. All arithmetic below is on exact
integers, and every width given is large enough that nothing wraps.

Operation
---------

One calibration cycle is called an update. It has two parts:

1. The accumulation. The capture logic picks candidate words on a
   pseudo-random schedule and keeps those that qualify. Each kept window
   adds 32 products to the lane statistics. At the same time sixteen
   full-rate accumulators sum every qualified output word per lane. The
   accumulation ends with the N-th window, N = 2^W, where W is
   ``UPDATE_CFG.LOG_WINDOWS``.
2. The loop update. The loop engine reads the statistics, decides for each
   loop whether it may learn, computes the new coefficients, writes all 48
   shadow values and requests a commit. Capture restarts two words after the
   commit.

At the default W = 12 one update takes about 195,000 cycles (0.54 ms), so 40
updates take about 22 ms.

Capture
-------

Qualified words
~~~~~~~~~~~~~~~

Word numbers below are input word numbers. Input word c is presented in cycle
c and appears on the statistics tap in cycle c+6, so the tap logic delays the
input-side flags by six cycles to line them up with the tap.

An input word c is *good* when all of the following hold:

* ``adc_valid`` is high in cycle c;
* ``rx_window`` is high in cycle c, and c is not one of the RX_HOLDOFF words
  ``r .. r+RX_HOLDOFF-1`` after a rising edge of ``rx_window`` in cycle r
  (``rx_window`` high in cycle r, low in cycle r-1);
* c is not one of the AGC_HOLDOFF words ``a .. a+AGC_HOLDOFF-1`` after an
  ``agc_step`` strobe in cycle a.

After ``rst_n`` and after a soft reset ``rx_window`` counts as low in the
cycle before, so the receive hold-off also runs at start-up. A hold-off of
zero blocks nothing. Each hold-off takes its HOLDOFF field in cycle r or a,
so a later write does not change a hold-off that is running. A soft reset
ends neither an AGC nor an RX hold-off that is running, and a strobe in a
cycle in which ``rst_n`` is low is ignored. The correction of word n reaches
into words n-1 and n+1 through the differentiator, so word n is *qualified*
when words n-1, n and n+1 are all good.

Window schedule
~~~~~~~~~~~~~~~

The schedule comes from a 23-bit Fibonacci LFSR with the polynomial
x^23 + x^18 + 1. One LFSR step computes ``b = s[22] ^ s[17]`` and sets
``s = {s[21:0], b}``. The state is loaded with ``23'h5A5A5A`` by ``rst_n`` and
by a soft reset, and is never reloaded otherwise.

An accumulation that starts in cycle r (see below) has its first candidate at
word ``c0 = r + 2``. At every candidate the LFSR takes five steps, and the
next candidate is ``32 + s[4:0]`` words later, using the state after the five
steps. Every candidate advances the LFSR in this way, whether it qualifies or
not, including the candidate that completes the accumulation. The schedule
never depends on the data, on the level test or on a discard.

A window is the sixteen lanes of word n followed by lane 0 of word n+1,
seventeen tap samples in all, and it is kept when words n and n+1 are both
qualified words. Its four input words n-1 to n+2 are then all good, because
lane 0 of word n+1 is corrected with the help of word n+2. A candidate whose
window is not kept is simply passed over.

Start of an accumulation
~~~~~~~~~~~~~~~~~~~~~~~~

An accumulation starts in cycle r, with c0 = r + 2, when

* the loop's commit takes effect in cycle r (it acts as a COMMIT that
  completes in cycle r, so input words from r+1 use the new set);
* the mode in force becomes TRACK at the end of cycle r;
* a soft reset acts at the end of cycle r while TRACK is in force, both in
  cycle r and after it.

Word r+1 may be the guard word of the first window, and word r+2 is the first
word whose differentiator reads only words corrected with the current set.
An accumulation in progress when TRACK is left is discarded. If the mode in
force leaves TRACK at the end of cycle m, m is the last word of the
accumulation: there are no candidates after m, the windows at candidates up
to m and the lane sums and blocks of words up to m are still accumulated,
and the statistics then hold until the next start.

Statistics
----------

Level saturation
~~~~~~~~~~~~~~~~

The window samples are the tap values saturated at the level
``L = min(2 * QUAL_LEVEL, 4095)`` (QUAL_LEVEL is in input LSB, the tap in
half LSB). QUAL_LEVEL is taken when the accumulation starts, like
LOG_WINDOWS, and the samples are

.. code-block:: text

   v[k]  = sat(sk(n),     -L, L)         k = 0..15
   v[16] = sat(s0(n+1),   -L, L)

No window is discarded for its level. Discarding windows whose samples reach
the level biases the gain loop for strong tones, because a lane with more
gain loses more of its peaks, and the remaining windows no longer sample all
tone phases alike (see *Corner cases*). Raw clipping is handled by the clip
count.

Window products
~~~~~~~~~~~~~~~

The shared 13 x 13 multiplier forms 32 products per window, and the lane RAM
(16 words of P and 16 of R) accumulates them per lane:

.. code-block:: text

   P[l] += v[l] * v[l]                   l = 0..15
   R[l] += v[l] * v[l+1]                 l = 0..15

P[l] is 40 bits unsigned and R[l] 41 bits signed, enough for 2^16 windows.
R[15] is the product of lane 15 with lane 0 of the next word, so v[16] is
the one sample of a window that is not squared. The first window of an accumulation writes its
products without reading the RAM. The order in which the 32 products are
formed is free, since only the sums are specified.

Clip count
~~~~~~~~~~

CL counts the windows in which word n or word n+1 has the raw clip flag of
the tap. It is 17 bits wide.

Lane means
~~~~~~~~~~

Sixteen full-rate accumulators sum the tap of every qualified word, before
the level saturation, over the first 2^18 qualified words of the
accumulation. The accumulation's words run from its first candidate c0 to
the word n_last of its last window, both included:

.. code-block:: text

   M[l] += sl(n)          31 bits signed
   C    += 1              19 bits, at most 2^18

Because the N windows are qualified words, C is at least min(N, 2^18).

Concentration detector
~~~~~~~~~~~~~~~~~~~~~~

A tone just off k·fs/16 leaves a slowly turning pattern in the lane means that
the offset loop would learn. The detector looks for such slow content in the
difference of lanes 0 and 1, where a common signal and DC cancel. It uses the
first 2^16 qualified words of the accumulation, taken in order and in blocks
of 64 (a block may span non-qualified words):

.. code-block:: text

   d     = s0(n) - s1(n)                   14 bits
   sum  += d over the 64 words of a block  20 bits
   a     = sum >>> 7                       13 bits, at the end of each block
   BS   += a                               23 bits signed
   BQ   += a * a                           36 bits
   J    += 1                               blocks completed, at most 1024

The square of a is formed once per block by a small serial squarer of its own,
because the shared multiplier can be busy in every cycle.

Update
------

Sequence
~~~~~~~~

The accumulation ends with its N-th window at word n_last, and its
statistics are complete in cycle ``u0 = n_last + 48`` (*Statistics timing*
in the interface specification). The update starts in that cycle. The loop
engine is word-serial: it reads the lane RAM, works in 20-bit words around
the shared statistics multiplier and runs a fixed program whose phases each
have a slot of their own:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycles
     - Phase
   * - from u0
     - class shifts and sums of the statistics
   * - from u0 + 256
     - update tests
   * - from u0 + 1024
     - offset loop and its 16 shadow writes
   * - from u0 + 2560
     - gain loop and its 16 shadow writes
   * - from u0 + 4096
     - skew loop and its 16 shadow writes
   * - from u0 + 7936
     - monitor compares

A frozen loop writes its active values in its slot, so its coefficients are
held bit-exactly. The commit takes effect in cycle ``a = n_last + 8192``,
which is the commit cycle of the *Coefficient bank* section of the interface
specification. Offsets and gains are loaded at the end of cycle a+1, skews
at the end of cycle a+4, and output words from cycle a+7 use the new set.
The next accumulation starts in cycle a (first candidate a+2). The program
ends well before a, so the commit cycle never depends on the data.

The update does not copy its configuration when it starts. Each field is
read in one named cycle of the program, the first cycle of the phase that
uses it, and the engine keeps what it needs of the field until the commit.
The cycles are listed in *Loop update timing* of the interface
specification. A host that changes a field during an update therefore
changes the update only if the write completes before the field's cycle.
A loop's gear advance at the commit uses that loop's step fields as the
update read them. LOG_WINDOWS and QUAL_LEVEL are taken when an accumulation
starts.

The snapshot lock can hold the commit past n_last + 8192, as *Loop update
timing* of the interface specification gives, and the cycle in which the
commit then takes effect is a for the timing above. The loops show REASON 9
while the commit waits.

STATUS.UPDATE_BUSY is high from cycle u0 up to and including cycle a+4, and
the mode in force does not change in that time. UPDATE_COUNT increments, the
HEALTH fields and GEAR take the results of the update, and
IRQ_STATUS.UPDATE_DONE is set at the end of cycle a. WINDOW_COUNT shows the
windows of the accumulation in progress. It holds N from the end of the
accumulation until the next one starts in cycle a, and reads zero from cycle
a+1. A soft reset during the update discards it.

This includes a soft reset that acts at the end of the commit cycle a
itself. Its CMD write completes in cycle a-1, before the commit window that
holds later CMD writes. The sequencer never takes a commit in a cycle at
whose end a soft reset acts, so at that edge the commit is refused and only
the soft reset happens. No coefficient changes, UPDATE_COUNT, the HEALTH
fields, GEAR and the monitors keep nothing of the update, IRQ_STATUS gets
neither UPDATE_DONE nor a monitor bit, and the shadow copy is reloaded from
the active copy. In TRACK the next accumulation starts with the soft reset,
so its first candidate is a+2, as it would have been after the commit.

An update always commits, even when all three loops are frozen. An
accumulation that has ended but whose update has not yet started in cycle
u0 is discarded when TRACK is left before that cycle, and no update is made
for it.

Sums and mantissas
~~~~~~~~~~~~~~~~~~

The statistics are far wider than the engine's 20-bit words, so the engine
reads each one through a shift that is common to its class. We use the
following notation throughout the update:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Term
     - Meaning
   * - W20
     - 20-bit two's complement word, -2^19 to 2^19 - 1; ``sat20(x)`` clamps to it
   * - ``bits(x)``
     - number of bits of x >= 0, with ``bits(0) = 0``
   * - ``lead(x)``
     - ``bits(x) - 1`` for x >= 1, and 0 for x = 0
   * - ``mag(x)``
     - x for x >= 0 and ``-x - 1`` for x < 0 (x XOR its sign, no negation)
   * - ``x >>> k``
     - arithmetic shift right, rounding towards minus infinity
   * - ``sh(x, k)``
     - ``x >>> k`` for k >= 0, and ``sat20(x * 2^-k)`` for k < 0

A first pass over the lane RAM and the lane sums ORs the magnitudes of each
class and sets its class shift:

.. code-block:: text

   e = max(0, bits(OR over l of (P[l] | mag(R[l]))) - 14)     window products
   f = max(0, bits(OR over l of mag(M[l])) - 14)              lane sums

Every later use reads a statistic as a 15-bit signed mantissa:

.. code-block:: text

   p[l] = P[l] >> e      0 .. 2^14 - 1
   r[l] = R[l] >>> e     -2^14 .. 2^14 - 1
   m[l] = M[l] >>> f     -2^14 .. 2^14 - 1

A second pass forms the sums and, whenever a test or a loop needs them, the
deviations of the lanes from their mean, all exactly in W20:

.. code-block:: text

   SP = p[0] + ... + p[15]        0 .. 2^18 - 1
   SR = r[0] + ... + r[15]        -2^18 .. 2^18 - 1
   SM = m[0] + ... + m[15]        -2^18 .. 2^18 - 1
   Dp[l] = 16 p[l] - SP
   Dr[l] = 16 r[l] - SR
   Dm[l] = 16 m[l] - SM           all within ±2^19

P and R share one shift because the tests and the skew statistic add and
subtract them (``SP + SR``, ``SP - SR``, ``p[0] + p[1] - 2 r[0]``), which is
only meaningful at one scale. A mantissa carries 15 bits and not 16 so that
sixteen of them, and every deviation 16 x - S, fit W20 without a guard. SP/16
stands for the mean lane power (P-bar) and SR/16 for the mean neighbour
product (R-bar), both times 2^-e. For a tone of angular frequency w (radians
per sample), SR/SP is close to cos w.

As an example, a -1 dBFS tone at W = 12 gives P[l] of about 2.7e10 (35
bits), so e = 21, each p[l] is about 13,000 and SP about 208,000. Each lane
keeps a resolution of about 1 in 13,000 of its power, well below the
window-phase term of about 2^(1 - W/2) of the mean lane power (3 % at
W = 12), and the floor of the shift varies from update to update like a
dither.

Update tests
~~~~~~~~~~~~

The tests below are evaluated once per update on the statistics of that
update, with the fields read in cycle u0 + 256. Each loop takes the first
reason in the order of the table that applies to it, and learns only when
none applies.

.. list-table::
   :header-rows: 1
   :widths: 6 18 40 12 24

   * - Order
     - Reason (code)
     - Test
     - Loops
     - Catches
   * - 1
     - disabled (1)
     - the loop's bit of UPDATE_CFG.LOOP_ENABLE is 0
     - all
     -
   * - 2
     - clipping (4)
     - ``CL > (2^W >> CLIP_SHIFT)``
     - all
     - overload
   * - 3
     - low power (3)
     - ``SP < Fs``, with Fs below
     - gain, skew
     - too little signal
   * - 4
     - offset tone (5)
     - offset test against the lane mean or concentration test, below
     - offset
     - tone on or near k·fs/16
   * - 5
     - spread (6)
     - for some l, ``|Dp[l]| > (SP >> SPREAD_SHIFT)`` or
       ``|Dr[l]| > (SP >> SPREAD_SHIFT)``
     - gain, skew
     - tone on k·fs/32
   * - 6
     - near fs/2 (7)
     - ``sh(SP + SR, -NYQUIST_SHIFT) < SP``
     - skew
     - cos w close to -1
   * - 7
     - near DC (8)
     - ``sh(SP - SR, -DC_SHIFT) < SP``
     - skew
     - cos w close to +1

The low-power test compares the mean square of the tap over the windows,
``SP 2^e / 2^(W + 4)``, with POWER_FLOOR. The floor is brought to the scale
of SP instead, and saturated for this one operand in both directions:

.. code-block:: text

   k  = e - W - 4
   Fs = min(POWER_FLOOR >> k, 2^19 - 1)          k >= 0
   Fs = min(POWER_FLOOR * 2^-k, 2^19 - 1)        k < 0

POWER_FLOOR is the mean square of the tap, in (1/2 LSB)^2. The reset value of
4096 corresponds to an rms of 32 LSB. The near fs/2 and near DC tests shift
a sum that fits W20 to the left with saturation, which cannot change their
outcome, because SP is below 2^18. With the chosen NYQUIST_SHIFT of 6 the
skew loop freezes above about 0.472 fs, and with DC_SHIFT of 8 below about
0.014 fs. A DC_SHIFT of 6 would freeze the skew loop up to 0.028 fs, which
takes in the specified band edge at 0.02 fs.

Spread test. A tone whose window phase hardly moves over an accumulation
gives every lane power and pair product a window-phase term as large as the
signal, which the gain and skew statistics would read as mismatch (see
*Window-phase limit* in the study). That happens for a tone on a multiple of
fs/32, the odd multiples included, and by our estimate within about 2e-7 fs
of one. The test freezes both loops there. Elsewhere the term is about
2^(1 - W/2) of the mean lane power, far below the SP/8 of the default
SPREAD_SHIFT, and the test fires only when the mismatch itself is comparable
with the signal (the fs/2 tone of 48 LSB in *Corner cases*).

Offset test. The loop's estimate of the offset of lane l, relative to the lane
mean, is ``o[l] - mo + 2 (16 M[l] - SM) / C`` in offset LSB, where o[l] is the
active offset and mo the floored lane mean of the active offsets. The test
fires when it lies beyond 40 LSB (2560 offset LSB) for any lane. Without a
divide, the engine scales the comparison by 2^-lead(C) and reads C as an
8-bit mantissa cm:

.. code-block:: text

   SO    = o[0] + ... + o[15]
   mo    = SO >>> 4
   kc    = lead(C)
   cm    = C >> (kc - 7)  for kc >= 7,  C << (7 - kc)  for kc < 7     128..255, 0 for C = 0
   n0[l] = sh(Dm[l], kc - 1 - f)                      the offset error of the offset loop
   fires when, for some l, |((cm * (o[l] - mo)) >>> 7) + n0[l]| > 20 * cm

The sum is taken exactly (it needs 21 bits), and the engine may saturate it
to W20, since ``20 * cm`` is below 2^13. cm is C to within its leading 8
bits, so the limit moves by less than 1 % (0.3 LSB) against the full-width
form ``|C (o[l] - mo) + 2 (16 M[l] - SM)| > 2560 C``.

The active offsets are taken against their lane mean because the range is
specified that way. A host-loaded set with a common offset of 50 LSB in every
lane would otherwise fire the test in every update, and the loop would never
learn and never remove the common part. The floor of mo moves the estimate
by less than one offset LSB.

It catches a tone on k·fs/16 (or at fs/2) whose lane pattern leaves the
specified range. The limit sits 8 LSB above the specified ±32 LSB, because a
lane at the range edge reads 32 LSB times its gain correction plus the noise
content of its lane mean. With band noise a limit of 34 LSB froze the offset
loop in 12 of 40 updates.

Concentration test. When J = 1024 blocks were completed, BQ and BS are read
with an even shift h, so that the square of bs takes exactly 2h:

.. code-block:: text

   h  = max(0, bits(BQ >> 10) - 18), rounded up to an even number
   bq = BQ >> (10 + h)                   below 2^18
   bs = (BS >>> 10) >>> (h / 2)          14 bits signed
   V  = bq - bs * bs                     exact, W20
   ex = max(0, e - 3)
   X  = (P[0] >> ex) + (P[1] >> ex) - 2 * (R[0] >>> ex)
   fires when V > sh(X, W + CONC_SHIFT + h + 2 - ex)

V is the variance of the 64-word block averages of ``s0 - s1`` times 2^-h,
and ``X 2^ex / 2^W`` the mean square of ``v[0] - v[1]`` over the windows.
X is read with three bits more than the class mantissas, because lanes 0
and 1 can differ by less than one mantissa LSB. At the fs/32 tone, for
example, e = 22 and the true difference is 0.95 mantissa LSB, so
``p[0] + p[1] - 2 r[0]`` reads 0 while V reads 2 and the test fires on a
tone that is far from k·fs/16. Every P term of X is below 2^17 in W20, so X
is below 2^19 and fits the word. The
test is the full-width ``4 (BQ/2^10 - (BS/2^10)^2) > ((P[0] + P[1] - 2 R[0])
>> W) >> CONC_SHIFT`` with both sides brought to the scale of V. A tone within
about 0.0008 fs of k·fs/16 (k = 1..8) puts most of its lane-difference power
into the block averages, while a tone further away or band noise puts a small
fraction there (about 1/64 for white noise). With fewer than 1024 blocks the
test does not fire. It cannot tell a tone exactly on k·fs/16 from a true
offset, which is what the offset test is for, and it also fires for tones
below about 0.0005 fs, whose lane difference is itself slow.

Offset loop
~~~~~~~~~~~

.. code-block:: text

   n[l] = sh(Dm[l], lead(C) - 1 - f)                   l = 0..15

n[l] is the offset error of lane l in offset LSB, ``2 (16 M[l] - SM) / C``,
too large by the factor ``C / 2^lead(C)`` (1 to 2), because the normalisation
uses the leading one of C instead of a divide. When C = 2^18 the
normalisation is exact. For a small C the shift turns left and saturates to
W20.

Gain loop
~~~~~~~~~

.. code-block:: text

   n[l] = sh(-Dp[l], lead(SP) - 15)                    l = 0..15

A lane whose gain is high by a fraction g has P[l] high by about 2g, so n[l]
is -g in gain LSB (2^-16), again too large by ``SP / 2^lead(SP)``.

Skew loop
~~~~~~~~~

The skew loop uses a gain-compensated pair statistic. In full width it is

.. code-block:: text

   q[l] = 2 SP R[l] - SR (P[l] + P[l+1])              l = 0..14

For a tone, ``R[l] - (SR/SP) (P[l] + P[l+1]) / 2`` depends on the delay
difference of lanes l and l+1 and, to first order, not on their gains, and
the window-phase noise that swamps the plain form ``R[l] - SR/16`` is reduced
by sin²w. The two products of q are nearly equal, and their difference, the
mismatch, is about 10^-3 of either. Formed from narrow operands, each product
would lose the difference in its rounding. With ``R[l] = (SR + Dr[l]) / 16``
and ``P[l] = (SP + Dp[l]) / 16`` the common part ``2 SP SR / 16`` cancels
exactly, and

.. code-block:: text

   16 q[l] = 2 SP Dr[l] - SR (Dp[l] + Dp[l+1])

is the same statistic on lane deviations. The engine forms this form, so the
common part is gone before any operand is narrowed, and only the mismatch
passes through the multiplier:

.. code-block:: text

   k     = max(0, bits(SP) - 13)
   a     = SP >> k                                       0 .. 2^13 - 1
   b     = sat(SR >>> k, -2^13, 2^13 - 1)
   d     = max(0, bits(OR over l of (mag(Dp[l]) | mag(Dr[l]))) - 13)
   dp[l] = Dp[l] >>> d,  dr[l] = Dr[l] >>> d             -2^13 .. 2^13 - 1
   N     = a * ((max(0, a - b)) >> 1)                     below 2^26
   sq    = lead(N) + k - d - 15

   q[l]   = 2 (a * dr[l]) - b * dp[l] - b * dp[l+1]       l = 0..14, exact, 29 bits
   t[l]   = sh40(q[l], sq - 4)
   p[0]   = 0
   p[l+1] = sat40(p[l] + t[l])                            l = 0..14
   pm     = (p[0] >>> 4) + ... + (p[15] >>> 4)            exact in 40 bits
   e[l]   = sat40(pm - p[l])
   n[l]   = sat20(e[l] >>> 4)                             l = 0..15

a, b, dp and dr are operands of the shared multiplier (13 bits and a sign).
The prefix sum turns the pair differences into lane delays relative to lane 0,
and pm removes their mean. The four guard bits of t keep the rounding of the
prefix sums below one skew LSB, and the zero-sum fill removes any common
error that pm leaves. R[15], the pair of lane 15 and lane 0 of word n+1, is
not needed, since the fifteen differences within a word fix the sixteen
delays up to their mean.

The prefix chain (t, p, pm and e) is the one place that takes two words:
sat40 clamps to -2^39 .. 2^39 - 1 and sh40 is sh saturating to 40 bits. At
low frequencies the normaliser is small and the window-phase noise of the
pair products is large, so the prefix sums pass 2^19 in most updates at 0.02
and 0.05 fs. A 20-bit chain saturates there, which shifts every later lane
and can turn the sign of its error. In the study it cost 3.4 dB of image at
0.05 fs (see *Update arithmetic*). Only n is brought back to W20. Its
saturation at ±2^19 skew LSB (2 Ts) is far beyond any real skew, and at the
reset settings it changes no step, since the step limit clips n at 2048 LSB.

The normaliser ``N 2^(2k + 2e + 1)`` stands for SP (SP - SR) / 2, that is
128 P-bar (P-bar - R-bar), which follows the estimator's sensitivity
``w sin w`` within a factor of 0.8 to 2 over the band. The gain of the skew
loop is therefore 0.4 to 2 times its gain at low frequency, including the
leading-one factor. Whenever the loop learns, the near-DC test keeps
``SP - SR`` at ``SP / 2^DC_SHIFT`` or more, and the low-power test keeps k at
1 or more, so ``a - b`` is at least 4 as long as DC_SHIFT is at most 10 and
POWER_FLOOR is not 0. Larger DC_SHIFT values are reserved, because the
13-bit operands resolve ``SP - SR`` only to about 2^-12 of SP and let the
loop learn with N = 0.

As an example, take P[l] = 2^20 and R[l] = 2^19 in every lane, with R[3]
higher by 2^10 (lanes 3 and 4 sampled closer together than the others).
Then e = 7, p = 8192, r = 4096 and r[3] = 4104, SP = 2^17 and SR = 65544.
k = 5 gives a = 4096 and b = 2048. Dp is zero, Dr is -8 except Dr[3] = 120,
so d = 0. N = 2^22 and sq = 12, so t[l] = (8192 Dr[l]) >>> 8 is -256, and
3840 for l = 3. The prefix sums run 0, -256, -512, -768, 3072, 2816 down to
256, pm = 1152, and n[l] = (1152 - p[l]) >>> 4 gives 72, 88, 104, 120 for
lanes 0 to 3 and -120, -104 up to 56 for lanes 4 to 15: lanes 0 to 3 are
moved one way and lanes 4 to 15 the other.

Steps and commit
~~~~~~~~~~~~~~~~

Every loop that learns turns its errors n[l] into steps and a new vector. c[l]
is the active coefficient, ``lo..hi`` its range (-4096..4095 for offsets,
-2048..2047 for gains and -1510..1510 for skews), SHIFT the loop's current
shift and L its step limit (see *Gear schedule*). L is STEP_MAX for the
offset and gain loops and ``STEP_MAX >> k`` for the skew loop, with k its
gear count before the update (L is 0 for k >= 16):

.. code-block:: text

   st[l] = sat((n[l] + d[l]) >>> SHIFT, -L, L)
   st[l] = st[l] - (c[l] >>> LEAK_SHIFT)             only if LEAK_SHIFT != 0
   v[l]  = sat(c[l] + st[l], lo, hi)

n[l] is a W20 word and ``n[l] + d[l]`` needs 21 bits, so the engine keeps the
carry. For SHIFT above 16, where the dither is ``s << (SHIFT - 16)``,
``((n[l] >>> (SHIFT - 16)) + s) >>> 16`` gives the identical result within
20 bits.

The skew range of ±1510 is 1 ps (0.00576 Ts) in skew LSB of 2^-18 Ts, the
specified correction range. The zero-sum step below keeps the lane mean at
zero, so the range holds every skew within 1 ps of the lane mean. Both the
range and the step limit are there for tones below about 0.05 fs. There the
skew statistic has little sensitivity (about w sin w) and much window-phase
noise, and a loop that learns on such a tone for long can walk a converged
set far enough that a later tone elsewhere sees the damage for hundreds of
updates. Freezing the skew loop up to 0.05 fs would leave a range-edge skew
image of about -56 dBFS on a tone there, and a step scaled with the
sensitivity would pull in 16 to 100 times more slowly, so the loop keeps
learning down to 0.02 fs, the near-DC test freezes it below about 0.014 fs,
and the range and the limit bound the walk. At the reset settings the skew
loop's L is 1024 in gear 0 and 16 (0.01 ps) in its final gear 6. Since SHIFT
grows by one with every gear, ``L * 2^SHIFT`` stays at 2048 in every gear, so
the limit clips n at 2048 LSB (1.4 ps) throughout, as STEP_MAX alone does in
gear 0. An error inside the range is hardly touched, while the large
excursions that the window-phase noise gives the statistic at low
frequencies no longer move a lane by more than L.

d[l] is a rounding dither of SHIFT bits. It comes from a 16-bit Fibonacci
LFSR with the polynomial x^16 + x^14 + x^13 + x^11 + 1, which steps as
``b = s[15] ^ s[13] ^ s[12] ^ s[10]``, ``s = {s[14:0], b}``. The state is
loaded with ``16'hACE1`` by ``rst_n`` and by a soft reset. Before the step of
each lane of each loop that learns, the LFSR takes sixteen steps, in the order
offset lanes 0 to 15, gain lanes 0 to 15, skew lanes 0 to 15, and then

.. code-block:: text

   d[l] = s >> (16 - SHIFT)         SHIFT <= 16
   d[l] = s << (SHIFT - 16)         SHIFT > 16

A loop that does not learn does not step the LFSR. The dither makes the
expected step ``n / 2^SHIFT`` to within 2^-16. Without it the rounding towards minus
infinity leaves a dead band of 2^SHIFT coefficient LSB, one input LSB for the
offset loop at SHIFT 6, and a loop with little noise on its statistics stalls
on a lane pattern inside that band. The offset loop is the one at risk,
because for tones its lane means carry almost no noise.

The vector is then made to sum to zero by two spread passes and one settle
pass. The lanes are visited in a rotated order, l = (r + k) mod 16 for
k = 0..15:

.. code-block:: text

   r = UPDATE_COUNT mod 16                           before this update
   repeat 2 times:                                   spread pass
     T    = v[0] + ... + v[15]
     free = lanes with v[l] > lo if T >= 0, with v[l] < hi if T < 0
     n    = number of free lanes
     q    = floor(|T| / n), rest = |T| - n q         0 <= rest < n
     j    = 0
     for k = 0..15, l = (r + k) mod 16:
       e    = q + (l free and j < rest ? 1 : 0);  if l free: j = j + 1
       v[l] = sat(v[l] - sign(T) e, lo, hi)          sign(0) = +1
   R = v[0] + ... + v[15]                            settle pass
   for k = 0..15, l = (r + k) mod 16:
     new = sat(v[l] - R, lo, hi);  R = R + new - v[l];  v[l] = new
   c'[l] = v[l]

The same rule serves all three loops. Subtracting the floor mean alone would
leave a remainder of 0 to 15 LSB per update in the vector sum. Applied to the
offset steps, the remainder piles up in the common offset, at up to 15/16 LSB
per lane and update, and the common offset reaches its clamp within seconds
(see *Corner cases*). The remainder goes to the first ``rest`` free lanes
from lane r, which moves on by one every update. With a fixed start the same
low lanes would take it in nearly every update and keep a standing pattern on
lanes 0 and 15. When all sixteen lanes are free, T >= 0 and no lane clamps
on its share, a spread pass is exactly ``m = T >>> 4`` subtracted from every
lane with ``rest = T mod 16`` lanes from r taking one more.

A lane outside the free set already sits at the limit it would be pushed
past, so the saturation leaves it unchanged and it needs no test of its own.
Whenever T != 0 at most 8 lanes can sit at the limit in T's direction. For
T > 0 with c lanes at lo the others must hold more than ``c |lo|``, and
``c |lo| < (16 - c) hi`` allows c <= 7. For T < 0 with c lanes at hi,
``c hi < (16 - c) |lo|`` allows c <= 8 for offsets and gains and c <= 7 for
skews. So n >= 8 and q < 2^13.

The spread passes only decide how the correction is shared. When no lane
clamps on its share the first pass leaves T = 0, and the later passes change
nothing. A free lane can still clamp on its share, and the settle pass
carries what such clamps left. It puts that rest on the first lanes from r
that can take it, so after clamps in both spread passes one lane can take a
few hundred LSB more than its neighbours (up to about 630 for offsets, 430
for gains and 320 for skews in vectors one step from a zero sum). The next
update's steps work that pattern off like any other error. It always ends with R = 0, because a vector
within ``lo..hi`` that sums to zero exists (lo < 0 < hi). Whenever R is
still non-zero after a lane, every lane visited so far sits at the limit in
R's direction, and by induction a non-zero R after lane 15 would put all
sixteen lanes at one limit, which cannot hold the sum. The committed vector
of a learning loop therefore sums to exactly zero, clamped or not, and a set
that the host loaded with a non-zero lane mean loses that mean in the first
update in which the loop learns.

As an example, take gains with lanes 0 to 6 at -2048 and lanes 7 to 15 at
2047 and steps of zero (GAIN_STEP_MAX = 0), in update 0. T = 4087, and the
nine lanes above -2048 are free, so q = 454 and rest = 1. Lane 7 ends at
1592, lanes 8 to 15 at 1593, lanes 0 to 6 stay at -2048, and the sum is zero
after the first pass. Subtracting the mean from all sixteen lanes instead
would take nothing from the seven clamped lanes, and three such passes would
still leave +343, a lane mean of 21 LSB.

The largest step of the update is ``max |st[l]|`` over the sixteen lanes,
after leakage and before the zero-sum correction. It feeds the monitors and
HEALTH.LAST_STEP (saturated at 65535).

Gear schedule
~~~~~~~~~~~~~

Each loop has its own gear count k and a count u of learned updates in the
current gear. Its shift is

.. code-block:: text

   SHIFT = min(SHIFT_START + k, SHIFT_FINAL)

After every update in which the loop learned, u increments, saturating at
255. When u reaches GEAR_UPDATES (u >= GEAR_UPDATES) and
``SHIFT_START + k < SHIFT_FINAL``, k increments and u returns to zero. A
frozen update changes neither count, so a loop that was held by a freeze does
not arrive in a slow gear with a large error. GEAR_UPDATES = 0 starts the
loop in its final gear: SHIFT is SHIFT_FINAL, and a learned update sets k to
``max(0, SHIFT_FINAL - SHIFT_START)`` and u to zero.

k and u are cleared by ``rst_n`` and by a soft reset. After a successful
RESTORE whose write completes in cycle a, each loop's k is set to
``max(0, SHIFT_FINAL - SHIFT_START)`` and u to zero at the end of cycle a+49,
because the restored set is already calibrated. The step fields are taken as
they hold in that cycle. The GEAR register shows k of each loop.

Monitors and health
~~~~~~~~~~~~~~~~~~~

Each loop has two monitors, a convergence monitor and a divergence monitor.
Both look only at updates in which the loop learned, and they take the
results of such an update together with the other HEALTH fields, at the end
of the commit cycle a. A monitor is a run counter and a flag:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Rule
   * - CONVERGED
     - The run counter increments on a learned update whose largest step is
       below CONV_THRESHOLD, and restarts at zero on any other learned
       update. The flag then takes ``count >= CONV_COUNT`` with the new count.
   * - DIVERGED
     - The run counter increments on a learned update whose largest step is
       above DIV_THRESHOLD or after which CLAMPED is set, and restarts at
       zero on any other learned update. The flag then takes
       ``count >= DIV_COUNT`` with the new count.
   * - CLAMPED
     - Some lane of the committed vector equals lo or hi, taken at learned
       updates only.
   * - UPDATES
     - Learned updates since reset, saturating at 255.
   * - LAST_STEP
     - Largest step of the last learned update.
   * - LEARNED, REASON
     - Set at every update: LEARNED = 1 and REASON = 0 when the loop
       learned, otherwise LEARNED = 0 and the first reason of the update
       tests. REASON 9 while the commit waits for the snapshot lock, and
       LEARNED = 0 with REASON 2 from the cycle the mode in force leaves
       TRACK.

The run counters saturate at 255. The largest step is compared with the
thresholds before LAST_STEP's saturation at 65535, so with leakage a step of
up to 67,582 exceeds every DIV_THRESHOLD. The thresholds and counts are those the
update read in cycle u0 + 7936 (*Loop update timing* in the interface
specification). A flag
changes only at a learned update, so a COUNT of 0 sets it at the next learned
update, and a change of CONV_CFG or DIV_CFG between updates moves no flag.
When a flag goes from 0 to 1, its IRQ_STATUS bit is set at the end of the
same cycle a, together with UPDATE_DONE. A flag that falls sets nothing. All
monitor state is cleared by ``rst_n`` and by a soft reset. A restore leaves
it alone.

As an example, with CONV_CFG at its reset value (threshold 64, count 4) a
loop whose largest steps over its learned updates are 900, 70, 40, 12, 3 and
20 reads CONVERGED = 0 after the first five and 1 after the sixth, and
IRQ_STATUS.CONVERGED is set in the commit cycle of the sixth.

Starvation
~~~~~~~~~~

The starvation counter counts cycles in which TRACK is in force, in blocks
of 1024 cycles. It is cleared by ``rst_n``, by a soft reset and in every
cycle in which an accumulation starts (cycle r of *Start of an
accumulation*, and the commit cycle a). In any other cycle with TRACK in
force it counts. When a block completes and the number of completed blocks,
this one included, is at least STARVE_LIMIT, IRQ_STATUS.STARVED is set at the
end of that cycle and the counter is cleared instead. With an unchanged
STARVE_LIMIT the event comes in the cycle in which the count reaches
``STARVE_LIMIT * 1024``, and a limit lowered below the count fires at the end
of the current block. Outside TRACK the counter holds. A STARVE_LIMIT of 0
never sets STARVED. Nothing else happens, so the accumulation goes on.

Performance limits
------------------

Within 40 updates at the default steps and W = 12, starting from mismatch at
the edges of the specified range, the calibrated block must keep

* image spurs at or below -72 dBFS, and
* offset spurs at or below -85 dBFS,

for a -1 dBFS tone anywhere from 0.02 to 0.40 fs outside ±0.5 % fs of every
k·fs/16, and for -6 dBFS noise flat over 0.05 to 0.40 fs. The study below
shows where the algorithm of this document meets these limits and where it
does not.

Defaults
--------

The study chose the reset values of the calibration registers. The table
gives the reason for each value that is not obvious.

.. list-table::
   :header-rows: 1
   :widths: 22 26 14 38

   * - Register
     - Field
     - Reset
     - Reason
   * - OFFSET_STEP
     - SHIFT_START, SHIFT_FINAL, GEAR_UPDATES, LEAK_SHIFT
     - 1, 6, 4, 0
     - Fast pull-in from ±32 LSB, then averaging of the noise content of the
       lane means
   * - GAIN_STEP, SKEW_STEP
     - SHIFT_START, SHIFT_FINAL, GEAR_UPDATES, LEAK_SHIFT
     - 1, 7, 4, 0
     - Fast pull-in, then as much averaging of the window-phase noise as 40
       updates allow
   * - OFFSET_STEP_MAX, GAIN_STEP_MAX, SKEW_STEP_MAX
     - largest step
     - 1024
     - With 256 the range-edge offsets took six updates at the clamp, and the
       offset spur after 40 updates was 8 to 11 dB worse
   * - QUAL_LEVEL
     - level
     - 1920
     - Saturation level of the window samples
   * - POWER_FLOOR
     - floor
     - 4096
     - Not studied beyond the cases below
   * - CLIP_CFG
     - CLIP_SHIFT
     - 2
     - Band noise at -6 dBFS has a raw clip code in about 14 % of the
       windows, so CLIP_SHIFT 3 froze every loop in every update of the noise
       case
   * - FREEZE_CFG
     - SPREAD_SHIFT, NYQUIST_SHIFT, DC_SHIFT, CONC_SHIFT
     - 3, 6, 8, 2
     - DC_SHIFT 6 froze the skew loop at 0.02 fs, inside the specified band.
       CONC_SHIFT is the threshold of the concentration test.
   * - HOLDOFF
     - AGC_HOLDOFF, RX_HOLDOFF
     - 256, 256
     -
   * - STARVE_LIMIT
     - limit
     - 8192
     - An accumulation of 2^16 windows takes about 3.1 million cycles, more
       than 2048 x 1024
   * - CONV_CFG
     - THRESHOLD, COUNT
     - 64, 4
     - Steps below 2 never occur with the window-phase noise at the final
       gear; see *Monitor defaults*
   * - DIV_CFG
     - THRESHOLD, COUNT
     - 1024, 8
     - With STEP_MAX 1024 the step test is off, and DIVERGED means a lane
       held at its range limit for 8 learned updates

The offset test limit (40 LSB) and the detector's block length (64 words)
and block count (1024) are constants.

Study
-----

The study model (``make study``) runs the algorithm of this document on
stimulus from the converter model. It covers the capture schedule, the
qualification, the bit-exact correction path and tap for every word of each
accumulation, the window products, lane means, clip count and concentration
detector, the update tests, the loops, the rounding dither and the zero-sum
commit, all in integer arithmetic. The update runs in the full-width form of
the earlier loop engine by default, and in the word-serial form specified
above with ``--arith new`` (see *Update arithmetic*). Only the two
least-squares references of *Candidates* are computed in double precision;
they are yardsticks and not candidates for the RTL. It is a study model and
not the verification reference, which is written from this document. A run of
all cases takes about 17 minutes with four jobs, most of it in the noise and W
= 14 stimulus.

Each accumulation starts where the engine starts it, with its first candidate
two words after the commit in n_last + 8192 (1024 for the full-width engine of
the earlier release, see *Engine timing and the window phases*). The skew loop
has the range of ±1510 and the step limit ``STEP_MAX >> k`` of *Steps and
commit*. The study had none of the three before that comparison. Its
accumulations started 520 words after the last window, the skews could reach
±2048 and every step was limited to STEP_MAX alone, and the tables of this
document up to and including *Update arithmetic* were measured that way.

Every case starts from the range-edge mismatch of seed 7 (two lanes at ±32
LSB, ±3 % and ±1 ps, the others inside, lane mean zero) with all coefficients
zero, and runs 40 updates at W = 12 with the chosen defaults. After every
update the image and offset spurs are computed by first-order theory from the
residual mismatch. With the residual relative gain g[l] and delay t[l] (in Ts,
using the differentiator's gain at the tone frequency), the lane error ``e[l]
= g[l] + j w t[l]`` puts a spur of ``|E[k]| / 16`` of the tone at ``f + k
fs/16`` and of ``|E'[k]| / 16`` at ``-f + k fs/16``, where E and E' are the
DFTs of e and its conjugate; components that fall on the same frequency are
added. The largest of these spurs is the image figure. The offset figure is
the largest spur at ``k fs/16`` from the residual offsets.

A noise case is judged in one way, here and in the RTL sweep (``make
sweep``): from the residual mismatch by first-order theory, never from an FFT
of the output. Every bin of a band-noise output holds noise of its own, the
bins on ``k fs/16`` included (about -62 dBFS per bin for -6 dBFS over 0.05 to
0.40 fs in a record of 2^20 samples), so the offset line and the image bands
lie under the noise. The image figure is the largest of the fifteen image
bands, each the power of the lane error taken over the noise spectrum, and
the offset figure is the largest spur at ``k fs/16`` from the residual
offsets, both relative to a full-scale sine. The loops must also see a noise
that does not repeat. The study draws a new realisation for every update,
and the sweep plays 48 independent realisations in turn. One periodic
realisation with its bins on ``k fs/16`` left empty hides the noise's own
content there from the lane means: on the RTL it gave an offset figure of
-87.8 dBFS, where the 48 realisations give -76.4 dBFS (``make sweep``).

The main tones lie 1.4e-5 fs above the nominal frequency. A tone exactly on
0.10 or 0.40 fs repeats every five words, so each lane sees a fixed set of
five codes, and their fixed quantisation error (about 0.13 LSB rms per lane)
is learned as offset. That is correct for the output but not for the
coefficients, and it limited the offset figure of exact tones to about -80
dBFS. The tones near 3 fs/32 and 5 fs/32 carry the same offset, and an exact 5
fs/32 tone is one of the corner cases.

The window-phase term (see *Window-phase limit*) changes with every update, so
a single update's figure scatters by several dB. The mean over updates 31 to
40 is the steadier figure and the one compared with the targets.

Cases
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Stimulus
   * - t0.02 .. t0.40
     - Tone at -1 dBFS at the named frequency in fs; t0.25+ and t0.25- are
       0.25 fs ± 0.6 %, t3fs/32 and t5fs/32 are 3 fs/32 and 5 fs/32
   * - noise
     - Gaussian noise at -6 dBFS, flat over 0.05 to 0.40 fs, a new
       realisation in every update
   * - on 3fs/16, 5fs/32
     - Tone at -1 dBFS exactly on 3 fs/16 and on 5 fs/32
   * - 0.49 fs
     - Tone at -1 dBFS at 0.49 fs
   * - fs/2 48 LSB
     - Tone exactly at fs/2 whose samples alternate between +48 and -48 LSB
   * - fs/16+101kHz
     - Tone at -1 dBFS, 101 kHz above fs/16; the preload variant starts from
       coefficients that cancel the mismatch to within 0.3 LSB
   * - -0.6 dBFS
     - Tone at -0.6 dBFS at 0.13 fs, whose peaks in the high-gain lanes pass
       the level
   * - skew step
     - Tone at 0.10 fs; lane 5 moves by 0.5 ps in the cycle after the 20th
       commit, as in the sweep (word 4,000,000, in update 21, for the tables
       measured with the study's earlier timing)
   * - TDD+AGC
     - Tone at 0.13 fs with receive gaps of 9,000 words every 61,000 words,
       AGC steps of ±1.5 dB every 47,000 words and three-word drops of
       ``adc_valid`` every 97,000 words, all inside accumulations
   * - clip+DC
     - Tone at -2 dBFS at 0.13 fs on 300 LSB of DC, with bursts of 2,500 words
       at +7 dB every 800,000 words
   * - t0.13 W=14, t0.40 W=14
     - As t0.13 and t0.40 with LOG_WINDOWS = 14

Results of the chosen algorithm
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The chosen algorithm is the one specified above: the plain gain statistic, the
gain-compensated skew statistic and the chosen defaults, on the window of
*Statistics* (lanes 0 to 15 of word n and lane 0 of word n+1). The tables of
this section and of the sections up to *Update arithmetic* were measured with
the full-width update arithmetic, and *Update arithmetic* compares the
word-serial form with it.

.. list-table:: Image spur of the chosen algorithm (dBFS) after n updates
   :header-rows: 1

   * - Case
     - n = 1
     - n = 5
     - n = 10
     - n = 20
     - n = 30
     - n = 40
     - 31..40 mean
     - 31..40 worst
   * - noise
     - -50.5
     - -54.8
     - -55.1
     - -57.6
     - -59.1
     - -60.0
     - -59.5
     - -59.3
   * - t0.02
     - -50.5
     - -60.9
     - -57.5
     - -71.8
     - -75.3
     - -68.3
     - -70.9
     - -66.3
   * - t0.05
     - -50.4
     - -54.2
     - -57.4
     - -60.2
     - -62.5
     - -63.6
     - -63.2
     - -62.0
   * - t0.10
     - -48.6
     - -56.7
     - -66.3
     - -65.0
     - -61.7
     - -65.0
     - -62.8
     - -61.6
   * - t0.13
     - -49.6
     - -45.6
     - -53.4
     - -66.0
     - -70.3
     - -75.4
     - -74.0
     - -70.9
   * - t0.25+
     - -49.9
     - -50.7
     - -56.9
     - -56.9
     - -57.8
     - -59.8
     - -59.2
     - -58.4
   * - t0.25-
     - -48.2
     - -55.2
     - -60.2
     - -55.9
     - -56.5
     - -57.6
     - -56.8
     - -56.4
   * - t3fs/32
     - -49.6
     - -57.9
     - -70.7
     - -69.9
     - -68.5
     - -69.9
     - -69.6
     - -68.5
   * - t5fs/32
     - -50.4
     - -58.5
     - -69.0
     - -73.0
     - -71.0
     - -72.3
     - -72.1
     - -71.1
   * - t0.31
     - -49.1
     - -65.8
     - -48.7
     - -57.2
     - -59.8
     - -59.4
     - -59.4
     - -58.9
   * - t0.40
     - -47.9
     - -60.2
     - -47.8
     - -55.2
     - -55.7
     - -55.4
     - -55.6
     - -55.4

.. list-table:: Offset spur of the chosen algorithm (dBFS) after n updates
   :header-rows: 1

   * - Case
     - n = 1
     - n = 5
     - n = 10
     - n = 20
     - n = 30
     - n = 40
     - 31..40 mean
     - 31..40 worst
   * - noise
     - -49.6
     - -66.1
     - -70.7
     - -69.6
     - -71.4
     - -73.1
     - -72.5
     - -71.3
   * - t0.02
     - -49.7
     - -87.1
     - -98.5
     - -99.0
     - -99.3
     - -99.2
     - -98.4
     - -97.8
   * - t0.05
     - -49.7
     - -89.1
     - -100.6
     - -100.0
     - -98.7
     - -98.6
     - -98.4
     - -98.1
   * - t0.10
     - -49.8
     - -85.6
     - -94.7
     - -100.7
     - -100.4
     - -97.4
     - -97.9
     - -96.6
   * - t0.13
     - -49.8
     - -86.2
     - -94.5
     - -99.5
     - -98.8
     - -98.5
     - -98.5
     - -98.0
   * - t0.25+
     - -49.7
     - -87.9
     - -102.0
     - -100.5
     - -97.2
     - -95.5
     - -95.9
     - -95.5
   * - t0.25-
     - -49.7
     - -83.7
     - -97.3
     - -99.0
     - -99.9
     - -97.4
     - -98.4
     - -97.2
   * - t3fs/32
     - -49.8
     - -86.5
     - -104.2
     - -103.3
     - -102.2
     - -102.1
     - -101.5
     - -100.9
   * - t5fs/32
     - -49.7
     - -87.7
     - -102.0
     - -106.1
     - -104.9
     - -101.0
     - -102.0
     - -101.0
   * - t0.31
     - -49.8
     - -87.9
     - -97.1
     - -96.5
     - -96.3
     - -95.2
     - -95.4
     - -94.4
   * - t0.40
     - -49.7
     - -89.4
     - -92.8
     - -98.1
     - -97.7
     - -97.1
     - -96.5
     - -95.6

The offset target of -85 dBFS is met for every tone, with about 10 dB to
spare after 40 updates and already after 10 updates. It is missed for band
noise, which reaches -72 dBFS. The lane means pick up the noise's own content
at k·fs/16, about 1.6 LSB rms per lane and update at W = 12 (the noise rms
over the square root of C). After 40 updates the residual is still 0.4 LSB
rms and falling, because the fast early gears leave their noise behind and
the final gear removes it at only about 2 % per update.

The image target of -72 dBFS is met at 0.13 fs and 5 fs/32 and missed at the
other tones by up to 16 dB (0.40 fs), and by 12.5 dB for band noise. The cause
is the window-phase term of the statistics, and the next section shows that it
bounds every estimator built on them, not only the chosen one. At 0.02 fs the
skew of one lane sat at its range limit after the last update, where the skew
loop sees the term with little sensitivity but its error costs little image.

Four times as many windows per update do not close the gap within 40 updates.
At W = 14 the image reached -64.0 dBFS at 0.13 fs and -68.5 dBFS at 0.40 fs
after 40 updates, against bounds of -61.3 and -70.7 dBFS for these runs and
about -67 dBFS for random window phases (*Window-phase limit*). The offset
loop at W = 14 is slower, because C is then exactly 2^18 and its normalisation
no longer overestimates the error by the factor 1.47 it has at W = 12, and it
reached only -86 dBFS after 40 updates.

Window-phase limit
~~~~~~~~~~~~~~~~~~

All seventeen samples of a window see the same tone phase θ. For a tone of
amplitude a and a mismatch-free converter the products of an update are

.. code-block:: text

   P[l] = (a^2 / 2) (N + Re(S e^(j 2 w l)))
   R[l] = (a^2 / 2) (N cos w + Re(S e^(j w (2 l + 1))))
   S    = sum of e^(j 2 θ) over the N windows

With the pseudo-random schedule S behaves like a sum of N random unit vectors.
Its rms is about sqrt(N), so relative to the mean lane power the term is about
2/sqrt(N), 3 % at W = 12, against mismatch terms of 1e-4 that the target asks
for. It changes from update to update and has zero mean.

No estimator built on P and R removes it. The 32 products of an update depend
on the 30 relative gains and delays, on the tone amplitude and frequency and
on the two components of S, 34 unknowns in all. A first-order analysis of the
products shows that two combinations of relative gain and delay change the
products exactly as some change of S, amplitude and frequency does. For most
tones their image lies mainly at the ``-f + k fs/16`` nearest to the tone, the
mirror of the tone about the nearest multiple of fs/32 (0.12 fs for a tone at
0.13 fs, 0.2485 fs for 0.2515 fs). This gives two bounds:

* An estimator that cancels the window-phase term, as the forms ``2 cos(w)
  R[l] - (P[l] + P[l+1])`` and ``2 cos(w) P[l] - (R[l-1] + R[l])`` do when
  used together, cancels the two combinations as well and never learns them.
  The image of the initial mismatch in them stays. The LS cancel reference of
  *Candidates* shows its size for the mismatch of the study: -55 to -72 dBFS,
  depending on the tone.
* An estimator that learns the two combinations can only learn them through
  the mean of S over the updates. The table below gives the image that this
  mean leaves in an exact inverse of the statistics (``blind_response`` and
  ``tone_bound`` of the study script), once for the window phases of the run
  with equal weight on all 40 updates (ideal averaging), and once as the
  median over random window phases. At W = 12 the median is about -61 dBFS,
  and every 6 dB lower needs four times as many windows in total. The gear
  schedule 1, 7, 4 averages about as well as 23 equal updates, which costs
  another 2 dB or so.

For band noise the products carry sampling noise of their own. We took every
window as an independent Gaussian vector of seventeen samples with the
autocorrelation of the noise band, and the Fisher information of the 32
products over 40 × 4096 windows then gives the smallest covariance of the lane
gains and delays that any unbiased estimator can reach. Its image figure is
-61.8 dBFS, 2.3 dB below what the chosen loops reach.

.. list-table:: Estimation bound of the image spur after 40 updates (dBFS)
   :header-rows: 1

   * - Case
     - Bound, this run
     - Bound, random window phases
     - rms of S over sqrt(N)
     - Chosen, 31..40 mean
   * - noise
     - -61.8
     - n/a
     - n/a
     - -59.5
   * - t0.02
     - -63.1
     - -56.9
     - 0.96
     - -70.9
   * - t0.05
     - -61.2
     - -61.4
     - 0.98
     - -63.2
   * - t0.10
     - -67.7
     - -61.3
     - 1.00
     - -62.8
   * - t0.13
     - -61.5
     - -61.1
     - 0.98
     - -74.0
   * - t0.25+
     - -60.1
     - -60.8
     - 0.96
     - -59.2
   * - t0.25-
     - -63.1
     - -60.8
     - 0.92
     - -56.8
   * - t3fs/32
     - -93.3
     - -60.8
     - 0.25
     - -69.6
   * - t5fs/32
     - -93.3
     - -60.8
     - 0.25
     - -72.1
   * - t0.31
     - -60.9
     - -60.8
     - 1.05
     - -59.4
   * - t0.40
     - -57.5
     - -61.3
     - 1.04
     - -55.6
   * - fs/16+101kHz
     - -65.0
     - -60.8
     - 0.24
     - -71.0
   * - -0.6 dBFS
     - -61.1
     - -60.7
     - 0.98
     - -72.4
   * - skew step
     - -67.7
     - -61.3
     - 1.00
     - -62.9
   * - TDD+AGC
     - -57.7
     - -61.1
     - 0.95
     - -57.2
   * - t0.13 W=14
     - -61.3
     - -67.1
     - 1.10
     - -63.6
   * - t0.40 W=14
     - -70.7
     - -67.3
     - 0.95
     - -68.3
   * - clip+DC
     - -62.5
     - -62.1
     - 0.98
     - -72.7

Only at 0.05 fs does one of the bounds reach the target, and only because
the hidden image of the initial mismatch happens to be small there. The
chosen figures scatter around the better of the two bounds, from 9 dB above
it (0.05 fs) to 6 dB below it (0.13 fs), as a gear-weighted rather than equal
average of the same term would. No estimator on these statistics meets -72
dBFS at W = 12 within 40 updates except by a fortunate mismatch or
window-phase sequence. The tones 1.4e-5 fs from 3 fs/32
and 5 fs/32 differ: their window phase turns
steadily, the rms of S is only a quarter of sqrt(N) and its mean over 40
updates nearly vanishes, and the loops reach -69.6 and -72.1 dBFS, limited by
the gear weighting (the least-squares reference reaches -74.2 and -76.3 dBFS).

Exactly on an odd multiple of fs/32 every window has the same phase, the
magnitude of S equals N and the term is as large as the signal. The hidden
image then lies on the tone itself and would cost nothing, but each lane sees
one value, the products carry no more than sixteen numbers (``R[l]^2 = P[l]
P[l+1]``) and first-order estimators fail. Without the spread test the chosen
loops and the LS cancel reference both drove the gains to their limits
(*Corner cases*). From the phase drift over one accumulation of about 195,000
words we estimate that the spread test fires for tones within about 2e-7 fs
(about 1 kHz at 5.76 GS/s) of a multiple of fs/32.

We also examined a route that would make S observable, and did not take it.
Products of the window's second lane-0 sample (lane 0 of word n+1) with the
lanes of word n, formed on two product sets that alternate from window to
window, see the window phase from a second angle. With sums shared between
the sets, every subset of windows brings its own window-phase sum and S
stays hidden. Only separate sums for each set make it solvable, 64 sums
against 36 unknowns, and those fill both lane RAM macros. The extra
products also fade at every multiple of fs/32, where the two angles
coincide, and the estimate of S depends on the tone frequency. Any error
of the frequency estimate is multiplied by sixteen in that estimate,
because the second sample lies sixteen samples after the first.

Candidates
~~~~~~~~~~

Five statistic pairs (skew / gain), two double-precision references and two
other gear schedules were run on the same stimulus:

* plain / plain: ``R[l] - SR/16`` for skew, ``P[l] - SP/16`` for gain;
* gaincomp / plain: the chosen pair;
* cancel / plain: the tone-cancelling skew form ``2 R-bar R[l] - P-bar (P[l] +
  P[l+1])`` on the fifteen pairs inside the word, with its mean over the
  fifteen pairs removed;
* gaincomp / annih: the chosen skew form with the tone-cancelling gain form
  ``2 R-bar P[l] - P-bar (R[l-1] + R[l])`` at lanes 1 to 15 (R[15] reaching
  lane 0 of word n+1), whose second difference across the lanes is undone by
  two prefix sums, falling back to the plain form for ``|R-bar| < P-bar/8``;
* cancel / annih: both tone-cancelling forms, each driving its own loop;
* LS full: the exact first-order inverse of the 32 products of a tone, with
  amplitude and frequency as nuisance parameters, scaled to unit loop gain;
* LS cancel: the same with the two components of S as further nuisance
  parameters, the best any estimator that cancels the window-phase term can
  do;
* gear 2-5/8 all: 2, 5, 8 and STEP_MAX 256 for all loops;
* gear 1-6/5 all: 1, 6, 5 and STEP_MAX 1024 for all loops.

The least-squares references are not run on band noise.

.. list-table:: Image spur (dBFS) per candidate: n = 10 / n = 20 / mean of updates 31 to 40
   :header-rows: 1

   * - Case
     - plain/plain
     - gaincomp/plain
     - cancel/plain
     - gaincomp/annih
     - cancel/annih
     - LS full
     - LS cancel
     - gear 2-5/8 all
     - gear 1-6/5 all
     - chosen
   * - noise
     - -54.1 / -58.3 / -60.2
     - -55.1 / -57.6 / -59.5
     - -51.2 / -48.6 / -52.8
     - -45.9 / -46.0 / -45.3
     - -40.5 / -38.0 / -37.8
     - n/a
     - n/a
     - -56.7 / -58.0 / -60.9
     - -54.4 / -56.4 / -60.0
     - -55.1 / -57.6 / -59.5
   * - t0.02
     - -56.5 / -73.6 / -66.8
     - -57.5 / -71.8 / -70.9
     - -55.9 / -66.7 / -69.5
     - -50.2 / -72.4 / -68.7
     - -48.6 / -60.4 / -59.7
     - -58.1 / -69.0 / -70.8
     - -65.6 / -68.0 / -68.3
     - -59.1 / -63.5 / -61.8
     - -56.4 / -65.6 / -64.4
     - -57.5 / -71.8 / -70.9
   * - t0.05
     - -59.2 / -60.6 / -58.3
     - -57.4 / -60.2 / -63.2
     - -57.1 / -58.7 / -60.0
     - -61.5 / -51.0 / -54.2
     - -48.4 / -44.2 / -44.7
     - -57.7 / -60.2 / -61.4
     - -69.7 / -71.4 / -72.0
     - -58.9 / -60.5 / -63.4
     - -55.8 / -58.8 / -62.2
     - -57.4 / -60.2 / -63.2
   * - t0.10
     - -58.2 / -60.9 / -59.2
     - -66.3 / -65.0 / -62.8
     - -59.4 / -63.9 / -64.7
     - -58.9 / -61.2 / -62.8
     - -37.9 / -38.0 / -38.0
     - -63.9 / -65.7 / -66.3
     - -59.0 / -60.9 / -61.9
     - -64.3 / -60.6 / -60.1
     - -56.7 / -62.9 / -60.5
     - -66.3 / -65.0 / -62.8
   * - t0.13
     - -55.3 / -60.2 / -60.8
     - -53.4 / -66.0 / -74.0
     - -55.0 / -64.4 / -66.3
     - -47.5 / -66.3 / -70.3
     - -34.5 / -34.6 / -34.6
     - -58.0 / -65.9 / -70.6
     - -63.6 / -69.3 / -68.3
     - -56.6 / -61.5 / -59.6
     - -53.3 / -61.6 / -60.1
     - -53.4 / -66.0 / -74.0
   * - t0.25+
     - -56.9 / -56.9 / -59.0
     - -56.9 / -56.9 / -59.2
     - -49.8 / -49.9 / -51.1
     - -56.9 / -56.9 / -59.2
     - -49.8 / -49.9 / -51.1
     - -54.9 / -56.0 / -57.6
     - -53.2 / -54.2 / -55.0
     - -57.1 / -54.0 / -61.4
     - -75.3 / -54.6 / -60.9
     - -56.9 / -56.9 / -59.2
   * - t0.25-
     - -59.6 / -57.5 / -57.9
     - -60.2 / -55.9 / -56.8
     - -48.0 / -43.2 / -43.2
     - -60.2 / -55.9 / -56.8
     - -48.0 / -43.2 / -43.2
     - -64.9 / -55.9 / -56.8
     - -68.5 / -57.0 / -57.6
     - -60.2 / -52.5 / -57.3
     - -50.7 / -50.4 / -54.5
     - -60.2 / -55.9 / -56.8
   * - t3fs/32
     - -61.5 / -64.2 / -64.7
     - -70.7 / -69.9 / -69.6
     - -68.0 / -74.6 / -73.8
     - -68.4 / -73.2 / -74.8
     - -40.0 / -39.6 / -39.4
     - -68.7 / -75.8 / -74.2
     - -66.6 / -66.6 / -66.7
     - -69.7 / -71.8 / -72.6
     - -71.1 / -71.0 / -73.0
     - -70.7 / -69.9 / -69.6
   * - t5fs/32
     - -63.2 / -66.7 / -67.5
     - -69.0 / -73.0 / -72.1
     - -66.5 / -72.1 / -73.6
     - -65.8 / -75.0 / -76.6
     - -33.3 / -33.2 / -33.2
     - -66.9 / -79.1 / -76.3
     - -59.8 / -65.1 / -66.2
     - -66.4 / -75.7 / -73.6
     - -71.6 / -72.6 / -73.8
     - -69.0 / -73.0 / -72.1
   * - t0.31
     - -52.0 / -57.5 / -59.5
     - -48.7 / -57.2 / -59.4
     - -51.8 / -53.6 / -54.1
     - -50.9 / -55.2 / -56.3
     - -31.5 / -31.4 / -31.3
     - -49.6 / -56.3 / -57.8
     - -51.6 / -55.9 / -56.8
     - -51.0 / -57.0 / -63.9
     - -50.0 / -55.2 / -61.6
     - -48.7 / -57.2 / -59.4
   * - t0.40
     - -44.7 / -51.6 / -52.1
     - -47.8 / -55.2 / -55.6
     - -51.1 / -57.0 / -57.2
     - -52.6 / -53.0 / -53.1
     - -30.7 / -30.6 / -30.5
     - -47.9 / -55.0 / -55.5
     - -51.1 / -55.3 / -55.5
     - -48.7 / -58.9 / -58.5
     - -49.2 / -58.0 / -58.0
     - -47.8 / -55.2 / -55.6

.. list-table:: Offset spur (dBFS) per candidate: n = 10 / n = 20 / mean of updates 31 to 40
   :header-rows: 1

   * - Case
     - plain/plain
     - gaincomp/plain
     - cancel/plain
     - gaincomp/annih
     - cancel/annih
     - LS full
     - LS cancel
     - gear 2-5/8 all
     - gear 1-6/5 all
     - chosen
   * - noise
     - -70.7 / -69.6 / -72.5
     - -70.7 / -69.6 / -72.5
     - -70.7 / -69.5 / -72.5
     - -68.6 / -70.0 / -73.1
     - -70.3 / -70.8 / -74.0
     - n/a
     - n/a
     - -66.2 / -70.2 / -77.2
     - -72.3 / -70.9 / -74.6
     - -70.7 / -69.6 / -72.5
   * - t0.02
     - -99.4 / -100.2 / -98.9
     - -98.5 / -99.0 / -98.4
     - -99.2 / -99.7 / -98.0
     - -103.8 / -95.8 / -97.1
     - -103.4 / -96.7 / -96.9
     - -99.4 / -100.0 / -99.0
     - -101.6 / -102.3 / -102.7
     - -67.8 / -82.3 / -89.8
     - -104.8 / -98.6 / -100.1
     - -98.5 / -99.0 / -98.4
   * - t0.05
     - -99.3 / -101.6 / -99.6
     - -100.6 / -100.0 / -98.4
     - -98.2 / -99.6 / -98.8
     - -101.1 / -96.3 / -98.8
     - -99.3 / -92.7 / -95.6
     - -97.1 / -100.6 / -101.0
     - -102.1 / -101.9 / -102.3
     - -68.0 / -81.8 / -89.2
     - -96.0 / -103.5 / -100.7
     - -100.6 / -100.0 / -98.4
   * - t0.10
     - -94.5 / -98.4 / -97.1
     - -94.7 / -100.7 / -97.9
     - -94.2 / -97.7 / -96.3
     - -93.1 / -97.0 / -95.0
     - -100.2 / -97.1 / -97.4
     - -95.2 / -98.5 / -98.7
     - -98.5 / -100.7 / -101.7
     - -67.7 / -81.7 / -88.2
     - -93.7 / -100.3 / -97.0
     - -94.7 / -100.7 / -97.9
   * - t0.13
     - -94.5 / -100.3 / -98.7
     - -94.5 / -99.5 / -98.5
     - -94.5 / -100.6 / -98.7
     - -90.6 / -90.9 / -91.6
     - -88.4 / -96.5 / -96.8
     - -98.7 / -98.5 / -98.0
     - -98.6 / -98.5 / -98.1
     - -67.7 / -81.4 / -89.2
     - -94.8 / -99.9 / -97.9
     - -94.5 / -99.5 / -98.5
   * - t0.25+
     - -100.3 / -102.3 / -95.4
     - -102.0 / -100.5 / -95.9
     - -102.3 / -100.2 / -95.6
     - -102.0 / -100.5 / -95.9
     - -102.3 / -100.2 / -95.6
     - -98.4 / -100.3 / -96.5
     - -97.9 / -100.7 / -95.8
     - -67.8 / -81.8 / -88.9
     - -93.8 / -93.2 / -96.7
     - -102.0 / -100.5 / -95.9
   * - t0.25-
     - -96.4 / -98.8 / -98.0
     - -97.3 / -99.0 / -98.4
     - -97.0 / -99.1 / -97.7
     - -97.3 / -99.0 / -98.4
     - -97.0 / -99.1 / -97.7
     - -96.7 / -97.9 / -97.2
     - -97.9 / -97.7 / -97.9
     - -67.9 / -81.7 / -88.0
     - -92.3 / -98.1 / -97.8
     - -97.3 / -99.0 / -98.4
   * - t3fs/32
     - -102.3 / -100.1 / -99.9
     - -104.2 / -103.3 / -101.5
     - -98.7 / -103.3 / -102.2
     - -100.9 / -102.7 / -100.1
     - -93.9 / -93.9 / -94.5
     - -102.6 / -101.2 / -99.3
     - -99.7 / -103.4 / -102.0
     - -67.8 / -82.0 / -89.6
     - -101.7 / -101.7 / -99.8
     - -104.2 / -103.3 / -101.5
   * - t5fs/32
     - -103.7 / -104.5 / -102.5
     - -102.0 / -106.1 / -102.0
     - -104.3 / -103.8 / -100.9
     - -101.7 / -104.6 / -102.5
     - -97.4 / -101.0 / -99.2
     - -101.6 / -105.2 / -102.2
     - -102.0 / -101.8 / -102.9
     - -67.9 / -81.8 / -89.6
     - -107.2 / -104.2 / -100.7
     - -102.0 / -106.1 / -102.0
   * - t0.31
     - -98.6 / -96.5 / -95.2
     - -97.1 / -96.5 / -95.4
     - -98.6 / -97.3 / -95.7
     - -90.5 / -89.9 / -91.0
     - -90.2 / -91.9 / -91.0
     - -98.8 / -98.8 / -96.9
     - -98.7 / -101.0 / -97.4
     - -67.8 / -81.7 / -89.2
     - -96.4 / -94.6 / -94.9
     - -97.1 / -96.5 / -95.4
   * - t0.40
     - -92.9 / -96.8 / -96.6
     - -92.8 / -98.1 / -96.5
     - -92.8 / -97.2 / -96.5
     - -87.1 / -97.3 / -96.5
     - -90.3 / -97.6 / -95.9
     - -94.5 / -101.0 / -100.7
     - -96.5 / -102.0 / -100.7
     - -67.8 / -81.6 / -88.5
     - -99.2 / -97.9 / -97.5
     - -92.8 / -98.1 / -96.5

LS full does no better than the chosen pair. It lies within the scatter of
the chosen figures at every tone, which confirms that the chosen statistics
already lose nothing that an exact inverse would keep. LS cancel stays at the
hidden image of the initial mismatch from about update 20 on; it is better
than the chosen pair at 0.05 fs, where that image happens to be small, and
worse at most other tones.

The tone-cancelling forms used together (cancel / annih) drove the skew loop
to its range limit at every tone from 0.05 fs upwards and for noise, and the
gain loop as well at most of them. Each form on its own reads the other loop's
parameter: the skew form reads the sum of neighbouring gains with weight
sin²w, and the gain form reads the central difference of the delays with
weight w sin w. With both loops on these forms, a first-order analysis per
spatial frequency k of the lane pattern gives the loop eigenvalues ``1 ±
tan(w) / tan(π k / 16)``, so the pair is stable for every k only below fs/32.
A joint solution avoids that, but the two-by-two system it solves per spatial
frequency is singular at the hidden combinations above and badly conditioned
near them, and its best case is the LS cancel reference. A blend of the plain
and the tone-cancelling forms, weighted by a measured tone likeness, would
learn the hidden image at a reduced rate and so trade its initial error
against the averaged window-phase term. It would land between the two bounds,
and we did not run it.

Each tone-cancelling form alone behaves as before. The skew form with the
plain gain loop gains at 0.10 and 0.40 fs and near 3 fs/32 and 5 fs/32, loses
for noise, and fails near fs/4, where it reads residual gain as skew with a
weight of tan w / w. The gain form with the chosen skew loop gains near 3
fs/32 and 5 fs/32 and loses for noise and at 0.05 fs. Neither is better than
the chosen pair over the band.

The gear schedules lie within the scatter of each other on images. The 2-5/8
schedule (with STEP_MAX 256) spends six updates at the offset step clamp and
ends 6 to 13 dB worse on tone offsets. For the noise offset it is better
(-77.2 against -72.5 dBFS), because its slow early gears leave less noise
behind. We chose the faster pull-in.

Corner cases
~~~~~~~~~~~~

.. list-table:: Corner cases after 40 updates
   :header-rows: 1

   * - Case
     - Variant
     - Reasons of the last update (offset, gain, skew)
     - Image (dBFS)
     - Offset (dBFS)
     - Learned updates
   * - on 3fs/16
     - chosen
     - offset tone, spread, spread
     - -41.1
     - -42.1
     - 0, 0, 0
   * - 0.49 fs
     - chosen
     - learned, learned, near fs/2
     - -46.6
     - -102.1
     - 40, 40, 0
   * - fs/2 48 LSB
     - chosen
     - offset tone, spread, spread
     - -66.9
     - -42.1
     - 0, 0, 0
   * - 5fs/32
     - chosen
     - learned, spread, spread
     - -39.7
     - -84.1
     - 40, 0, 0
   * - 5fs/32
     - no spread test
     - learned, learned, learned
     - -34.2
     - -80.6
     - 40, 40, 40
   * - 5fs/32
     - LS cancel, no spread test
     - learned, learned, learned
     - -34.2
     - -82.0
     - 40, 40, 40
   * - fs/16+101kHz
     - chosen
     - offset tone, learned, learned
     - -71.1
     - -42.0
     - 0, 40, 40
   * - fs/16+101kHz
     - no concentration test
     - learned, learned, learned
     - -68.1
     - -56.2
     - 31, 40, 40
   * - fs/16+101kHz preload
     - chosen
     - offset tone, learned, learned
     - -74.2
     - -77.6
     - 64, 104, 104
   * - fs/16+101kHz preload
     - no concentration test
     - learned, learned, learned
     - -74.0
     - -61.2
     - 95, 104, 104
   * - -0.6 dBFS
     - chosen
     - learned, learned, learned
     - -73.0
     - -97.9
     - 40, 40, 40
   * - -0.6 dBFS
     - discard at level
     - learned, spread, spread
     - -42.8
     - -85.2
     - 40, 1, 1
   * - skew step
     - chosen
     - learned, learned, learned
     - -65.0
     - -97.4
     - 40, 40, 40
   * - skew step
     - offset step mean >> 4
     - learned, learned, learned
     - -65.1
     - -105.2
     - 40, 40, 40
   * - TDD+AGC
     - chosen
     - learned, learned, learned
     - -57.2
     - -93.8
     - 40, 40, 40
   * - TDD+AGC
     - global gear
     - learned, learned, learned
     - -57.2
     - -93.8
     - 40, 40, 40
   * - t0.13 W=14
     - chosen
     - learned, learned, learned
     - -64.0
     - -85.9
     - 40, 40, 40
   * - t0.40 W=14
     - chosen
     - learned, learned, learned
     - -68.5
     - -86.0
     - 40, 40, 40
   * - clip+DC
     - chosen
     - learned, learned, learned
     - -74.1
     - -80.9
     - 40, 40, 40
   * - clip+DC
     - global gear
     - learned, learned, learned
     - -74.1
     - -80.9
     - 40, 40, 40

The freezes act as intended. A tone on 3 fs/16 freezes the offset loop on the
offset test and the gain and skew loops on the spread test, so nothing is
learned and the spurs stay at the level of the initial mismatch. At 0.49 fs
the skew loop is frozen (near fs/2) while offset and gain learn, and the
image stays at -46.6 dBFS from the unlearned skew. The fs/2 tone of 48 LSB
trips the offset test, and the spread test holds gain and skew, because the
lane offsets are comparable with the tone. A tone exactly on 5 fs/32 freezes
gain and skew on the spread test while the offset loop learns, and the image
stays at -39.7 dBFS. Without the spread test the chosen loops and the LS
cancel reference drive the gains to their limits there (see *Window-phase
limit*), so the spread test stays. The TDD+AGC case ends 17 dB worse than
t0.13 (-57.2 against -74.0 dBFS), which its own bound explains: the gaps and
drops change the window phases, and the bound of this run is -57.7 dBFS. The
-0.6 dBFS and clip+DC cases, also at 0.13 fs, lie close to t0.13.

.. list-table:: Rules for known failure cases
   :header-rows: 1
   :widths: 6 30 64

   * - Case
     - Rule
     - Evidence
   * - 1
     - The coefficient vector is made to sum to exactly zero after every
       update (*Steps and commit*)
     - With the zero-sum step formed by mean subtraction alone, the common
       offset drifted by 21.1 offset LSB in 40 updates (skew step case),
       about 0.53 LSB per update; at about 1,850 updates per second it would
       reach the clamp in about 4 s. With the rule it stays at zero.
   * - 2
     - Concentration test with CONC_SHIFT (*Update tests*)
     - 101 kHz above fs/16, the test holds the offset loop in every update.
       From calibrated coefficients the offset spur stays at -77.6 dBFS
       (the accuracy of the preload) while without the test the loop learns
       the beat pattern and reaches -61.2 dBFS. From zero coefficients
       nothing can be learned and the spur stays at -42.0 dBFS, against -56.2
       dBFS of false learning without the test. Neither main tones nor noise
       tripped the test.
   * - 3
     - The window samples saturate at the level and no window is discarded
       (*Level saturation*)
     - With a tone at -0.6 dBFS, discarding windows that reach the level
       froze gain and skew on the spread test after one update and left the
       image at -42.8 dBFS. Saturation reached -73.0 dBFS.
   * - 4
     - The chosen skew statistic uses only the fifteen pairs inside a word,
       and the gain statistic uses only the lane powers, so the unsquared
       sample v[16] enters only through R[15] in SR and the tests
       (*Window products*, *Skew loop*)
     - The fifteen differences within a word fix the sixteen delays up to
       their mean, which the loop holds at zero anyway.
   * - 5
     - One gear count per loop, advanced only by learned updates and set to
       the final gear after a successful RESTORE (*Gear schedule*)
     - With the chosen defaults no studied case froze a loop while the
       others learned, so TDD+AGC and clip+DC give identical results with
       one gear count per loop and with a shared one. The rule stands on
       its reason: a loop that was frozen must not resume in a slow gear
       with an unlearned error.
   * - 6
     - The spread test freezes gain and skew for a window phase held near a
       multiple of fs/32, odd multiples included (*Update tests*)
     - Exactly on 5 fs/32, without the test, the chosen loops and the LS
       cancel reference drove the gains to their limits. Away from the
       multiples the test never fired on a main tone or on noise.

.. list-table:: First-order theory against the FFT of the corrected output (dBFS, after update 40)
   :header-rows: 1

   * - Case
     - Image, theory
     - Image, FFT
     - Offset, theory
     - Offset, FFT
   * - t0.02
     - -68.3
     - -68.4
     - -99.2
     - -98.7
   * - t0.05
     - -63.6
     - -63.6
     - -98.6
     - -98.6
   * - t0.10
     - -65.0
     - -65.0
     - -97.4
     - -97.3
   * - t0.13
     - -75.4
     - -75.4
     - -98.5
     - -98.4
   * - t0.25+
     - -59.8
     - -59.8
     - -95.5
     - -95.3
   * - t0.25-
     - -57.6
     - -57.6
     - -97.4
     - -97.4
   * - t3fs/32
     - -69.9
     - -69.9
     - -102.1
     - -101.7
   * - t5fs/32
     - -72.3
     - -72.3
     - -101.0
     - -100.5
   * - t0.31
     - -59.4
     - -59.5
     - -95.2
     - -95.5
   * - t0.40
     - -55.4
     - -55.4
     - -97.1
     - -97.2
   * - on 3fs/16
     - -41.1
     - -41.1
     - -42.1
     - -42.1
   * - 0.49 fs
     - -46.6
     - -46.6
     - -102.1
     - -100.9
   * - fs/2 48 LSB
     - -66.9
     - -72.4
     - -42.1
     - -42.1
   * - 5fs/32
     - -39.7
     - -41.1
     - -84.1
     - -83.2
   * - fs/16+101kHz
     - -71.1
     - -71.1
     - -42.0
     - -42.0
   * - fs/16+101kHz preload
     - -74.2
     - -74.2
     - -77.6
     - -77.6
   * - -0.6 dBFS
     - -73.0
     - -73.2
     - -97.9
     - -97.9
   * - skew step
     - -65.0
     - -65.0
     - -97.4
     - -97.8
   * - TDD+AGC
     - -57.2
     - -57.2
     - -93.8
     - -93.7
   * - t0.13 W=14
     - -64.0
     - -64.0
     - -85.9
     - -85.8
   * - t0.40 W=14
     - -68.5
     - -68.2
     - -86.0
     - -86.0
   * - clip+DC
     - -74.1
     - -74.1
     - -80.9
     - -80.9

The FFT of the bit-exact corrected output agrees with the first-order
figures to within 0.1 dB for every image figure of the main tones and to
within about 1 dB for offset spurs, which lie near -100 dBFS. The fs/2 and 5
fs/32 cases differ more, because the FFT needs a coherent tone, which moves
them off the exact frequencies on which images and tone coincide.

Monitor defaults
~~~~~~~~~~~~~~~~

In the last ten updates of the main cases the largest offset step was 1 (8 for
noise), the largest gain step 3 to 15 (27 for noise) and the largest skew step
8 to 98 from 0.10 fs upwards, 371 at 0.05 fs and the clamp (1024) at 0.02 fs,
where the skew loop sees the window-phase term with little sensitivity but its
error costs little image. With CONV_THRESHOLD 64 and CONV_COUNT 4 the offset
and gain loops report CONVERGED in every main case, and the skew loop from
0.13 fs upwards; it does not report it at 0.02 to 0.10 fs or for noise. In the
first updates every loop steps at its clamp, so a DIV_THRESHOLD below STEP_MAX
would report a divergence during normal pull-in; the chosen 1024 leaves
DIVERGED to a coefficient held at its range limit.

Update arithmetic
~~~~~~~~~~~~~~~~~

The figures above were measured with the full-width update arithmetic of the
earlier loop engine (44-bit sums, 25-bit mantissas of SP and SR, errors of up
to 24 bits). The study also implements the word-serial arithmetic of this
document, on its own statistics, and we ran both on the same stimuli, seeds
and defaults: the ten main tones and the noise case, 40 updates at W = 12.

.. code-block:: text

   make study STUDY_OPTIONS="--arith both --jobs 3"

``--arith`` takes ``old``, ``new`` or ``both``, and ``--cases`` limits the run
to the named cases. With ``both`` the study runs the chosen algorithm in the
old and the new arithmetic, and the old one a third time with the dither
LFSR seeded with 0x1234 instead of 0xACE1. The third run changes nothing but
the rounding dither, so its difference from the first (the "Second seed"
columns) shows how far a figure moves with the noise of the loop alone. The
run takes about 11 minutes and writes the tables below to
``comparison.rst`` in its output folder. The run also takes the skew step
case and a fourth configuration, the old arithmetic with the full-width
engine's commit cycle, which *Engine timing and the window phases* uses. The
tables below were measured before the study had these and the engine's
timing (*Study*).

.. list-table:: Old and new update arithmetic, after update 40 (dBFS)
   :header-rows: 1

   * - Case
     - Image, old
     - Image, new
     - Difference
     - Second seed
     - Offset, old
     - Offset, new
     - Difference
     - Second seed
   * - noise
     - -60.0
     - -60.0
     - +0.0
     - +0.1
     - -73.1
     - -73.1
     - +0.0
     - +0.1
   * - t0.02
     - -68.3
     - -69.1
     - -0.8
     - -0.1
     - -103.5
     - -102.4
     - +1.1
     - -1.2
   * - t0.05
     - -63.9
     - -63.6
     - +0.3
     - +0.1
     - -105.6
     - -109.6
     - -4.0
     - -1.0
   * - t0.10
     - -65.2
     - -65.1
     - +0.1
     - -0.0
     - -102.5
     - -100.3
     - +2.2
     - -3.3
   * - t0.13
     - -74.6
     - -74.5
     - +0.0
     - -0.4
     - -103.3
     - -102.7
     - +0.6
     - -0.6
   * - t0.25+
     - -59.9
     - -59.9
     - -0.0
     - +0.0
     - -99.6
     - -98.3
     - +1.3
     - +4.9
   * - t0.25-
     - -57.7
     - -57.7
     - +0.0
     - -0.0
     - -100.4
     - -103.3
     - -2.8
     - +2.2
   * - t3fs/32
     - -70.5
     - -70.4
     - +0.1
     - -0.0
     - -107.7
     - -104.1
     - +3.7
     - +1.2
   * - t5fs/32
     - -72.6
     - -72.6
     - +0.1
     - -0.0
     - -101.9
     - -105.1
     - -3.2
     - -5.1
   * - t0.31
     - -59.6
     - -59.6
     - +0.0
     - -0.0
     - -101.5
     - -99.7
     - +1.8
     - -3.7
   * - t0.40
     - -55.4
     - -55.4
     - -0.0
     - -0.0
     - -103.1
     - -106.1
     - -3.0
     - -2.3

.. list-table:: Old and new update arithmetic, mean of updates 31 to 40 (dBFS)
   :header-rows: 1

   * - Case
     - Image, old
     - Image, new
     - Difference
     - Second seed
     - Offset, old
     - Offset, new
     - Difference
     - Second seed
   * - noise
     - -59.5
     - -59.5
     - +0.0
     - +0.0
     - -72.5
     - -72.5
     - +0.0
     - +0.1
   * - t0.02
     - -71.0
     - -71.4
     - -0.4
     - +0.1
     - -102.6
     - -102.5
     - +0.1
     - -0.8
   * - t0.05
     - -63.5
     - -63.1
     - +0.4
     - +0.0
     - -103.9
     - -107.9
     - -4.0
     - -0.8
   * - t0.10
     - -62.9
     - -62.9
     - +0.0
     - +0.0
     - -100.3
     - -101.3
     - -1.0
     - -4.8
   * - t0.13
     - -73.5
     - -73.6
     - -0.1
     - -0.2
     - -103.1
     - -102.5
     - +0.6
     - -0.9
   * - t0.25+
     - -59.3
     - -59.3
     - -0.0
     - -0.0
     - -99.3
     - -99.9
     - -0.6
     - +3.9
   * - t0.25-
     - -56.9
     - -56.9
     - -0.0
     - -0.0
     - -99.5
     - -100.1
     - -0.6
     - +1.3
   * - t3fs/32
     - -70.2
     - -70.1
     - +0.1
     - +0.2
     - -106.9
     - -104.5
     - +2.4
     - +1.8
   * - t5fs/32
     - -72.4
     - -72.4
     - -0.0
     - +0.0
     - -103.0
     - -105.3
     - -2.3
     - -4.0
   * - t0.31
     - -59.5
     - -59.5
     - -0.0
     - -0.0
     - -101.2
     - -99.3
     - +1.9
     - -1.9
   * - t0.40
     - -55.6
     - -55.6
     - -0.0
     - -0.0
     - -101.6
     - -102.6
     - -0.9
     - -2.2

No image figure of the new arithmetic is more than 0.4 dB worse than the old
one, after update 40 or over updates 31 to 40, and both figures of the noise
case are unchanged. The offset figures of the tones, all between -98 and
-110 dBFS, get up to 3.7 dB worse after update 40 (t3fs/32) and up to 2.4 dB
worse over updates 31 to 40, and up to 4.0 dB better in other cases. Five
tones are more than 1 dB worse after update 40, which misses the acceptance
rule of the comparison (no figure more than 1 dB worse). We keep the
arithmetic for these figures for three reasons:

* The second dither seed moves the same figures by -5.1 to +4.9 dB with the
  old arithmetic. At about -100 dBFS the residual offset is about one
  coefficient LSB (1/64 LSB), and each update's rounding decides it.
* The offset loop loses no resolution worth mentioning. The floor of
  ``M >> f`` moves n[l] by at most ``16 / 2^(lead(C) - 1 - f)`` offset LSB,
  a quarter of an offset LSB during pull-in and about 1/1000 of one or less
  once the offsets have converged.
* With every width of the study's word-serial form raised (24-bit
  mantissas, 22-bit operands, ten guard bits and 29-bit words) the offset
  figures moved by similar amounts, so no wider word brings them back.

The offset target of -85 dBFS is met by every tone with 13 dB or more to
spare in both arithmetics.

The widths are attributes of the study's word-serial form (its WordStats
class), and the trials below are study runs with them changed. The first
run of this comparison had a 20-bit prefix chain in the skew loop. It lost
3.4 dB of image at 0.05 fs and 1.3 dB at 0.02 fs after update 40, and 2.6
and 3.6 dB over updates 31 to 40. Raising the mantissas to 20 bits (with
25-bit words) recovered both, 18-bit multiplier operands recovered neither,
and eight guard bits only 0.02 fs. The mantissas were not the cause, because
the wider words had also widened the prefix chain, which saturates at these
frequencies (*Skew loop*). The two-word chain with 15-bit mantissas recovers
the image to the figures above, and it is the only change against the first
form of the word-serial arithmetic. Rounding dp and dr to nearest instead of
down removes a small ramp that the floors put into the skew errors while
``d >= 1``. It left every image figure unchanged, so the arithmetic keeps
the floor.

Engine timing and the window phases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the RTL the word-serial engine leaves a worse image than the full-width
engine of the earlier release at 0.10 fs, and in the skew step case on the
same tone, by 5 to 8 dB with each of the mismatch seeds 7, 8 and 9 (``make
sweep``, table below). The study's two arithmetics agree within 0.1 dB on the
same case, so the arithmetic is not the cause. The commit cycle is. The
full-width engine committed in n_last + 1024 and the word-serial engine
commits in n_last + 8192, and the next accumulation starts with the commit.
Every accumulation after the first therefore starts 7,168 words later for
each update before it, and its windows see other tone phases. The capture
schedule and the tone are the same, so the two engines learn from two
different sequences of the window-phase sums S (*Window-phase limit*), and
at this tone the word-serial engine's sequence leaves the larger residual. A
sweep seed draws the tone phase and the mismatch, but a tone phase turns
every S of a run by the same angle, and the harness starts the first
accumulation within a few words for every seed. The three seeds are
therefore one draw of the sequence, which is why the gap shows with each of
them.

With the engine's timing (*Study*) the study reproduces both engines. The
runs below play the sweep's tone, phase, mismatch and first window, with
``make study STUDY_OPTIONS="--arith both --sweep-seed <seed> --first-word
<word> --cases t0.10 'skew step'"`` (word 425 for seeds 7 and 8, 404 for
seed 9, as the harness logs them). The last two rows are the study's own
0.10 fs tone without these options.

.. list-table:: Image after update 40 (dBFS), sweep and study
   :header-rows: 1

   * - Case
     - Sweep, word-serial engine
     - Study, word-serial arithmetic, commit in n_last + 8192
     - Study, full-width arithmetic, commit in n_last + 8192
     - Sweep, full-width engine
     - Study, full-width arithmetic, commit in n_last + 1024
   * - t0.10, seed 7
     - -58.3
     - -58.5
     - -58.5
     - -64.6
     - -64.4
   * - t0.10, seed 8
     - -56.1
     - -56.1
     - -56.2
     - -64.0
     - -64.0
   * - t0.10, seed 9
     - -58.7
     - -58.9
     - -58.9
     - -64.0
     - -63.8
   * - skew step, seed 7
     - -58.3
     - -58.6
     - -58.5
     - -65.9
     - -65.7
   * - skew step, seed 8
     - -56.3
     - -56.4
     - -56.4
     - -63.9
     - -63.9
   * - skew step, seed 9
     - -59.3
     - -59.5
     - -59.5
     - -63.9
     - -63.7
   * - t0.10, study's tone
     - n/a
     - -56.2
     - -56.2
     - n/a
     - -64.1
   * - skew step, study's tone
     - n/a
     - -56.7
     - -56.6
     - n/a
     - -63.5

The two study columns at the word-serial engine's commit agree within 0.1
dB in every row, and the study's figures follow the sweep's within 0.3 dB
for both engines. Most of the gap lies in the gain loop. With seed 7 at 0.10
fs the gain residual alone leaves an image of -63.4 dBFS at the word-serial
engine's commit and -74.1 dBFS at the full-width engine's, the skew residual
alone -65.9 and -67.8 dBFS (the study's report gives both after the last
update). The gain loop takes the window-phase term of the lane powers in
full, while the gain-compensated skew statistic reduces its share (*Skew
loop*).

Moved by whole odd bins of the sweep's record, the tone draws a new sequence
for each engine while the case stays the same (``make study
STUDY_OPTIONS="--arith both --sweep-seed 7 --bin-offset <n> --cases t0.10"``
for n = -14 to 14, with the first candidate at the study's word 1024). This
shows whether the later commit costs image near 0.10 fs in general or only
on the sweep's tone:

.. list-table:: Image after update 40 over 29 tones, the sweep's tone and
   14 odd record bins either side of it (dBFS)
   :header-rows: 1

   * - Figure
     - Word-serial arithmetic, commit in n_last + 8192
     - Full-width arithmetic, commit in n_last + 1024
   * - Power mean
     - -58.2
     - -60.5
   * - Median
     - -58.5
     - -61.3
   * - Range
     - -70.2 to -53.1
     - -69.7 to -54.3
   * - Worse of the two
     - at 22 tones
     - at 7 tones

The differences run from -15.2 to +11.8 dB, with a median of +3.6 dB against
the word-serial engine. The full-width arithmetic at n_last + 8192 stays
within 0.11 dB of the word-serial arithmetic on every one of the 29 tones.

A share of the gap therefore goes with the commit cycle near 0.10 fs and not
with the one draw. We have not found its mechanism. It is not the size of
the window-phase term that the loops average: the gear-weighted mean of S/N
over the 40 updates (the weights a loop of unit gain gives each update on
the gear schedule 1, 7, 4) has the same size at both commit cycles over 201
such tones, an rms of 3.14e-3 at n_last + 8192 and 3.01e-3 at n_last + 1024
(``make study STUDY_OPTIONS="--phase-scan 100 --sweep-seed 7 --cases
t0.10"``). On the sweep's own tone it is 4.94e-3 against 2.99e-3.

The share depends on the tone and goes both ways. The same scan at 0.31 fs
(``--cases t0.31``, n = -5 to 6) favours the word-serial engine's commit. It
is worse at 4 of the 12 tones and better at 8, by -15.4 to +7.4 dB, and the
power means are -62.7 against -57.5 dBFS. On the sweep's own 0.31 fs tone
(n = 0), however, it is 7.4 dB worse (-59.5 against -66.9 dBFS), much as in
the sweep (-59.1 against -67.6). Across the sweep's ten main tones the word-serial
engine is worse at five and better at five.

No change of the arithmetic follows from this. The program takes 8,144
cycles, so the commit cannot return to n_last + 1024. The smallest change
that brings back the full-width engine's windows is to start the next
accumulation in n_last + 1026, while the update still runs, instead of at
the commit. The engine reads the lane RAM in every phase and stores no
statistic (*Pecos-TIADC design description*, Loop engine), so it would then
have to keep at least the 48 mantissas p, r and m (720 flops) from its first
pass, and the first 150 or so windows of every accumulation would be
gathered with the set before the update. The study's last column shows what
the full-width engine's windows give at this tone. They would also bring
back that engine's draws at every other tone, the worse with the better (in
the sweep the word-serial engine is better at the other five main tones, by
2.7 to 13.4 dB), and the scan at 0.31 fs suggests that they would cost
about 5 dB there. We do not propose the change before the same scan has
been run at the other main tones and for other commit cycles.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Target (40 updates, W = 12, default steps, range-edge mismatch)
     - Limit
     - Reached
     - Verdict
   * - Offset spurs, -1 dBFS tones 0.02 to 0.40 fs
     - -85 dBFS
     - -95.4 to -102.0
     - met
   * - Offset spurs, -6 dBFS noise 0.05 to 0.40 fs
     - -85 dBFS
     - -72.5
     - missed by 12.5 dB
   * - Image spurs, -1 dBFS tones 0.02 to 0.40 fs
     - -72 dBFS
     - -55.6 to -74.0
     - missed by up to 16 dB (0.40 fs); met at 0.13 fs and 5 fs/32
   * - Image spurs, -6 dBFS noise 0.05 to 0.40 fs
     - -72 dBFS
     - -59.5
     - missed by 12.5 dB; the estimation bound of the statistics is -61.8 dBFS

The figures are means over updates 31 to 40 of the study, with the
full-width update arithmetic. The word-serial arithmetic makes no image
figure more than 0.4 dB worse and leaves every offset figure of the tones
below -98 dBFS (*Update arithmetic*). The cases 0.25 fs
± 0.6 % and 0.31 fs lie within ±0.5 % fs of 4 fs/16 and 5 fs/16 and are
outside the specified conditions, but we ran and report them with the others.
The image targets are out of reach of the specified statistics at W = 12
within 40 updates (*Window-phase limit*).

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
does not end an AGC hold-off, and a strobe in a cycle in which ``rst_n`` is
low is ignored. The correction of word n reaches into words n-1 and n+1
through the differentiator, so word n is *qualified* when words n-1, n and
n+1 are all good.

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
(16 words of 81 bits) accumulates them per lane:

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

The accumulation ends with its N-th window at word n_last. The loop engine
then reads the lane RAM, computes the three loops in the order below, writes
the 48 shadow coefficients and requests a commit. A frozen loop writes its
active values, so its coefficients are held bit-exactly. The commit request
takes effect in cycle ``a = n_last + 520``, which is the commit cycle of the
*Coefficient bank* section of the interface specification. Offsets and gains
are loaded at the end of cycle a+1, skews at the end of cycle a+4, and output
words from cycle a+7 use the new set. The next accumulation starts in cycle a
(first candidate a+2).

If the snapshot lock is held in cycle a, the commit waits. It takes effect in
the first cycle after RELEASE, and that cycle is a for the timing above. The
loops show REASON 9 while the commit waits.

STATUS.UPDATE_BUSY is high from the cycle after n_last+1 up to and including
cycle a+4. UPDATE_COUNT increments and IRQ_STATUS.UPDATE_DONE is set when the
commit takes effect. WINDOW_COUNT shows the windows of the accumulation in
progress and holds N while the update is busy.

An update always commits, even when all three loops are frozen.
LOG_WINDOWS is taken when an accumulation starts, and every other
configuration field when its update starts, in the cycle after n_last+1.

Sums and mantissas
~~~~~~~~~~~~~~~~~~

.. code-block:: text

   SP = sum of P[l]     44 bits unsigned
   SR = sum of R[l]     45 bits signed
   SM = sum of M[l]     35 bits signed

   E  = max(0, bits(SP) - 25)
   mP = SP >> E                         25 bits unsigned
   mR = sat(SR >>> E, -2^26, 2^26 - 1)  27 bits signed

SP/16 is the mean lane power (P-bar) and SR/16 the mean neighbour product
(R-bar), both summed over N windows. For a tone of angular frequency w
(radians per sample), SR/SP is close to cos w.

Update tests
~~~~~~~~~~~~

The tests below are evaluated once per update on the statistics of that
update. Each loop takes the first reason in the order of the table that
applies to it, and learns only when none applies.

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
     - ``(SP >> (W + 4)) < POWER_FLOOR``
     - gain, skew
     - too little signal
   * - 4
     - offset tone (5)
     - offset test or concentration test, below
     - offset
     - tone on or near k·fs/16
   * - 5
     - spread (6)
     - for some l, ``|16 P[l] - SP| > (SP >> SPREAD_SHIFT)`` or
       ``|16 R[l] - SR| > (SP >> SPREAD_SHIFT)``
     - gain, skew
     - tone near k·fs/32
   * - 6
     - near fs/2 (7)
     - ``((SP + SR) << NYQUIST_SHIFT) < SP``
     - skew
     - cos w close to -1
   * - 7
     - near DC (8)
     - ``((SP - SR) << DC_SHIFT) < SP``
     - skew
     - cos w close to +1

POWER_FLOOR is the mean square of the tap, in (1/2 LSB)^2. The reset value of
4096 corresponds to an rms of 32 LSB. With the chosen NYQUIST_SHIFT of 6 the
skew loop freezes above about 0.472 fs, and with DC_SHIFT of 8 below about
0.014 fs. A DC_SHIFT of 6 would freeze the skew loop up to 0.028 fs, which
takes in the specified band edge at 0.02 fs.

Offset test. The loop's estimate of the offset of lane l, relative to the lane
mean, is ``o[l] + 2 (16 M[l] - SM) / C`` in offset LSB, where o[l] is the
active offset. The test fires when it lies beyond 40 LSB for any lane:

.. code-block:: text

   |C * o[l] + 2 * (16 * M[l] - SM)| > C * 2560

It catches a tone on k·fs/16 (or at fs/2) whose lane pattern leaves the
specified range. The limit sits 8 LSB above the specified ±32 LSB, because a
lane at the range edge reads 32 LSB times its gain correction plus the noise
content of its lane mean. With band noise a limit of 34 LSB froze the offset
loop in 12 of 40 updates.

Concentration test. When J = 1024 blocks were completed:

.. code-block:: text

   V = (BQ >> 10) - (BS >>> 10)^2
   X = (P[0] + P[1] - 2 * R[0]) >> W
   fires when 4 * V > (X >> CONC_SHIFT)

X is the mean square of ``v[0] - v[1]`` over the windows, and 4V the variance
of the 64-word block averages of ``s0 - s1``. A tone within about 0.0008 fs of
k·fs/16 (k = 1..8) puts most of its lane-difference power into the block
averages, while a tone further away or band noise puts a small fraction there
(about 1/64 for white noise). With fewer than 1024 blocks the test does not
fire. It cannot tell a tone exactly on k·fs/16 from a true offset, which is
what the offset test is for, and it also fires for tones below about 0.0005
fs, whose lane difference is itself slow.

Offset loop
~~~~~~~~~~~

.. code-block:: text

   n[l] = (16 * M[l] - SM) >>> (lead(C) - 1)         l = 0..15

n[l] is the offset error of lane l in offset LSB, too large by the factor
``C / 2^lead(C)`` (1 to 2), because the normalisation uses the leading one of
C instead of a divide. When C = 2^18 the normalisation is exact.

Gain loop
~~~~~~~~~

.. code-block:: text

   n[l] = (SP - 16 * P[l]) >>> (lead(SP) - 15)        l = 0..15

A lane whose gain is high by a fraction g has P[l] high by about 2g, so n[l]
is -g in gain LSB (2^-16), again too large by ``SP / 2^lead(SP)``.

Skew loop
~~~~~~~~~

The skew loop uses a gain-compensated pair statistic. For l = 0..14:

.. code-block:: text

   A[l] = mP * R[l]                                  67 bits signed
   B[l] = mR * P[l]                                  68 bits signed (l = 0..15)
   q[l] = 2 * A[l] - B[l] - B[l+1]                   70 bits signed

   p[0]   = 0
   p[l+1] = p[l] + q[l]                              l = 0..14
   pm     = (p[0] + ... + p[15]) >>> 4
   e[l]   = pm - p[l]                                l = 0..15
   n[l]   = e[l] >>> (lead(mP * (mP - mR)) + E - 20)

For a tone, ``R[l] - (SR/SP) (P[l] + P[l+1]) / 2`` depends on the delay
difference of lanes l and l+1 but not on their gains, and the window-phase
noise that swamps the plain form ``R[l] - SR/16`` is reduced by sin²w.
q[l] is that quantity times 2 mP. The prefix sum turns the differences into
lane delays relative to lane 0, and pm removes their mean. The pair (15, 0)
is not needed, since the fifteen differences within a word fix the sixteen
delays up to their mean.

The normaliser ``mP (mP - mR) 2^E`` stands for P-bar (P-bar - R-bar), which
follows the estimator's sensitivity ``w sin w`` within a factor of 0.8 to 2
over the band. The gain of the skew loop is therefore 0.4 to 2 times its gain
at low frequency, including the leading-one factor. The near-DC test keeps
``mP - mR`` positive whenever the loop learns.

The products A and B and ``mP (mP - mR)`` are formed by the shared multiplier
in 13-bit limbs, about 20 multiplier cycles per lane. The engine borrows the
multiplier while capture is stopped, and it must finish the whole update,
shadow writes included, within the fixed commit delay below.

Steps and commit
~~~~~~~~~~~~~~~~

Every loop that learns turns its errors n[l] into steps and a new vector. c[l]
is the active coefficient, ``lo..hi`` its range (-4096..4095 for offsets,
-2048..2047 for gains and skews), and SHIFT the loop's current shift (see
*Gear schedule*):

.. code-block:: text

   n'[l] = sat(n[l], -2^23, 2^23 - 1)
   st[l] = sat((n'[l] + d[l]) >>> SHIFT, -STEP_MAX, STEP_MAX)
   st[l] = st[l] - (c[l] >>> LEAK_SHIFT)             only if LEAK_SHIFT != 0
   v[l]  = sat(c[l] + st[l], lo, hi)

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
expected step exactly ``n / 2^SHIFT``. Without it the rounding towards minus
infinity leaves a dead band of 2^SHIFT coefficient LSB, one input LSB for the
offset loop at SHIFT 6, and a loop with little noise on its statistics stalls
on a lane pattern inside that band. The offset loop is the one at risk,
because for tones its lane means carry almost no noise.

The vector is then made to sum to exactly zero:

.. code-block:: text

   T    = v[0] + ... + v[15]
   m    = T >>> 4
   rest = T - 16 * m                                 0..15
   v[l] = v[l] - m - (l < rest ? 1 : 0)
   c'[l] = sat(v[l], lo, hi)

The same rule serves all three loops. Subtracting the floor mean alone would
leave a remainder of 0 to 15 LSB per update in the vector sum. Applied to the
offset steps, the remainder piles up in the common offset, at up to 15/16 LSB
per lane and update, and the common offset reaches its clamp within seconds
(see *Corner cases*). With the fixed lane order the sum is exactly zero after
every update unless a lane sits at its clamp after the redistribution, and
the next update then starts from the clamped vector. A set that the host
loaded with a non-zero lane mean loses that mean in the first update in
which the loop learns.

The largest step of the update is ``max |st[l]|`` over the sixteen lanes,
after leakage and before the zero-sum correction. It feeds the monitors and
HEALTH.LAST_STEP (saturated at 65535).

Gear schedule
~~~~~~~~~~~~~

Each loop has its own gear count k and a count u of learned updates in the
current gear. Its shift is

.. code-block:: text

   SHIFT = min(SHIFT_START + k, SHIFT_FINAL)

After every update in which the loop learned, u increments. When u reaches
GEAR_UPDATES and ``SHIFT_START + k < SHIFT_FINAL``, k increments and u
returns to zero. A frozen update changes neither count, so a loop that was
held by a freeze does not arrive in a slow gear with a large error.
GEAR_UPDATES = 0 starts the loop in its final gear.

k and u are cleared by ``rst_n`` and by a soft reset. After a successful
RESTORE each loop's k is set to ``max(0, SHIFT_FINAL - SHIFT_START)`` and u to
zero, because the restored set is already calibrated. The GEAR register shows
k of each loop.

Monitors and health
~~~~~~~~~~~~~~~~~~~

The monitors of a loop change only in updates in which the loop learned.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Rule
   * - CONVERGED
     - A run counter counts consecutive learned updates whose largest step
       is below CONV_THRESHOLD and restarts at zero on a larger step. The
       flag is high while the counter is at least CONV_COUNT.
   * - DIVERGED
     - A run counter counts consecutive learned updates whose largest step is
       above DIV_THRESHOLD or after which CLAMPED is set, and restarts on
       any other learned update. The flag is high while the counter is at
       least DIV_COUNT.
   * - CLAMPED
     - Some lane of the committed vector equals lo or hi.
   * - UPDATES
     - Learned updates since reset, saturating at 255.
   * - LAST_STEP
     - Largest step of the last learned update.
   * - LEARNED, REASON
     - Set at every update: LEARNED = 1 and REASON = 0 when the loop
       learned, otherwise LEARNED = 0 and the first reason of the update
       tests. REASON 9 while the commit waits for the snapshot lock, and
       REASON 2 from the cycle the mode in force leaves TRACK.

The run counters saturate at 255. IRQ_STATUS.CONVERGED and DIVERGED are set
on a rising edge of the flag. All monitor state is cleared by ``rst_n`` and by
a soft reset.

Starvation
~~~~~~~~~~

A counter runs in every cycle in which TRACK is in force and restarts when an
accumulation starts. When it reaches ``STARVE_LIMIT * 1024`` cycles,
IRQ_STATUS.STARVED is set and the counter restarts. Nothing else happens, so
the accumulation goes on.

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
commit, all in integer arithmetic as specified above. It is a study model and
not the verification reference, which is written from this document. A run
of all cases takes about 22 minutes on two cores, most of it in the noise and
W = 14 stimulus.

Every case starts from the range-edge mismatch of seed 7 (two lanes at ±32
LSB, ±3 % and ±1 ps, the others inside, lane mean zero) with all coefficients
zero, and runs 40 updates at W = 12 with the chosen defaults. After every
update the image and offset spurs are computed by first-order theory from the
residual mismatch. With the residual relative gain g[l] and delay t[l] (in
Ts, using the differentiator's gain at the tone frequency), the lane error
``e[l] = g[l] + j w t[l]`` puts a spur of ``|E[k]| / 16`` of the tone at
``f + k fs/16`` and of ``|E'[k]| / 16`` at ``-f + k fs/16``, where E and E' are
the DFTs of e and its conjugate; components that fall on the same frequency
are added. The largest of these spurs is the image figure. The offset figure
is the largest spur at ``k fs/16`` from the residual offsets. For the noise
case the image figure is the largest of the fifteen image bands, each
averaged over the noise band and given as power relative to full scale.

The main tones lie 1.4e-5 fs above the nominal frequency. A tone exactly on
0.10 or 0.40 fs repeats every five words, so each lane sees a fixed set of
five codes, and their fixed quantisation error (about 0.13 LSB rms per lane)
is learned as offset. That is correct for the output but not for the
coefficients, and it limited the offset figure of exact tones to about -80
dBFS.

The window-phase noise changes with every update, so a single update's figure
scatters by several dB. The mean over updates 31 to 40 is the steadier figure
and the one compared with the targets.

Cases
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Stimulus
   * - t0.02 .. t0.40
     - Tone at -1 dBFS at the named frequency in fs; t0.25+ and t0.25- are
       0.25 fs ± 0.6 %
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
     - Tone at 0.10 fs; lane 5 moves by 0.5 ps at word 4,000,000 (update 21)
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
gain-compensated skew statistic and the chosen defaults.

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
     - -55.4
     - -56.5
     - -57.6
     - -59.1
     - -60.1
     - -59.4
     - -59.1
   * - t0.02
     - -50.5
     - -60.6
     - -56.0
     - -75.8
     - -77.5
     - -70.8
     - -73.3
     - -69.3
   * - t0.05
     - -51.2
     - -52.8
     - -55.7
     - -57.4
     - -59.5
     - -59.5
     - -59.8
     - -58.9
   * - t0.10
     - -48.7
     - -56.7
     - -63.6
     - -65.8
     - -63.0
     - -66.0
     - -63.8
     - -62.5
   * - t0.13
     - -49.7
     - -45.4
     - -53.4
     - -65.0
     - -69.1
     - -73.6
     - -72.5
     - -69.6
   * - t0.25+
     - -49.9
     - -50.6
     - -56.9
     - -56.8
     - -57.8
     - -59.8
     - -59.2
     - -58.4
   * - t0.25-
     - -48.2
     - -55.3
     - -60.2
     - -55.9
     - -56.5
     - -57.6
     - -56.8
     - -56.4
   * - t0.31
     - -49.0
     - -65.8
     - -48.4
     - -57.1
     - -59.6
     - -59.2
     - -59.2
     - -58.8
   * - t0.40
     - -47.7
     - -58.3
     - -47.9
     - -54.9
     - -55.4
     - -55.1
     - -55.3
     - -55.0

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
     - -70.6
     - -69.4
     - -71.1
     - -72.7
     - -72.1
     - -71.0
   * - t0.02
     - -49.7
     - -87.6
     - -99.2
     - -99.5
     - -99.3
     - -96.9
     - -97.5
     - -96.7
   * - t0.05
     - -49.7
     - -89.3
     - -98.2
     - -100.9
     - -99.2
     - -99.2
     - -99.4
     - -99.1
   * - t0.10
     - -49.8
     - -86.0
     - -95.0
     - -102.1
     - -100.3
     - -98.3
     - -98.4
     - -97.6
   * - t0.13
     - -49.8
     - -86.1
     - -95.5
     - -100.0
     - -99.8
     - -99.6
     - -99.7
     - -99.1
   * - t0.25+
     - -49.7
     - -87.7
     - -101.7
     - -101.3
     - -97.6
     - -96.3
     - -96.5
     - -96.3
   * - t0.25-
     - -49.7
     - -83.9
     - -97.3
     - -97.5
     - -98.1
     - -95.6
     - -97.5
     - -95.6
   * - t0.31
     - -49.8
     - -87.8
     - -98.8
     - -97.8
     - -97.7
     - -95.9
     - -96.3
     - -94.6
   * - t0.40
     - -49.7
     - -88.5
     - -92.7
     - -98.9
     - -98.5
     - -99.1
     - -98.4
     - -97.7

The offset target of -85 dBFS is met for every tone, with about 10 dB to
spare after 40 updates and already after 10 updates. It is missed for band
noise, which reaches -72 dBFS. The lane means pick up the noise's own content
at k·fs/16, about 1.6 LSB rms per lane and update at W = 12 (the noise rms
over the square root of C). After 40 updates the residual is still 0.4 LSB
rms and falling, because the fast early gears leave their noise behind and
the final gear removes it at only about 2 % per update.

The image target of -72 dBFS is missed. Over updates 31 to 40 the chosen
algorithm reaches -74.3 dBFS at 0.02 fs and -73.0 dBFS at 0.13 fs, but only
-55 to -64 dBFS at the other tones and -59 dBFS for band noise. The cause is
the window-phase noise. All seventeen samples of a window see the same phase
of a tone, so the lane powers and pair products of an update carry a term of
relative size about 1/sqrt(N) that has the form of a gain and skew pattern at
lane frequency 2w. Only averaging over updates removes it. A first-order
estimate for ideal averaging of 40 updates of 4096 windows gives about -65 to
-68 dBFS for the gain part alone, consistent with what the loops reach. The
residual gain after 40 updates is 1.6e-4 to 1.2e-3 rms and the residual skew
1.8e-4 to 5e-3 Ts rms, the largest at low frequency where it costs little
image. At 0.05 fs the skew of one lane sat at its range limit after the last
update.

Four times as many windows per update do not close the gap within 40 updates.
At W = 14 the image reached -64.0 dBFS at 0.13 fs and -64.6 dBFS at 0.40 fs
after 40 updates. The offset loop at W = 14 is slower, because C is then
exactly 2^18 and its normalisation no longer overestimates the error by the
factor 1.47 it has at W = 12, and it reached only -85.6 dBFS after 40
updates.

Candidates
~~~~~~~~~~

Four statistic pairs (skew / gain) and two other gear schedules were run on
the same stimulus:

* plain / plain: ``R[l] - SR/16`` for skew, ``P[l] - SP/16`` for gain;
* gaincomp / plain: the chosen pair;
* cancel / plain: the tone-cancelling skew form
  ``2 R-bar R[l] - P-bar (P[l] + P[l+1])``, with the pair (15, 0) and an extra
  square of lane 15 of word n-1 so that all sixteen pairs are consistent;
* gaincomp / annih: the chosen skew form with the tone-cancelling gain form
  ``2 R-bar P[l] - P-bar (R[l-1] + R[l])``, whose second difference across the
  lanes is undone by two prefix sums, falling back to the plain form for
  ``|R-bar| < P-bar/8``;
* gear 2-5/8 all: 2, 5, 8 and STEP_MAX 256 for all loops, the slower
  schedule the plan started from;
* gear 1-6/5 all: 1, 6, 5 and STEP_MAX 1024 for all loops.

.. list-table:: Image spur (dBFS) per candidate: n = 10 / n = 20 / mean of updates 31 to 40
   :header-rows: 1

   * - Case
     - plain/plain
     - gaincomp/plain
     - cancel/plain
     - gaincomp/annih
     - gear 2-5/8 all
     - gear 1-6/5 all
     - chosen
   * - noise
     - -55.1 / -58.1 / -59.4
     - -56.5 / -57.6 / -59.4
     - -52.4 / -48.6 / -52.6
     - -44.7 / -46.5 / -44.5
     - -57.2 / -58.8 / -61.6
     - -55.0 / -57.0 / -60.5
     - -56.5 / -57.6 / -59.4
   * - t0.02
     - -56.2 / -75.2 / -66.7
     - -56.0 / -75.8 / -73.3
     - -55.7 / -65.5 / -67.6
     - -49.5 / -73.8 / -70.8
     - -57.6 / -63.1 / -63.7
     - -55.0 / -66.0 / -65.1
     - -56.0 / -75.8 / -73.3
   * - t0.05
     - -58.5 / -60.7 / -59.0
     - -55.7 / -57.4 / -59.8
     - -57.3 / -58.6 / -59.8
     - -56.1 / -51.3 / -53.4
     - -58.5 / -59.2 / -61.0
     - -54.9 / -57.0 / -59.8
     - -55.7 / -57.4 / -59.8
   * - t0.10
     - -57.0 / -59.5 / -58.2
     - -63.6 / -65.8 / -63.8
     - -59.6 / -63.9 / -64.6
     - -59.8 / -65.3 / -66.7
     - -63.9 / -61.4 / -60.4
     - -55.4 / -63.2 / -61.4
     - -63.6 / -65.8 / -63.8
   * - t0.13
     - -55.9 / -59.8 / -60.4
     - -53.4 / -65.0 / -72.5
     - -55.1 / -64.0 / -65.8
     - -47.4 / -63.4 / -66.1
     - -57.5 / -62.4 / -60.1
     - -53.3 / -62.4 / -60.7
     - -53.4 / -65.0 / -72.5
   * - t0.25+
     - -56.8 / -56.8 / -58.9
     - -56.9 / -56.8 / -59.2
     - -47.6 / -49.9 / -50.2
     - -56.9 / -56.8 / -59.2
     - -57.2 / -53.9 / -61.4
     - -74.7 / -54.5 / -60.8
     - -56.9 / -56.8 / -59.2
   * - t0.25-
     - -59.6 / -57.5 / -57.8
     - -60.2 / -55.9 / -56.8
     - -52.0 / -47.8 / -47.1
     - -60.2 / -55.9 / -56.8
     - -60.3 / -52.6 / -57.4
     - -50.8 / -50.5 / -54.5
     - -60.2 / -55.9 / -56.8
   * - t0.31
     - -52.1 / -57.8 / -59.8
     - -48.4 / -57.1 / -59.2
     - -51.7 / -53.9 / -54.3
     - -49.8 / -54.7 / -55.7
     - -50.7 / -57.0 / -63.8
     - -49.9 / -55.3 / -61.8
     - -48.4 / -57.1 / -59.2
   * - t0.40
     - -44.7 / -51.3 / -51.8
     - -47.9 / -54.9 / -55.3
     - -50.4 / -55.4 / -55.6
     - -45.3 / -50.9 / -51.7
     - -48.9 / -58.5 / -57.8
     - -49.3 / -57.4 / -57.2
     - -47.9 / -54.9 / -55.3

.. list-table:: Offset spur (dBFS) per candidate: n = 10 / n = 20 / mean of updates 31 to 40
   :header-rows: 1

   * - Case
     - plain/plain
     - gaincomp/plain
     - cancel/plain
     - gaincomp/annih
     - gear 2-5/8 all
     - gear 1-6/5 all
     - chosen
   * - noise
     - -70.6 / -69.4 / -72.2
     - -70.6 / -69.4 / -72.1
     - -70.7 / -69.5 / -72.2
     - -69.6 / -70.1 / -73.7
     - -66.2 / -70.1 / -76.8
     - -72.2 / -70.6 / -74.1
     - -70.6 / -69.4 / -72.1
   * - t0.02
     - -98.6 / -99.5 / -97.7
     - -99.2 / -99.5 / -97.5
     - -97.5 / -99.1 / -98.7
     - -98.7 / -89.7 / -91.7
     - -67.9 / -82.6 / -90.4
     - -107.9 / -99.2 / -99.9
     - -99.2 / -99.5 / -97.5
   * - t0.05
     - -99.2 / -100.6 / -100.3
     - -98.2 / -100.9 / -99.4
     - -98.5 / -100.2 / -100.0
     - -100.1 / -101.2 / -98.9
     - -68.0 / -81.6 / -89.0
     - -96.7 / -102.6 / -99.5
     - -98.2 / -100.9 / -99.4
   * - t0.10
     - -95.1 / -98.5 / -98.4
     - -95.0 / -102.1 / -98.4
     - -94.2 / -99.0 / -97.1
     - -90.0 / -97.1 / -97.4
     - -67.7 / -81.5 / -88.2
     - -94.0 / -102.2 / -98.9
     - -95.0 / -102.1 / -98.4
   * - t0.13
     - -95.2 / -100.0 / -97.6
     - -95.5 / -100.0 / -99.7
     - -94.8 / -100.8 / -100.2
     - -89.1 / -89.8 / -90.8
     - -67.8 / -81.3 / -89.1
     - -94.5 / -97.9 / -97.3
     - -95.5 / -100.0 / -99.7
   * - t0.25+
     - -101.2 / -100.0 / -94.9
     - -101.7 / -101.3 / -96.5
     - -100.8 / -100.5 / -96.5
     - -101.7 / -101.3 / -96.5
     - -67.8 / -81.6 / -88.8
     - -93.8 / -93.4 / -95.7
     - -101.7 / -101.3 / -96.5
   * - t0.25-
     - -97.1 / -98.2 / -98.4
     - -97.3 / -97.5 / -97.5
     - -97.8 / -98.2 / -96.9
     - -97.3 / -97.5 / -97.5
     - -67.9 / -81.5 / -88.0
     - -92.5 / -97.8 / -97.9
     - -97.3 / -97.5 / -97.5
   * - t0.31
     - -97.5 / -98.4 / -95.8
     - -98.8 / -97.8 / -96.3
     - -97.9 / -98.1 / -96.1
     - -91.7 / -97.3 / -97.7
     - -67.8 / -81.6 / -89.5
     - -95.9 / -95.8 / -96.3
     - -98.8 / -97.8 / -96.3
   * - t0.40
     - -92.5 / -96.6 / -96.5
     - -92.7 / -98.9 / -98.4
     - -92.5 / -97.9 / -97.4
     - -92.9 / -92.9 / -92.5
     - -67.8 / -81.6 / -88.8
     - -99.3 / -97.7 / -96.7
     - -92.7 / -98.9 / -98.4

The gain-compensated skew form is the best skew statistic or within the
scatter of the best at every frequency. It cancels residual gain exactly and
reduces the window-phase noise by sin²w. The tone-cancelling form removes the
window-phase noise for a single tone, but it reads residual gain as skew with
a weight of tan w / w, so the gain loop's own noise reaches the skew loop
through it, and near fs/4 it fails (-47 and -51 dBFS at 0.2485 and 0.2515 fs).
It also needs the extra squarer of case 4 in the rules table below. The
tone-cancelling gain form needs cos w to better accuracy than the ratio
R-bar/P-bar of the same update provides (that ratio carries window-phase noise
and second-order gain terms of its own), and any error turns into a quadratic
lane pattern after the two prefix sums; it also reads skew as gain with a
weight of w tan w. It was worse than the plain gain statistic for noise and at
most tones. Per update, the 32 statistics cannot separate the 30 lane
parameters and the two components of the window-phase noise, so every form we
tried either keeps the noise or couples gain and skew.

On images the three schedules lie within the scatter of each other. The
chosen one is best at 0.02, 0.10 and 0.13 fs, the 2-5/8 schedule at 0.31 and
0.40 fs and for noise. The 2-5/8 schedule (with STEP_MAX 256) spends six
updates at the offset step clamp, stays below the offset limit only from update
24 to 27 against update 5, and ends 8 to 11 dB worse on tone offsets. For the
noise offset it is better (-77.0 against -72.2 dBFS), because its slow early
gears leave less noise behind. We chose the faster pull-in.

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
   * - fs/16+101kHz
     - chosen
     - offset tone, learned, learned
     - -70.9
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
     - -76.7
     - -97.0
     - 40, 40, 40
   * - -0.6 dBFS
     - discard at level
     - learned, spread, spread
     - -42.4
     - -101.1
     - 40, 1, 1
   * - skew step
     - chosen
     - learned, learned, learned
     - -66.0
     - -98.3
     - 40, 40, 40
   * - skew step
     - offset step mean >> 4
     - learned, learned, learned
     - -66.1
     - -108.1
     - 40, 40, 40
   * - TDD+AGC
     - chosen
     - learned, learned, learned
     - -68.0
     - -96.4
     - 40, 40, 40
   * - TDD+AGC
     - global gear
     - learned, learned, learned
     - -68.0
     - -96.4
     - 40, 40, 40
   * - t0.13 W=14
     - chosen
     - learned, learned, learned
     - -64.0
     - -85.6
     - 40, 40, 40
   * - t0.40 W=14
     - chosen
     - learned, learned, learned
     - -64.6
     - -85.6
     - 40, 40, 40
   * - clip+DC
     - chosen
     - learned, learned, learned
     - -72.6
     - -80.8
     - 40, 40, 40
   * - clip+DC
     - global gear
     - learned, learned, learned
     - -72.6
     - -80.8
     - 40, 40, 40

The freezes act as intended. A tone on 3 fs/16 freezes the offset loop on the
offset test and the gain and skew loops on the spread test, so nothing is
learned and the spurs stay at the level of the initial mismatch. At 0.49 fs
the skew loop is frozen (near fs/2) while offset and gain learn, and the image
stays at -46.5 dBFS from the unlearned skew. The fs/2 tone of 48 LSB trips the
offset test, and the spread test holds gain and skew, because the lane offsets
are comparable with the tone. A tone on 5 fs/32 freezes gain and skew on the
spread test while the offset loop learns. With receive gaps, AGC steps and
``adc_valid`` drops the result lies within the scatter of t0.13 (-68.5
against -72.5 dBFS image, -96.0 against -99.2 dBFS offset).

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
       offset drifted by 15.75 offset LSB in 40 updates (skew step case),
       about 0.39 LSB per update; at about 1,850 updates per second it would
       reach the clamp in about 6 s. With the rule it stays at zero.
   * - 2
     - Concentration test with CONC_SHIFT (*Update tests*)
     - 101 kHz above fs/16, the test holds the offset loop in every update.
       From calibrated coefficients the offset spur stays at -77.6 dBFS
       (the accuracy of the preload) while without the test the loop learns
       the beat pattern and reaches -62.6 dBFS. From zero coefficients
       nothing can be learned and the spur stays at -42.0 dBFS, against -56.6
       dBFS of false learning without the test. Neither main tones nor noise
       tripped the test.
   * - 3
     - The window samples saturate at the level and no window is discarded
       (*Level saturation*)
     - With a tone at -0.6 dBFS, discarding windows that reach the level
       froze gain and skew on the spread test after one update and left the
       image at -42.4 dBFS. Saturation reached -75.6 dBFS.
   * - 4
     - The window takes the pair (15, 0) on the low side of lane 0, and the
       chosen skew statistic uses only the fifteen pairs inside a word, so no
       17th square is needed (*Window products*, *Skew loop*)
     - The tone-cancelling form, which would need the extra square, was not
       chosen (see *Candidates*).
   * - 5
     - One gear count per loop, advanced only by learned updates and set to
       the final gear after a successful RESTORE (*Gear schedule*)
     - With the chosen defaults no studied case froze a loop while the
       others learned, so TDD+AGC and clip+DC give identical results with
       one gear count per loop and with a shared one. The rule stands on
       its reason: a loop that was frozen must not resume in a slow gear
       with an unlearned error.

.. list-table:: First-order theory against the FFT of the corrected output (dBFS, after update 40)
   :header-rows: 1

   * - Case
     - Image, theory
     - Image, FFT
     - Offset, theory
     - Offset, FFT
   * - t0.02
     - -70.8
     - -70.8
     - -96.9
     - -96.6
   * - t0.05
     - -59.5
     - -59.6
     - -99.2
     - -98.6
   * - t0.10
     - -66.0
     - -66.0
     - -98.3
     - -98.8
   * - t0.13
     - -73.6
     - -73.6
     - -99.6
     - -99.5
   * - t0.25+
     - -59.8
     - -59.8
     - -96.3
     - -95.8
   * - t0.25-
     - -57.6
     - -57.6
     - -95.6
     - -95.8
   * - t0.31
     - -59.2
     - -59.2
     - -95.9
     - -95.9
   * - t0.40
     - -55.1
     - -55.1
     - -99.1
     - -99.4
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
     - -70.9
     - -70.9
     - -42.0
     - -42.0
   * - fs/16+101kHz preload
     - -74.2
     - -74.1
     - -77.6
     - -77.6
   * - -0.6 dBFS
     - -76.7
     - -77.1
     - -97.0
     - -96.9
   * - skew step
     - -66.0
     - -66.0
     - -98.3
     - -98.6
   * - TDD+AGC
     - -68.0
     - -68.0
     - -96.4
     - -96.4
   * - t0.13 W=14
     - -64.0
     - -64.0
     - -85.6
     - -85.6
   * - t0.40 W=14
     - -64.6
     - -64.6
     - -85.6
     - -85.5
   * - clip+DC
     - -72.6
     - -72.7
     - -80.8
     - -80.9

The FFT of the bit-exact corrected output agrees with the first-order
figures to within 0.1 dB for every image figure of the main tones and to
within 1.2 dB for offset spurs, which lie near -100 dBFS. The fs/2 and 5
fs/32 cases differ more, because the FFT needs a coherent tone, which moves
them off the exact frequencies on which images and tone coincide.

Monitor defaults
~~~~~~~~~~~~~~~~

In the last ten updates of the main cases the largest offset step was 1
(8 for noise), the largest gain step 9 to 15 (27 for noise) and the largest
skew step 9 to 99 from 0.10 fs upwards, 461 at 0.05 fs and the clamp (1024)
at 0.02 fs, where the skew loop sees heavy window-phase noise but its error
costs little image. With CONV_THRESHOLD 64 and CONV_COUNT 4 the offset and
gain loops report CONVERGED in every main case, and the skew loop from 0.13
fs upwards; it does not report it at 0.02 to 0.10 fs or for noise. In the
first updates every loop steps at its clamp, so a DIV_THRESHOLD below
STEP_MAX would report a divergence during normal pull-in; the chosen 1024
leaves DIVERGED to a coefficient held at its range limit.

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
     - -96.4 to -99.7
     - met
   * - Offset spurs, -6 dBFS noise 0.05 to 0.40 fs
     - -85 dBFS
     - -72.2
     - missed by 13 dB
   * - Image spurs, -1 dBFS tones 0.02 to 0.40 fs
     - -72 dBFS
     - -55.3 to -74.3
     - missed by up to 17 dB (0.40 fs); met at 0.02 and 0.13 fs
   * - Image spurs, -6 dBFS noise 0.05 to 0.40 fs
     - -72 dBFS
     - -59.4
     - missed by 13 dB

The figures are means over updates 31 to 40 of the study. The cases 0.25 fs
± 0.6 % and 0.31 fs lie within ±0.5 % fs of 4 fs/16 and 5 fs/16 and are
outside the specified conditions, but we ran and report them with the others.


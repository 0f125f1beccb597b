Pecos-TIADC interface specification
===================================

Pecos-TIADC sits behind a 16-way time-interleaved 12-bit ADC running at
5.76 GS/s. Every 360 MHz clock it takes the sixteen sub-ADC samples of one
cycle, corrects each lane for offset, gain and sampling skew, and hands on
sixteen 14-bit samples after a fixed latency. A host programs it over APB4.
This document specifies everything seen at the ports and in the registers.
The calibration algorithm that writes the coefficients in TRACK mode is
specified in the companion document *Pecos-TIADC calibration algorithm*.

Conventions
-----------

There is one clock, ``clk``, and every input and output is synchronous to it.
We number clock cycles. The value of a signal "in cycle c" is the value it has
during cycle c, which the rising edge at the end of cycle c samples. A register
"loaded at the end of cycle c" shows its new value from cycle c+1.

Sample ``m`` of the converter stream is lane ``k = m mod 16`` of input word
``n = m div 16``. Lane 0 is the earliest sample of a word.

An APB transfer "completes in cycle a" when PSEL, PENABLE and PREADY are all
high in cycle a. A write takes effect at the end of that cycle.

``>>>`` is an arithmetic shift right, which rounds towards minus infinity.
``sat(v, lo, hi)`` clamps v to the range lo..hi.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 360 MHz clock, period 2,778 ps
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset of the whole block, active low
   * - ``adc_valid``
     - in
     - 1
     - The word on ``adc_data`` is valid; low while the sub-ADC array
       re-locks
   * - ``adc_data``
     - in
     - 192
     - Lane k in bits ``12k+11:12k``, two's complement
   * - ``out_valid``
     - out
     - 1
     - ``adc_valid`` delayed by the latency
   * - ``out_data``
     - out
     - 224
     - Lane k in bits ``14k+13:14k``, two's complement, LSB 1/4 input LSB;
       zero whenever ``out_valid`` is low
   * - ``rx_window``
     - in
     - 1
     - High while the TDD receive window is open
   * - ``agc_step``
     - in
     - 1
     - One-cycle strobe when the AGC changes the front-end gain
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high
   * - ``paddr``
     - in
     - 12
     - APB byte address; bits 1:0 are ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - APB write byte strobes; ignored on reads
   * - ``pprot``
     - in
     - 3
     - Ignored; every access is served the same way
   * - ``prdata``
     - out
     - 32
     - APB read data, valid in the completing cycle of a read; zero otherwise
   * - ``pready``
     - out
     - 1
     - APB ready; low outside the access phase
   * - ``pslverr``
     - out
     - 1
     - APB error; high only in the completing cycle of a failed transfer

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bits
     - LSB
     - Range
   * - Input sample ``x``
     - 12, signed
     - 1 LSB
     - -2048..2047; -2048 and 2047 count as raw clip codes
   * - Output sample ``y``
     - 14, signed
     - 1/4 LSB
     - -8192..8191, saturating
   * - Offset coefficient ``o``
     - 13, signed
     - 2^-6 LSB
     - -4096..4095 (±64 LSB); the specified range is ±32 LSB
   * - Gain coefficient ``g``
     - 12, signed
     - 2^-16
     - -2048..2047 (±3.1%); the lane applies ``1 + g``
   * - Skew coefficient ``t``
     - 12, signed
     - K × 2^-18 Ts
     - -2048..2047 (about ±1.41 ps); ``K`` is the differentiator gain below
   * - Statistics tap ``s``
     - 13, signed
     - 1/2 LSB
     - -4095..4095

Ts is the converter's sample period, 1/5.76 GHz = 173.6 ps, so one skew LSB is
about 0.689 fs. The coefficient ranges cover the specified correction range of
±32 LSB offset, ±3% gain and ±1 ps skew with margin at both ends. The range
is that of each lane's error relative to the mean of the sixteen lanes,
because calibration takes its errors against the lane mean and leaves the
common offset, gain and delay alone. Lanes spread over the whole range in
absolute terms can lie up to twice as far apart.

Correction path
---------------

Each lane applies the gain first and the offset after it, then removes the
skew error with the derivative of the gain-corrected stream. Both products are
built from radix-4 Booth digits of the applied coefficient. A 10-bit two's
complement value v with bits ``v[9:0]`` has the five digits

.. code-block:: text

   B_i(v) = v[2i-1] + v[2i] - 2 * v[2i+1]         i = 0..4, with v[-1] = 0

so that v is the sum of ``B_i(v) * 4^i`` and every digit lies in -2..2. Each
digit gives one row of its product. The row of a negative digit is formed as
its one's complement, ``B_i * m - 1`` for a multiplicand m, and below, ``n_i``
is 1 for a negative digit and 0 otherwise. The low columns of the first rows
are dropped, which the equations write as a floor of each row.

For lane k of input word n, with ``x`` the input sample (forced to zero in a
word whose ``adc_valid`` is low) and ``o``, ``g``, ``t`` the lane's applied
coefficients:

.. code-block:: text

   ga = g >>> 2                                          10 bits, LSB 2^-14
   p  = sum over i = 0..3 of ((B_i(ga) * x - n_i) * 4^i) >>> 8
        + B_4(ga) * x                                    14 bits, LSB 2^-6 LSB
   z  = 64 * x + p - o + 3                               19 bits, LSB 2^-6 LSB
   u  = z >>> 2                                          17 bits, LSB 1/16 LSB
   r  = u >>> 7                                          10 bits, LSB 8 LSB

   d  = 16 + sum over the 14 digits of the taps of
        ((ra * 2^e) >>> 7) + (((-rb - 1) * 2^e) >>> 7)   13 bits, LSB 4 LSB/Ts
   dr = d >>> 1                                          12 bits, LSB 8 LSB/Ts

   ta = t >>> 2                                          10 bits, LSB 2^-16 Ts
   c_i = -B_i(ta)                                        i = 0..4
   q  = sum over i = 0..2 of ((c_i * dr - n_i) * 4^i) >>> 5
        + 2 * c_3 * dr + 8 * c_4 * dr                    16 bits, LSB 2^-8 LSB
   a  = 16 * u + q + 33                                  21 bits, LSB 2^-8 LSB
   y  = sat(a >>> 6, -8192, 8191)                        14 bits, LSB 1/4 LSB

In ``q``, ``n_i`` is 1 when ``c_i`` is negative. The differentiator
taps are h = 257, -116, 64, -36, 20, -10, 4, -1 (h_1 to h_8), written as
fourteen signed powers of two:

.. list-table::
   :header-rows: 1

   * - Tap
     - h_j
     - Digits
   * - 1
     - 257
     - +2^8, +2^0
   * - 2
     - -116
     - -2^7, +2^4, -2^2
   * - 3
     - 64
     - +2^6
   * - 4
     - -36
     - -2^5, -2^2
   * - 5
     - 20
     - +2^4, +2^2
   * - 6
     - -10
     - -2^3, -2^1
   * - 7
     - 4
     - +2^2
   * - 8
     - -1
     - -2^0

A digit +2^e of tap j takes ``ra = r[m+j]`` and ``rb = r[m-j]``, and a digit
-2^e takes ``ra = r[m-j]`` and ``rb = r[m+j]``. Here ``m = 16n + k`` and
``r[m]`` is the ``r`` of stream sample m, whatever word it belongs to. As an
example, the digit -2^5 of tap 4 adds ``(r[m-4] * 32) >>> 7`` and
``((-r[m+4] - 1) * 32) >>> 7``. The differentiator of lanes 8 to 15 reaches
into the next input word and that of lanes 0 to 7 into the previous one.
Every intermediate value fits its width, so no other rounding or wrap takes
place.

The constants 3, 16 and 33 hold the rounding half of ``u``, ``dr`` and ``y``
together with the average loss of the dropped columns. In the differentiator
the two floored rows of a digit below 2^7 lose one plus the difference of the
dropped fractions of ``ra`` and ``rb``, and that difference averages to zero,
so the 16 is made of one for each of the twelve digits below 2^7, 1 and 2 for
the one's complements of the digits at 2^7 and 2^8, and 1 for the half of
``dr``. With ``o = g = t = 0`` every digit is zero, so
``u = 16x`` and ``y = 4x`` exactly.

The taps answer a tone of w radians per sample with
``D(w) = 2 * sum over j of h_j * sin(j * w)``, which is close to 256 K w, and
the phase is exactly 90 degrees because the taps are antisymmetric. A lane
with skew tau (in Ts), loaded into ``t`` with the skew LSB of the table above,
is left with an error of ``tau * w * (D(w) / (256 w K) - 1)`` relative to the
tone. K is the minimax value that keeps the largest
``w * |D(w) / (256 w K) - 1|`` over 0.02 to 0.40 fs as small as it can be.
That gives K = 1.0411 and keeps the factor within ±0.0161, reached at 0.38 fs
and 0.40 fs with opposite signs. The gain ``D(w) / (256 w)`` itself lies
between 0.72% under K (at 0.15 fs) and 0.67% over it (at 0.38 fs). One skew LSB moves a lane's corrected sampling instant
by K × 2^-18 Ts. The loop learns ``t`` through the same path, so K only
matters to a host that loads skew values computed from a measured delay.

The lanes apply gain and skew two bits coarser than the bank holds, drop the
product columns below 2^-6 LSB in the gain product and below 2^-8 LSB in the
skew product, and build the derivative from ``u`` floored to 8 LSB. Each of
these choices has its share of the error budget in *Pecos-TIADC design
description*, Error budget. With range-edge mismatch in random lane patterns
they stay 10 dB under the image and offset targets. With every lane at the
edge of its range, the worst skew patterns leave an image of up to -78.7
dBFS with ideal coefficients, still under the -72 dBFS target.

Invalid words. ``x`` is forced to zero in a word whose ``adc_valid`` is low,
and the output word is zero with ``out_valid`` low. The neighbours of such a
word still see its ``r``, computed by the equations above with x = 0, in
their differentiator. Software
that needs clean output after a gap discards the word on each side.

Latency. A word presented in cycle c appears on ``out_data`` in cycle c+6,
with ``out_valid`` equal to ``adc_valid`` of cycle c. The latency is the same
in every mode and never changes while the block runs.

Statistics tap. The calibration side sees each output word reduced to
``s = max(y >>> 1, -4095)``, together with a flag that is set
when any lane of the input word held a raw clip code and the word was valid.

Bypass. In BYPASS the lanes use ``o = g = t = 0`` and the output is exactly
``4x``.

Coefficient bank
----------------

The bank holds two copies of the 48 coefficients, shadow and active. The
correction path reads only the active copy. The host (in FOREGROUND) and the
calibration loop (in TRACK) write only the shadow copy, and a commit copies
all 48 shadow values into the active copy.

Commit timing. Suppose a commit is requested by a COMMIT command that
completes in cycle a. The active offsets and gains are loaded at the end of
cycle a+1, and the active skews at the end of cycle a+4, so that every input
word is corrected with exactly one set:

* output words in cycles up to a+6 (input words up to a) use the old set;
* output words from cycle a+7 (input words from a+1) use the new set;
* all sixteen lanes switch between the same two output words.

The differentiator reads its neighbours across the switch. Lanes 0 to 7 of
the first new output word take ``r`` of input word a, which was formed with
the old offset and gain, and lanes 8 to 15 of the last old word take ``r`` of
input word a+1, formed with the new ones. The calibration side never captures
these words.

Commit window. From cycle a+1 to cycle a+4 the commit is in flight and
``STATUS.COMMIT_BUSY`` reads 1. A write to a SHADOW register, to CMD or to
MODE_REQ whose access phase falls in the window is held with PREADY low and
completes in cycle a+5 at the earliest. This keeps the shadow bank unchanged
until the delayed skew copy has been made. ACTIVE_OFFSET and ACTIVE_GAIN read
the new values from cycle a+2 and ACTIVE_SKEW from cycle a+5.

The loop's own commits in TRACK follow the same timing, with the commit
counted from the cycle in which the loop's commit request takes effect (see
*Loop update timing*). For a loop commit the window also covers cycle a
itself, because no transfer of the host marks that cycle: a write to a
SHADOW register, CMD or MODE_REQ whose access phase is in cycle a is held as
well. Otherwise a SOFT_RESET completing in cycle a would reload the shadow
copy before the delayed skew copy and split the commit.

Shadow reload. The shadow copy is loaded from the active copy in one cycle
when the mode in force enters or leaves FOREGROUND, on a soft reset and on a
restore mismatch, so uncommitted values never reach a later commit. A reload
never happens during a commit window, because every request that causes one
is held or deferred until the window has ended.

Modes
-----

.. list-table::
   :header-rows: 1

   * - Mode
     - Value
     - Correction
     - Loops
     - Host writes to the shadow bank
   * - FREEZE
     - 0
     - active bank
     - all frozen
     - refused
   * - TRACK
     - 1
     - active bank
     - enabled loops learn
     - refused
   * - BYPASS
     - 2
     - zero coefficients, same latency
     - all frozen
     - refused
   * - FOREGROUND
     - 3
     - active bank
     - all frozen
     - allowed, with COMMIT and RESTORE

The block comes out of reset in FREEZE. The host writes the wanted mode to
MODE_REQ, and the mode in force (``STATUS.MODE``) follows at the next safe
point. If MODE_REQ is written in a transfer that completes in cycle a, the
mode in force changes at the end of cycle a+1, or, if cycle a+1 is blocked,
at the end of the first unblocked cycle after it. A cycle is blocked while a
commit window, a restore check or a loop update in its compute or commit step
is in flight. ``STATUS.MODE_PENDING`` reads 1 while MODE_REQ differs from the
mode in force. An accumulation in progress when TRACK is left is discarded.

If the mode in force changes to or from BYPASS at the end of cycle b-1, output
words up to cycle b+4 are corrected in the old way and output words from
cycle b+5 in the new way, on all lanes at once. The coefficient values stored
in the bank are not changed by BYPASS, and the ACTIVE registers keep showing
them. As at a commit, the differentiator reads its neighbours across the
switch, so lanes 0 to 7 of the first word of the new way and lanes 8 to 15
of the last word of the old way take ``r`` of a word corrected the other
way, an error of up to about 1 LSB. An accumulation that starts when TRACK
comes into force has its first candidate two words later, so it never
captures these words.

Resets
------

``rst_n`` resets the whole block synchronously. It must be held low for at
least 8 cycles. In every cycle in which ``rst_n`` is low, PREADY is low, so no
APB transfer completes and nothing is written. A transfer that is in progress
when ``rst_n`` falls is abandoned, and the requester must start it again. From
the cycle after the first rising edge that samples ``rst_n`` low, ``out_valid``,
``out_data`` and ``irq`` are zero. After the reset both coefficient copies are
zero, the mode in force is FREEZE and every register holds its reset value.
The correction pipeline is flushed with zero samples while ``rst_n`` is low,
so the first output words after reset do not depend on what came before.

If ``rst_n`` is high in cycle r and low in cycle r-1, cycle r is the first
cycle after reset. An APB transfer whose setup phase is in cycle r completes
like any other: a write in cycle r+1, a read in cycle r+2. A word presented
in cycle r appears at the output in cycle r+6, and ``out_valid`` and
``out_data`` are zero in cycles r to r+5.

The soft reset (CMD.SOFT_RESET) clears the calibration state: capture,
statistics, lane means, loop gear counts, monitors, health registers,
UPDATE_COUNT, WINDOW_COUNT, the snapshot lock and SNAP_VALID. It leaves the
coefficients in the active bank, the configuration registers, MODE_REQ, the
mode in force, IRQ_STATUS, IRQ_ENABLE and the correction path untouched, and
reloads the shadow copy from the active copy. If the CMD write completes in
cycle a, the soft reset acts at the end of cycle a+1. A transfer whose setup
phase is in cycle a+1 completes with its usual timing and sees the cleared
state. Like every CMD write, a soft reset is held while a commit
window or a restore check is in flight, so it cannot split a commit.

APB transfers
-------------

A write completes with no wait state. A read takes one wait state, because
its data comes from a register: if its access phase starts in cycle e, PREADY
is low in cycle e and high in cycle e+1, and PRDATA in cycle e+1 holds what
the addressed register contained in cycle e. Both are held longer in the
cases below, where PREADY stays low until the condition has cleared and the
read data is then taken one cycle before the transfer completes:

* a write to a SHADOW register, CMD or MODE_REQ while a commit window or a
  restore check is in flight;
* a read of a SHADOW or ACTIVE register while a CRC walk (snapshot or restore)
  or the loop engine is reading the bank. The loop engine never holds the
  bank's read port in two consecutive cycles;
* a read of a STAT_P or STAT_R register, which takes at least two wait
  states because the lane RAM is read through its one port, and more while
  the statistics engine or the loop engine uses that port. It returns the
  sums as they stood when the RAM word was read;
* a write to a SHADOW register with exactly one of PSTRB[1:0] high in the same
  case, because the byte merge reads the current value through the bank's
  single read port.

A transfer fails with PSLVERR high in its completing cycle, and changes
nothing, when it

* reads or writes an address that is not in the register map;
* writes a read-only register;
* writes a SHADOW register outside FOREGROUND;
* writes CMD with more than one of bits 4:0 set;
* writes CMD.COMMIT or CMD.RESTORE outside FOREGROUND or while the snapshot
  lock is held;
* writes CMD.SNAPSHOT while the snapshot lock is held;
* writes UPDATE_CFG so that LOG_WINDOWS would leave the range 12..16.

PRDATA is zero in a failed transfer. The mode checks use the mode in force in
the completing cycle. A write to a read-write register with some PSTRB bits
low changes only the strobed bytes. In CMD and IRQ_STATUS a byte whose PSTRB
bit is low counts as zero. Bits that a register does not define read as zero
and ignore writes.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x54494310: [31:8] "TIC" in ASCII, [7:4] major and [3:0] minor
       release number (release 1.0)
   * - 0x004
     - MODE_REQ
     - RW
     - [1:0] requested mode, reset 0 (FREEZE)
   * - 0x008
     - STATUS
     - RO
     - [1:0] MODE in force, [2] COMMIT_BUSY, [3] UPDATE_BUSY, [4] SNAP_LOCK,
       [5] SNAP_VALID, [6] RESTORE_BUSY, [7] MODE_PENDING
   * - 0x00C
     - CMD
     - WO
     - [0] COMMIT, [1] SOFT_RESET, [2] SNAPSHOT, [3] RELEASE, [4] RESTORE;
       reads 0
   * - 0x010
     - IRQ_STATUS
     - W1C
     - [2:0] CONVERGED per loop, [6:4] DIVERGED per loop, [8] RESTORE_ERROR,
       [9] STARVED, [10] UPDATE_DONE
   * - 0x014
     - IRQ_ENABLE
     - RW
     - Same bits as IRQ_STATUS, reset 0
   * - 0x018
     - SNAP_CRC
     - RO
     - CRC of the active bank taken by the last SNAPSHOT, reset 0
   * - 0x01C
     - RESTORE_CRC
     - RW
     - Expected CRC for RESTORE, reset 0
   * - 0x020
     - UPDATE_CFG
     - RW
     - [4:0] LOG_WINDOWS (12..16, reset 12), [10:8] LOOP_ENABLE (reset 7)
   * - 0x024
     - OFFSET_STEP
     - RW
     - [4:0] SHIFT_START (reset 1), [12:8] SHIFT_FINAL (reset 6),
       [23:16] GEAR_UPDATES (reset 4), [28:24] LEAK_SHIFT (reset 0)
   * - 0x028
     - GAIN_STEP
     - RW
     - Fields as OFFSET_STEP, resets 1, 7, 4 and 0
   * - 0x02C
     - SKEW_STEP
     - RW
     - Fields as OFFSET_STEP, resets 1, 7, 4 and 0
   * - 0x030
     - OFFSET_STEP_MAX
     - RW
     - [15:0] largest step in coefficient LSBs, reset 1024
   * - 0x034
     - GAIN_STEP_MAX
     - RW
     - As OFFSET_STEP_MAX
   * - 0x038
     - SKEW_STEP_MAX
     - RW
     - As OFFSET_STEP_MAX
   * - 0x040
     - QUAL_LEVEL
     - RW
     - [11:0] statistics level in input LSB, reset 1920
   * - 0x044
     - POWER_FLOOR
     - RW
     - [23:0] low-power floor, reset 4096
   * - 0x048
     - CLIP_CFG
     - RW
     - [4:0] CLIP_SHIFT, reset 2
   * - 0x04C
     - FREEZE_CFG
     - RW
     - [4:0] SPREAD_SHIFT (reset 3), [12:8] NYQUIST_SHIFT (reset 6),
       [20:16] DC_SHIFT (reset 8), [28:24] CONC_SHIFT (reset 2)
   * - 0x050
     - HOLDOFF
     - RW
     - [15:0] AGC_HOLDOFF clocks (reset 256), [31:16] RX_HOLDOFF clocks
       (reset 256)
   * - 0x054
     - STARVE_LIMIT
     - RW
     - [23:0] in units of 1,024 clocks, reset 8192
   * - 0x058
     - CONV_CFG
     - RW
     - [15:0] THRESHOLD (reset 64), [23:16] COUNT (reset 4)
   * - 0x05C
     - DIV_CFG
     - RW
     - [15:0] THRESHOLD (reset 1024), [23:16] COUNT (reset 8)
   * - 0x060
     - HEALTH_OFFSET
     - RO
     - [0] LEARNED, [4:1] REASON, [5] CONVERGED, [6] DIVERGED, [7] CLAMPED,
       [15:8] UPDATES (saturating), [31:16] LAST_STEP; reset 0
   * - 0x064
     - HEALTH_GAIN
     - RO
     - As HEALTH_OFFSET
   * - 0x068
     - HEALTH_SKEW
     - RO
     - As HEALTH_OFFSET
   * - 0x070
     - UPDATE_COUNT
     - RO
     - Updates completed since reset, wrapping, reset 0
   * - 0x074
     - WINDOW_COUNT
     - RO
     - Qualified windows in the accumulation in progress, reset 0
   * - 0x078
     - GEAR
     - RO
     - [4:0] offset, [12:8] gain, [20:16] skew gear count, reset 0
   * - 0x100 + 4k
     - SHADOW_OFFSET[k]
     - RW
     - Shadow offset of lane k, 13 bits
   * - 0x140 + 4k
     - SHADOW_GAIN[k]
     - RW
     - Shadow gain of lane k, 12 bits
   * - 0x180 + 4k
     - SHADOW_SKEW[k]
     - RW
     - Shadow skew of lane k, 12 bits
   * - 0x200 + 4k
     - ACTIVE_OFFSET[k]
     - RO
     - Active offset of lane k
   * - 0x240 + 4k
     - ACTIVE_GAIN[k]
     - RO
     - Active gain of lane k
   * - 0x280 + 4k
     - ACTIVE_SKEW[k]
     - RO
     - Active skew of lane k
   * - 0x400 + 16k
     - STAT_P_LOW[k]
     - RO
     - Bits 31:0 of P[k], the sum of squares of lane k
   * - 0x404 + 16k
     - STAT_P_HIGH[k]
     - RO
     - [7:0] bits 39:32 of P[k]
   * - 0x408 + 16k
     - STAT_R_LOW[k]
     - RO
     - Bits 31:0 of R[k], the sum of products of lane k with lane k+1
   * - 0x40C + 16k
     - STAT_R_HIGH[k]
     - RO
     - Bits 40:32 of R[k], sign-extended
   * - 0x500 + 4k
     - STAT_M[k]
     - RO
     - M[k], the lane sum of lane k, sign-extended
   * - 0x540
     - STAT_COUNT
     - RO
     - [18:0] C, the qualified words in the lane sums
   * - 0x544
     - STAT_CLIP
     - RO
     - [16:0] CL, the windows with a raw clip code
   * - 0x548
     - STAT_CONC_BLOCKS
     - RO
     - [10:0] J, the completed blocks of the concentration detector
   * - 0x54C
     - STAT_CONC_SUM
     - RO
     - BS, sign-extended
   * - 0x550
     - STAT_CONC_SQ_LOW
     - RO
     - Bits 31:0 of BQ
   * - 0x554
     - STAT_CONC_SQ_HIGH
     - RO
     - [3:0] bits 35:32 of BQ

The statistics registers show the sums of the calibration algorithm
(*Statistics* in the calibration algorithm) for the accumulation in
progress, or for the last one once it has ended, and they are meant for
bring-up and for verification. The lane sums, C, CL, the concentration
sums and WINDOW_COUNT are cleared when an accumulation starts, by a soft
reset and by ``rst_n``. An accumulation that starts in cycle r, or a soft
reset that acts at the end of cycle r, makes them read zero from cycle r+1. STAT_P and STAT_R read zero from the start of an accumulation, a
soft reset or ``rst_n`` until the first window of the accumulation has been
written to the lane RAM. The timing of every statistic is given in
*Statistics timing* below.

Every other offset below 0x1000 is unmapped. The meaning of the calibration
fields (steps, gears, thresholds, hold-offs, health reasons) is given in the
calibration algorithm.

Coefficient registers read their field sign-extended to 32 bits. A write
merges the strobed bytes of PWDATA into the sign-extended current value and
stores the low 13 or 12 bits of the result, so a write of -5 as 0xFFFFFFFB
stores -5 and bits above the field are ignored.

REASON codes of the health registers:

.. list-table::
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - learned
   * - 1
     - loop disabled in LOOP_ENABLE
   * - 2
     - mode in force is not TRACK
   * - 3
     - low power
   * - 4
     - clipping
   * - 5
     - tone near k·fs/16 seen by the offset test
   * - 6
     - spread of the lane powers (tone near k·fs/32)
   * - 7
     - near fs/2
   * - 8
     - near DC
   * - 9
     - commit held by the snapshot lock

Statistics timing
~~~~~~~~~~~~~~~~~

Input word n is presented in cycle n and appears on the statistics tap in
cycle n+6. The statistics registers and WINDOW_COUNT follow it as below,
where "from cycle c" means that a register contains the new value in cycle c
and every later cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Statistic
     - Includes word n or the window at word n
   * - STAT_M, STAT_COUNT
     - from cycle n+8 exactly, not in cycle n+7
   * - STAT_CONC_BLOCKS, STAT_CONC_SUM, STAT_CONC_SQ
     - a block whose last word is n, from cycle n+40 at the latest; the three
       may change in different cycles before that, and STAT_CONC_SQ may pass
       through partial sums of the block's square
   * - STAT_P, STAT_R, STAT_CLIP, WINDOW_COUNT
     - from cycle n+48 at the latest; WINDOW_COUNT counts a window only once
       its products are in the lane RAM

The values therefore agree with one another once the accumulation has
ended (WINDOW_COUNT equal to 2^LOG_WINDOWS) and 48 cycles have passed. A
read that is made while
windows are still arriving may combine sums of different windows.

Loop update timing
~~~~~~~~~~~~~~~~~~

In TRACK, an accumulation whose last window is at word n_last starts a loop
update in cycle ``u0 = n_last + 48``. The update's commit takes effect in
cycle ``a = n_last + 8192``, or, if the snapshot lock is held in that cycle,
in the first later cycle in which it is not. The lock is held from the cycle
after a SNAPSHOT write completes, one cycle before ``STATUS.SNAP_LOCK`` reads
1, until ``STATUS.SNAP_LOCK`` reads 0 again. While the commit waits, the
REASON field of every HEALTH register reads 9 from the first cycle in which
the commit could take effect up to and including the commit cycle, and
LEARNED keeps its value. ``STATUS.UPDATE_BUSY`` reads 1 from cycle u0 up to
and including cycle a+4. UPDATE_COUNT, GEAR, the HEALTH fields and the
IRQ_STATUS bits of the update change at the end of cycle a, and the next
accumulation starts in cycle a.

The update reads each configuration field in one cycle of its program and
keeps what it needs of it. A field is read as the register holds it during
that cycle: a write that completes in cycle c-1 or earlier is seen, and one
that completes in cycle c is not.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Fields read
   * - u0 + 256
     - UPDATE_CFG.LOOP_ENABLE, CLIP_SHIFT, POWER_FLOOR and the four fields
       of FREEZE_CFG (every field of the update tests)
   * - u0 + 1024
     - OFFSET_STEP and OFFSET_STEP_MAX
   * - u0 + 2560
     - GAIN_STEP and GAIN_STEP_MAX
   * - u0 + 4096
     - SKEW_STEP and SKEW_STEP_MAX
   * - u0 + 7936
     - CONV_CFG and DIV_CFG

As an example, for a last window at n_last = 100,000 the update starts in
cycle 100,048 and reads GAIN_STEP in cycle 102,608. A GAIN_STEP write that
completes in cycle 102,607 sets the gain loop's step of this update, and one
that completes in cycle 102,608 takes effect from the next update.

LOG_WINDOWS and QUAL_LEVEL are taken when an accumulation starts. A loop's
gear advance at the commit uses its step fields as read in its cycle.
Unless snapshot walks delay the phases (below), the SHADOW registers are
written by the update between cycles u0 + 1024 and u0 + 7935, each loop's
sixteen values from the cycle its step fields are read up to the next cycle
of the table, and are fixed from cycle u0 + 7936 until the commit. When the
phases are delayed, a loop's writes end with its phase. A SHADOW read inside
a loop's slot may return any intermediate value of that loop.

A bank read of the update waits while a CRC walk holds the bank's read port,
so every snapshot walk (48 cycles) during a phase that reads the bank delays
that phase. The tests phase, which reads the sixteen active offsets, ends
with 325 cycles of its slot to spare, and the three loop phases have more.
Every slot therefore absorbs six snapshot walks without any change to the
timing above. With more walks in one slot a phase can run past the start of
the next slot, and the next phase then starts late. Each field is still read
in its cycle of the table, and the commit is requested in cycle
n_last + 8192 or when the update's last phase has ended, whichever is later.
While the commit is delayed this way the REASON fields keep their old values
(REASON 9 marks only a commit held by the snapshot lock).

Commands
--------

CMD is written with exactly one of bits 4:0 set, and bits 31:5 are ignored.
A write with none of bits 4:0 set does nothing and completes without error.

COMMIT copies the shadow bank into the active bank with the timing of the
coefficient bank section. It is allowed only in FOREGROUND without the
snapshot lock.

SOFT_RESET is described under Resets. It is allowed in every mode.

SNAPSHOT takes a consistent copy of the active bank for the host. It is
allowed in every mode while the lock is not held. If the write completes in
cycle a, ``STATUS.SNAP_LOCK`` reads 1 from cycle a+2, and a loop commit
waits while the lock is held (see *Loop update timing*). The block walks the
48 active coefficients, one per cycle, and computes their CRC. SNAP_CRC is
loaded and ``STATUS.SNAP_VALID`` is set no later than cycle a+52. The host then reads the ACTIVE registers and SNAP_CRC
at leisure and writes RELEASE. Statistics keep accumulating while the lock is
held, and an update that completes meanwhile writes the shadow bank and waits
with its commit until the release.

RELEASE clears the snapshot lock and SNAP_VALID at the end of cycle a+1. It is
allowed in every mode and does nothing without a lock. A RELEASE or SOFT_RESET
that acts at the end of cycle s+51 or earlier, for a SNAPSHOT that completed
in cycle s, abandons the snapshot: SNAP_VALID is not set and SNAP_CRC keeps
its last value.

RESTORE commits a set that the host has loaded into the shadow bank, but only
if its CRC equals RESTORE_CRC. It is allowed only in FOREGROUND without the
snapshot lock. If the write completes in cycle a, ``STATUS.RESTORE_BUSY``
reads 1 from cycle a+1 to cycle a+49. The block reads the 48 shadow
coefficients in cycles a+1 to a+48 and decides in cycle a+49, against
RESTORE_CRC as it holds in that cycle. On a match the commit acts as if a
COMMIT had completed in cycle a+48: the commit window runs from a+49 to a+52
and output words from cycle a+55 use the restored set. On a mismatch,
IRQ_STATUS.RESTORE_ERROR is set and the shadow bank is reloaded from the
active bank at the end of cycle a+49, and nothing else changes.

The CRC is CRC-32 with the polynomial 0x04C11DB7, initial value 0xFFFFFFFF,
no reflection and no final inversion. It is computed over 48 16-bit words,
most significant bit first: the offsets of lanes 0 to 15, then the gains,
then the skews, each sign-extended from its field to 16 bits. As an example,
an all-zero bank gives the CRC of 96 zero bytes.

Interrupt
---------

IRQ_STATUS bits are set by events of the calibration side and of RESTORE, and
cleared by writing 1 to them. A bit that is set and cleared in the same cycle
stays set. ``irq`` is a register: in cycle c+1 it is high exactly when
``IRQ_STATUS & IRQ_ENABLE`` was non-zero in cycle c.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0, 1, 2
     - The offset, gain or skew loop's converged flag rose
   * - 4, 5, 6
     - The offset, gain or skew loop's diverged flag rose
   * - 8
     - A RESTORE found a CRC mismatch
   * - 9
     - No update completed within STARVE_LIMIT
   * - 10
     - An update completed

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Shadow write against a commit window or restore check
     - The write is held with PREADY low until the window and the check have
       ended, then performed. The active bank only ever receives a set that
       was committed.
   * - COMMIT, SOFT_RESET, SNAPSHOT, RELEASE or RESTORE against a commit window
       or restore check
     - The CMD write is held until both have ended, then performed. A soft
       reset therefore never splits a commit.
   * - MODE_REQ against a commit window, restore check or loop update in its
       compute or commit step
     - The write is held during a commit window or restore check. Otherwise it
       completes at once and the mode in force changes at the next safe
       point, with the shadow reload, if any, at the same edge.
   * - Loop commit against the snapshot lock
     - The commit waits for RELEASE. The shadow bank keeps the loop's values
       and no other update starts until the commit has been made.
   * - COMMIT or RESTORE against the snapshot lock
     - PSLVERR, nothing done.
   * - SOFT_RESET against an accumulation or loop update in progress
     - The accumulation and the update are discarded and the shadow bank is
       reloaded from the active bank.
   * - Coefficient read against a CRC walk or loop bank read
     - The read is held until the bank's read port is free.
   * - SHADOW write with exactly one of PSTRB[1:0] high against a CRC walk or
       loop bank read
     - The write is held until the bank's read port is free, then merged
       with the current value. Writes with both or neither of PSTRB[1:0]
       high need no merge read and are not held by this rule.
   * - Calibration event and a W1C write to the same IRQ_STATUS bit
     - The bit stays set.
   * - STAT_P or STAT_R read against a window being accumulated or a loop
       pass over the lane RAM
     - The read is held until the RAM port is free. A window is accumulated
       in at most 32 port cycles and windows start at least 32 cycles apart.
       The capture schedule never draws the minimum spacing more than four
       times in a row, so the port is free at least once in every 192
       cycles, and the read completes at most 192 cycles after its access
       phase starts.
   * - APB access in the first cycle after ``rst_n`` or a soft reset
     - Completes with its usual timing and sees the reset values.

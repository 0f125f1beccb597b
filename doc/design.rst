Pecos-TIADC design description
==============================

This document describes how the block is built. What it does at its ports is
specified in *Pecos-TIADC interface specification*, and how it learns is
specified in *Pecos-TIADC calibration algorithm*.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``tic_top``
     - Flat ports, unit wiring
   * - ``tic_datapath``
     - The correction path: sixteen lanes, the u delay line, the statistics
       tap and the valid and clip pipelines
   * - ``tic_input``
     - Stage 0: input register, zeroing of invalid words, raw clip flag
   * - ``tic_lane``
     - Stage 1 of one lane: gain product with the offset as an extra row
   * - ``tic_skew_diff``
     - Stage 3 of one lane: the canonical-signed-digit differentiator
   * - ``tic_skew_mac``
     - Stages 4 and 5 of one lane: skew product with u as an extra row,
       rounding, saturation and the output register
   * - ``tic_coef_bank``
     - Shadow and active coefficient copies, commit with the delayed skew
       copy, bypass forcing, one read port
   * - ``tic_regs``
     - APB4 completer, register file, interrupt
   * - ``tic_seq``
     - Modes and safe points, commands, commit window, shadow reloads,
       snapshot and restore
   * - ``tic_crc``
     - CRC-32 step over one 16-bit coefficient word
   * - ``tic_qualifier``
     - Good flags and hold-offs, qualified words, the registered tap, the
       concentration detector
   * - ``tic_capture``
     - Capture LFSR and candidates, accumulation start and end, the capture
       register with a lane pointer and the level saturation of the two lanes
       it picks, the clip count
   * - ``tic_lane_sums``
     - Full-rate lane sums M in narrow per-lane parts with one shared fold
       adder, and their word count C
   * - ``tic_stats``
     - Window products on the shared multiplier, the read-modify-write of the
       two lane RAM halves, their port arbitration, the host's statistics
       reads, WINDOW_COUNT
   * - ``tic_ram_sp``
     - One-port RAM wrapper: a behavioural array in simulation, as many
       ``fakeram_32x46`` macros as its width needs in synthesis (one for each
       lane RAM half)
   * - ``tic_loop``
     - Loop engine: update tests, test results, commit request, shadow
       writes, monitors and health
   * - ``tic_loop_program``
     - Loop engine program: states, stages and the operation of every cycle
   * - ``tic_loop_calc``
     - Loop engine datapath: accumulator, limb multiplies on the shared
       multiplier, stepped shifts, the leading-one detector and the error
       window
   * - ``tic_loop_add``
     - Carry-select adder of the loop datapath, ripple blocks
   * - ``tic_loop_step``
     - Loop engine step pipeline: dither LFSR, shift, clamp, leakage and
       range
   * - ``tic_loop_status``
     - Loop health, gear counts and UPDATE_COUNT
   * - ``tic_monitor``
     - Convergence and divergence monitors per loop, the starvation counter
   * - ``tic_clock_gate``
     - Clock gate wrapper: the platform's integrated clock gate in
       synthesis, a latch and an AND gate otherwise
   * - ``tic_ripple_add``, ``tic_full_adder``
     - Ripple-carry adder, one full adder module per bit, the last adder of
       every correction stage and the wide adds of the calibration side
   * - ``tic_carry_chain``, ``tic_majority``
     - Carry out of an add, one majority module per bit, used as a
       comparator and for the rounded-off columns of a correction stage
   * - ``tic_csa_tree``
     - Carry-save tree and last adder of a correction stage, shaped at
       elaboration by ``tic_csa_tree_pkg`` from the masks of its input rows
   * - ``tic_csa``
     - One carry-save compressor over a window of whole words, with masks
       of the columns its rows can occupy
   * - ``tic_booth_row``
     - One radix-4 Booth row of the gain or skew product
   * - ``tic_array_multiplier``
     - The shared 14 x 14 signed multiplier, a Baugh-Wooley array

Units talk through SystemVerilog interfaces: ``tic_apb_if`` (top to register
block), ``tic_host_if`` (register block to sequencer), ``tic_bank_if``
(sequencer to bank), ``tic_coef_if`` (bank to correction path),
``tic_tap_if`` (correction path to the calibration side), ``tic_stat_rd_if``
(register block to statistics engine), ``tic_cal_ctrl_if`` (sequencer to the
calibration side), ``tic_word_if`` (qualifier to capture and lane sums),
``tic_window_if`` (capture to statistics engine), ``tic_stat_loop_if``
(statistics engine to the loop engine) and ``tic_loop_if`` (loop engine to
sequencer).

Correction pipeline
-------------------

A word presented in cycle c moves through six register stages and leaves in
cycle c+6.

.. list-table::
   :header-rows: 1

   * - Stage
     - Register loaded at the end of
     - Work
   * - 0
     - c
     - Input word, forced to zero when invalid or in reset
   * - 1
     - c+1
     - ``u = (64x + p - o + 3) >>> 2`` in one Booth tree per lane, the
       gain rows cut at 2^-6 LSB
   * - 2
     - c+2
     - Wait for the next word's u
   * - 3
     - c+3
     - Differentiator over ``r`` of words c-1, c and c+1, rows cut at
       4 LSB/Ts, rounded to ``dr``
   * - 4
     - c+4
     - ``a = 16u + q + 33`` in one Booth tree per lane, the skew rows cut at
       2^-8 LSB, upper bits kept
   * - 5
     - c+5
     - Saturation, zeroing of invalid words, output register

The differentiator is why stage 2 exists. Lanes 8 to 15 of word c need u of
word c+1, which stage 1 produces a cycle later, so every word waits one
cycle. The u registers of stages 1, 2 and 3 then hold words c+1, c and c-1,
and the 32 samples around word c are cut from them directly. The same
registers carry u on to the skew product, so the delay line does double duty.

The offset enters the gain product as an extra row and u enters the skew
product as an extra row, so each stage has one carry-save tree and one
carry-propagate adder. The sign corrections of all rows are folded into one
constant row.

The three stages share one tree, ``tic_csa_tree``. A stage builds its rows
and gives the tree the row count, the word width, the number of rounded-off
columns and two masks, the columns of each row that can be non-zero and the
constant ones of the sign row. Everything else is worked out from these by
the constant functions of ``tic_csa_tree_pkg``. The trees are written on
whole words. Every level takes its rows three at a time into ``tic_csa``,
which forms ``s = a ^ b ^ c`` and the majority, and the tree places the
majority one column up as the carry row. Rows left over pass to the next
level, so 8 rows take four levels in the gain stage, 29 take eight in the
differentiator and 7 take four in the skew product. The last two rows go to
one ripple adder (``tic_ripple_add``), and the columns below the registered
bits only feed its carry in through ``tic_carry_chain``. Booth rows are
selected in ``tic_booth_row``, one module per row.

The flow keeps every module and carries no constant across a module port, so
a compressor over the whole word would keep a full adder in columns that are
always zero, and a bit that only passes through a kept module comes out as a
buffer. The tree therefore works out at elaboration which columns of each
row can be non-zero and which are constant ones, level by level, and gives
every compressor only the columns where two of its rows or more meet, with
those masks as parameters. The single bits around that window pass by as
wires. The tree is a kept module too, so it also tracks where every bit of
every level comes from, and the adder sits inside it. A bit that passes the
whole tree by then goes straight from the tree's input port to the adder's,
which costs no buffer, where leaving the tree as part of a row would cost
one. A constant at the port of a compressor or of the adder is taken from an
input bit that holds it (a zero column of the rows, or the sign row for a
one), so the tree needs no tie cell of its own. The shared tree maps to the
same cells as the three trees written out in each stage did. The masks are
a superset of the live columns, so a wrong mask would show up as a wrong sum
in ``random_coef`` rather than as lost area. The same
trees written inline, as plain XOR and majority logic in the stage, came to
514 cells for one gain stage against 454 as kept modules, because the
speed-oriented mapper restructures the inline logic together with the Booth
selection. In the netlist every compressor maps to XOR, XNOR and majority
cells, with no carry lookahead, and the only carry chains are the ripple
adders. Both products take their digits from one Booth recoder,
``booth_recode`` in ``tic_pkg``. The skew product asks it for the digits of
``-ta``, which it forms by inverting each group of three bits, so ``-ta``
itself is never formed (for ta = -512 it would not fit ten bits). A digit counts as negative only when it is non-zero,
because a floored row of all ones would otherwise add -1. We chose latency 6
over the 8 the requirements allow because every extra stage costs 16 lanes
of u.

The statistics tap is formed from the output register with no extra
register, since the calibration side registers what it captures.

Error budget
------------

The formats of the correction path come from an error budget. The path's own
contribution must stay at least 10 dB under each requirement target, so image
spurs at or below -82 dBFS and offset spurs at or below -95 dBFS, for -1 dBFS
tones from 0.02 to 0.40 fs and for -6 dBFS noise over 0.05 to 0.40 fs. We
start from range-edge mismatch (±32 LSB, ±3% and ±1 ps, two lanes at the
extremes, lane mean zero) with ideal coefficients, that is, the mismatch
inverted and rounded to the bank's own grids. The targets cover spurs only,
so we add a noise figure of our own: in the lane with 1 ps of skew, the
rounding noise of the path, output rounding included, stays 10 dB under the
converter's quantization noise of 0.289 LSB rms, at or below 0.091 LSB rms.

Every share comes from first-order theory. A residual lane error
``e[l] = g[l] + j w t[l]`` puts ``|E[k]| / 16`` of the tone at
``f + k fs/16``, with E the DFT of e over the sixteen lanes, and a residual
lane offset ``o[l]`` puts a sine of amplitude up to ``2 |O[k]| / 16`` at
``k fs/16``. Two factors turn a per-lane error into a spur:

* errors spread independently and uniformly over a step q, as a coefficient
  grid leaves them, give ``max |E[k]| / 16`` under 0.229 q in 99.9% of draws;
* the range-edge pattern gives ``max |T[k]| / 16`` under 0.499 times its
  extreme value in 99.9% of draws.

Image and offset shares are added as amplitudes, which covers their worst
alignment, and noise shares in power. A -82 dBFS image is 8.9e-5 of the tone,
and a -95 dBFS offset spur is a sine of 0.036 LSB.

.. list-table::
   :header-rows: 1
   :widths: 24 20 18 38

   * - Rounding point
     - Format
     - Share
     - Derivation
   * - Applied gain grid
     - ``g >>> 2``, 2^-14
     - image -98.1 dBFS
     - 0.229 × 2^-14 = 1.4e-5
   * - Applied skew grid
     - ``t >>> 2``, 2^-16 Ts
     - image -102.1 dBFS
     - 0.229 × 2^-16 × 2π × 0.40 = 8.8e-6
   * - Differentiator flatness
     - 8 taps, 14 digits
     - image -87.7 dBFS
     - 0.499 × 0.00576 Ts × 0.0161 = 4.6e-5, where 0.0161 is the largest
       ``w |D(w) / (256 w K) - 1|`` with the minimax K, reached at 0.38 and
       0.40 fs
   * - Image total
     -
     - -84.2 dBFS
     - 6.9e-5
   * - Offset grid
     - ``o``, 2^-6 LSB
     - offset -109.1 dBFS
     - 2 × 0.229 × 2^-6 = 0.0072 LSB
   * - Gain product cut
     - columns below 2^-6 LSB
     - offset -106.4 dBFS
     - A row with a non-zero digit loses ``(2^k - 1) / 2^(k+1)`` of the kept
       LSB on average and a zero row nothing, so the loss follows the lane's
       digits: 2 × 0.313 × 2^-6 = 0.0098 LSB
   * - Skew product cut
     - columns below 2^-8 LSB
     - offset -119.9 dBFS
     - As above, 2 × 0.265 × 2^-8 = 0.0021 LSB
   * - Derivative rounding
     - ``dr = d >>> 1``, 8 LSB/Ts
     - offset -105.0 dBFS
     - ``d`` comes in whole halves of the ``dr`` LSB, so rounding half up
       adds 2 LSB/Ts to every derivative, which the skew turns into a lane
       offset: 2 × 0.499 × 0.00576 × 2 = 0.0115 LSB
   * - Offset total
     -
     - -96.5 dBFS
     - 0.0305 LSB
   * - Floor of ``u``
     - 1/16 LSB
     - 0.018 LSB rms
     - 2^-4 / √12
   * - Floor of ``r``
     - 8 LSB
     - 0.021 LSB rms
     - 8 / √12 × 1.615 × 0.00576, where 1.615 is
       ``sqrt(2 sum h_j^2) / 256``
   * - Differentiator row cut
     - 4 LSB/Ts
     - 0.033 LSB rms
     - Twelve digits lose two fractions each: √(24 / 12) × 4 × 0.00576
   * - Rounding of ``dr``
     - 8 LSB/Ts
     - 0.013 LSB rms
     - 8 / √12 × 0.00576
   * - Product cuts
     -
     - 0.008 LSB rms
     - Gain rows √(3 / 12) × 2^-6, skew rows √(2 / 12) × 2^-8
   * - Output rounding
     - 1/4 LSB
     - 0.072 LSB rms
     - 2^-2 / √12
   * - Noise total
     -
     - 0.085 LSB rms
     - 10.6 dB under 0.289 LSB

Roundings that are not listed under images (the floors, cuts and the output
rounding) are uncorrelated with the signal to first order and land in the
image bins mostly as part of the noise floor. They do leave a small image of
their own, though. With ideal coefficients for an alternating +-+- pattern of
±1 ps skew and a -1 dBFS tone at 0.10 fs, the difference between the integer
equations and the same equations without internal rounding has an image of
-105.0 dBFS at f + fs/2. The level depends on the exact skew values, but it
stays far under the -82 dBFS image share.

The differentiator sets the image total. Seven taps can hold the ±1%
flatness (±0.94% with 13 digits), but their error at 0.40 fs is 0.0236 and
the image total would reach -81.8 dBFS. The eight taps 257, -116, 64, -36,
20, -10, 4, -1 need 14 digits and keep their weighted error, with K chosen
by minimax, to 0.0161 at the band edge, where w weights it most.

The budget takes random lane patterns. With every lane at the edge of its
range, some skew patterns do worse. An alternating ±1 ps pattern puts the
whole flatness error on one image, -81.4 dBFS at 0.40 fs, and a ++-- pattern
at 0.40 fs reaches -78.7 dBFS through a second-order term that no choice of
K removes: the differentiator works on the skewed stream, so the correction
itself carries a small skew error. These are the worst legal cases, still
6.7 dB under the -72 dBFS target, and the oracle runs them as listed known
issues against the path's -82 dBFS share. Offsets have a worst pattern too.
The truncated gain rows lose 0 to 2.2 units of 2^-6 LSB depending on each
lane's Booth digits, and the rounding of ``dr`` adds a bias that follows
each lane's skew. A period-4 pattern of gains and skews with offsets of
±31 LSB, found by a random search with the bit-exact equations, leaves a
-94.9 dBFS offset spur at fs/2 with host-loaded ideal coefficients, just
over the -95 dBFS share. The oracle runs it as a listed known issue. In
TRACK the offset loop measures after the path and absorbs these offsets.

The gain is applied on 10 bits and the skew on 10 bits because both need five
Booth digits from 9 bits up, so the tenth bit costs no row. An 8-bit gain
(four digits) would put the gain grid at -86.1 dBFS and break the image total.
The offset is applied at the bank's 2^-6 LSB, since its row costs only 13
bits and a coarser grid would take most of the offset budget. The
differentiator works on ``u`` floored to 8 LSB because only its rows above
the cut grow with the width of ``r``. Floored to 16 LSB it would save four
partial-product bits and take the noise total to 0.093 LSB rms.

``dv/pymodel/budget.py`` evaluates the equations of the interface
specification in integer arithmetic. Over 32 range-edge seeds of 8,192 words
the worst tone image is -86.4 dBFS (0.40 fs), the worst tone offset spur
-101.2 dBFS, and the noise case reaches -97.3 dBFS image and -102.2 dBFS
offset by residual fit. The worst lane carries 0.090 LSB rms of rounding
noise against the budget's 0.085, so the noise figure has little margin left.
Zero coefficients give exactly ``4x``, and every intermediate value stays
within its width for full-scale input alternating along the stream with
coefficients at their range ends.

Area. The count below takes 4.5 cells per partial-product bit and one cell
per flop, and it leaves out Booth selection and the fast carry-propagate
adders, which synthesis will add.

.. list-table::
   :header-rows: 1

   * - Per lane
     - Partial-product bits
     - Flops
     - Cells
   * - Gain and offset, stage 1
     - 79
     - 29 (``x``, ``u``)
     - 385
   * - Differentiator, stages 2 and 3
     - 180
     - 46 (two ``u``, ``dr``)
     - 856
   * - Skew product and output, stages 4 and 5
     - 83
     - 29
     - 403
   * - Total
     - 342
     - 104
     - 1,643

The gain stage was synthesised alone first (``make synth TOP=tic_lane``)
to choose how the trees are written. The same arithmetic came to 775 cells
with word-level sums, 514 with the trees written inline as XOR and majority
logic, 454 with every compressor a kept module, 438 with every Booth row a
kept module as well, and 398 once each Booth row was one expression on its
output port, because the flow puts a buffer between a named internal word
and the port it is assigned to. The plan's 385 cells leave out the Booth
selection (about 100 cells) and the ripple adder (53).

``make synth`` of the whole block maps it onto ASAP7 and counts cells by
unit. The last whole-block run was made before the two last changes to the
correction path (the Booth rows written as one expression, and the inverted
samples of the differentiator formed once in the datapath). The final lane
units were then synthesised alone with ``make synth TOP=<unit>``, which gave
the same count as the whole-block run for the gain stage before those
changes. The datapath and the bank have interface ports and cannot be
synthesised alone.

.. list-table::
   :header-rows: 1

   * - Unit
     - Plan per lane
     - Whole block, per instance
     - Whole block, 16 lanes
     - Final unit alone, per instance
   * - ``tic_lane``
     - 385
     - 438
     - 7,008
     - 398
   * - ``tic_skew_diff``
     - 856
     - 675
     - 10,800
     - 610
   * - ``tic_skew_mac``
     - 403
     - 500
     - 8,000
     - 447
   * - ``tic_input``
     -
     -
     - 578
     -
   * - ``tic_datapath``, with the u delay line and the tap
     -
     -
     - 27,245
     -

In that run the path and the bank (4,090 cells) came to 31,335 cells
against their share of 30,000, and the whole block to 55,836 cells. The
whole-block run of the final RTL, with the statistics side, register block
and loop changes merged, gives the lanes 6,368 cells (398 per lane), the
differentiators 9,760 (610), the skew products 7,184 (449), the input stage
572 and the datapath 25,065 in all. With the bank at 4,221 the path and the
bank come to 29,286 cells, inside their share of 30,000. That run predates
the shared tree. Synthesised alone after it, the gain stage and the
differentiator keep their 398 and 610 cells, and the skew product comes to
447, two fewer, because the mapper lays out its Booth recoder and saturation
a little differently. Each unit keeps its worst setup slack (``make synth
TOP=<unit>``).

The worst setup slack at the slow corner is 193.1 ps in the final run, from
the loop program's state through the operand selects and the adder to the
test flag.
The correction path's worst stage, from the mode through the bank's bypass
gate into the gain stage's tree and ripple adder, has 1,113.6 ps left, so
the ripple adder is the cheapest carry-propagate adder that fits every stage
and no faster one is used. Its 17 bits take about 780 ps of the gain stage.

The differentiator is the largest unit. Its 28 rows of floored samples hold
174 partial-product bits, which take 147 full adders, and forming the eight
differences first would not help: the eight subtractors cost about 80 full
adders of their own, and the 14 rows of 11-bit differences still hold about
100 bits. The samples reach it with their sign bit inverted and inverted
whole, formed once in the datapath for the sixteen lanes that read each of
the 32 window samples, which saves about 700 inverters against forming them
in every lane. The delay line of u already carries only what is read: the
skew product needs the whole of u three stages after it is formed, and the
differentiator reads the floored bits from the same registers.

The error budget was left as it is. The partial-product bits per lane stay
at 342, and the bank keeps its full-width active copy, because the loop
engine reads the active copy through the bank's read port and the
register map shows it, so narrowing it would change the loop's arithmetic
and the ACTIVE registers.

The longest top-level test, ``random_coef``, runs 400,000 cycles. On the
shared build machine, with about 30 jobs on 8 cores, the harness ran
35,500 cycles per second with the word-level sums and 29,300 with
the whole-word trees, the best of three runs each. The earlier bit-level tree
ran about a tenth as fast, because it walked a table of nodes in a function
every cycle. The whole-word trees are a few word operations per level. We
did not measure how the remaining 17 % splits between the trees and the
ripple adders, whose full adders Verilator evaluates bit by bit.

Coefficient bank and commit
---------------------------

A commit pulse in cycle p loads the active offsets and gains at the end of p
and the active skews at the end of p+3. Stage 1 reads offsets and gains in
cycle c+1 and stage 4 reads skews in cycle c+4. Input word p therefore
reads the new offsets and gains in cycle p+1 and the new skews in cycle p+4,
so it is the first word corrected with the new set, and every lane switches
on the same word. While the skew copy is pending the bank reports busy, and
the sequencer keeps the shadow copy unchanged by holding host writes and
deferring reloads.

In BYPASS the bank forces its outputs to zero: offsets and gains from the
cycle the mode is in force, skews three cycles later, following the same
stage distance. The correction path never sees a mode.

Host side
---------

The register block decodes APB and keeps the configuration. The sequencer
owns the bank: it turns CMD pulses into commits, reloads, CRC walks and the
soft reset, and changes the mode in force only at a safe point. The bank
has one read port, shared by the CRC walk, the loop engine and host
readback in that order, and the register block holds a coefficient read
with PREADY low while the walk or the loop owns the port.

Register block. The 32 words below 0x080 are slots of one table, which
gives for each slot the bits held in the block and their reset values. Only
the defined bits of a field are flops, 333 of them for the configuration,
MODE_REQ, IRQ_ENABLE and RESTORE_CRC. Each byte of a slot that holds any
bits loads behind its own clock gate, enabled by a clean write to the slot
with that byte's strobe, so a partial write needs neither a hold
multiplexer nor a merge with the current value. The gates are open while
``rst_n`` is low and the data path then carries the reset image, so these
flops have no reset gate either. A value that another unit holds is read
from that unit: the mode in force, the snapshot lock, SNAP_VALID and SNAP_CRC
from the sequencer, the health fields, UPDATE_COUNT and the gear counts from
the loop engine, WINDOW_COUNT (17 bits) from the statistics engine.

Every read source goes through one AND-OR tree, selected one-hot by the
decoded address, into the 32-bit PRDATA register. That register loads behind
a clock gate in the cycle that takes the read and has no reset, because
PRDATA shows it only in the completing cycle. A SHADOW write with one of
PSTRB[1:0] merges the other byte from the bank's read port directly, not
through the read tree. IRQ_STATUS holds the nine defined bits.

Sequencer. One 6-bit phase counter times both walks. A snapshot is in
progress while the lock is held and SNAP_VALID is clear, so it needs no
state of its own. It reads words 0 to 47 in phases 0 to 47 (cycles a+2 to
a+49), waits in phases 48 and 49 and publishes at the end of a+51. A
restore reads its first word in the cycle of the command pulse and the rest
in phases 1 to 47, and it decides in phase 48. The phase is the kind and
lane of the word read, so the walk address needs no decoding. A RELEASE or
soft reset during a snapshot clears the phase, the lock and SNAP_VALID,
which abandons it. The CRC register and SNAP_CRC sit behind clock gates.
The CRC restarts from all ones while no walk runs and clears to zero during
reset, and SNAP_CRC, whose gate is open in reset, takes that zero as its
reset value.

``make synth`` gives the two units as below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Budget
     - Earlier version
     - This version
   * - ``tic_regs``
     - 1,200
     - 2,668
     - 1,718
   * - ``tic_seq`` with ``tic_crc``
     - 500
     - 684
     - 486 (CRC 217)

The sequencer is inside its budget. It holds 75 flops (the CRC, SNAP_CRC,
the phase, the mode, the lock, SNAP_VALID and the loop grant), and its CRC
step over a 16-bit word maps to about 150 XOR cells.

The register block is over its budget. The specification makes it hold 381
flops: 290 configuration bits, MODE_REQ, IRQ_ENABLE, the nine IRQ_STATUS
bits, RESTORE_CRC, ``irq``, the five command pulses and the PRDATA register
with its ready flag. At about 1.5 cells a flop that is about 570 cells, and
the read tree selects among 596 source bits at about one cell each, so the
function costs about 1,170 cells before address decode and write enables.
With every module kept, the 52 byte clock gates took 104 cells, because
the gate wrapper tied its test enable low through a tie cell of its own,
and a further 324 cells were buffers that the mapper put between the
configuration, MODE_REQ and RESTORE_CRC flops and the output bits that they
drive. In the flat netlist of ``make synth`` both are gone (see Synthesis).
Counted as a kept unit (``make synth KEEP_UNITS=1``) the block still
carries the output buffers, so its figure there overstates what it adds to
the block.

Calibration side
----------------

The calibration side watches the statistics tap in TRACK and gathers the
statistics of one accumulation. The loop engine then reads them, writes a new
shadow set and commits it, and the commit starts the next accumulation.

The sequencer tells the calibration side three things through
``tic_cal_ctrl_if``: whether TRACK is in force, the soft reset pulse, and
``acc_start``, which is high in the cycle r in which an accumulation starts.
A start and a soft reset clear every statistic at the end of that cycle and
flush every flag still in flight, because those words belong to the old
accumulation.

How a word moves
~~~~~~~~~~~~~~~~

Input word n is followed through the units as below. Every step is a
register stage, so the only arithmetic in any cycle is one add or one
multiply.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Work on word n
   * - n
     - ``tic_qualifier``
     - good flag from ``adc_valid``, ``rx_window`` and the hold-off counters,
       registered
   * - n
     - ``tic_capture``
     - word open for the accumulation, candidate test, five LFSR steps at a
       candidate
   * - n+3
     - ``tic_qualifier``, ``tic_capture``
     - good flags of words n-1 to n+2 known: qualified, window kept, counted,
       kept windows counted against N
   * - n+6
     - ``tic_datapath``
     - statistics tap of word n
   * - n+7
     - ``tic_qualifier``
     - tap registered; lane sums, C and the block sum of the concentration
       detector take word n; the capture register takes lanes 0 to 15
   * - n+8
     - ``tic_capture``
     - lane 0 of word n+1 into the capture register, clip count, window
       handed to the statistics engine (cycle T below)
   * - T to T+31
     - ``tic_stats``
     - the 32 products, one per cycle, the capture's lane pointer moving
       down one lane after each pair product
   * - T+1 to T+33
     - ``tic_stats``
     - read and write of each product's lane RAM word; WINDOW_COUNT counts
       the window from T+34

So STAT_M and STAT_COUNT include word n from cycle n+8, and WINDOW_COUNT,
STAT_P and STAT_R include a window at word n from cycle n+42. The clip count
changes in cycle n+9, and the concentration sums of a block ending at word n
by cycle n+21.

The hold-off counters take the HOLDOFF field at the edge or strobe, and
overlapping hold-offs merge. LOG_WINDOWS and QUAL_LEVEL are taken in cycle r.
Because the kept decision for word n is made in cycle n+3 and candidates are
at least 32 words apart, the N-th kept window closes the accumulation long
before the next candidate is due. When the mode in force leaves TRACK at
the end of cycle m, the accumulation is closed after word m, and the words
up to m still run to the end of the pipeline.

Lane sums
~~~~~~~~~

Each lane adds its tap sample into a 16-bit low part and a 2-bit carry, which
together hold an 18-bit signed value, and keeps a 15-bit high part beside
them. One shared 15-bit adder visits one lane per cycle in turn and adds that
lane's carry into its high part, so every lane is folded once in 16 cycles
and

.. code-block:: text

   M[l] = high[l] * 2^16 + low[l] + carry[l] * 2^16

A lane that is folded in a cycle in which a word is added adds with its
carry taken as zero, because the fold moves the carry at the same edge.

The low part is sized so that it cannot overflow twice between two folds.
After a fold the low part holds a value from 0 to 2^16 - 1 and the carry is
that of the word added in the same cycle, and the next fold comes 16 words
later at the most. A tap sample is at most 4095 in size, so the 18-bit value
stays between -65,520 and 65,535 + 65,520 = 131,055, inside -2^16 to 2^17.
The low part therefore wraps at most once in either direction and the carry
is -1, 0 or +1. With 15 bits the low part could wrap twice.

The unit hands out ``lane_sum`` (high and low parts) and ``lane_carry``. A
host read of STAT_M adds the picked lane's carry in ``tic_stats``, one 15-bit
add after the lane select, so STAT_M is exact in every cycle from n+8. The
loop engine reads ``lane_sum`` alone, during an update. The last word of an
accumulation is taken in by cycle n_last + 8 and the update starts at
n_last + 48, while every carry is zero from the 17th cycle after the last
add, as ``tic_lane_sums_checker`` asserts. C counts beside the low parts.

Window products and the lane RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window arrives in cycle T = n+8 and owns the multiplier for 32 cycles.
Product i is selected in cycle T+i and leaves the multiplier register in
cycle T+i+2. Product 2l is the square of lane l and product 2l+1 its pair:

.. code-block:: text

   i = 2l:    v[l] * v[l]         square of lane l
   i = 2l+1:  v[l] * v[l+1]       pair of lane l

Both operands come from the two lanes of the capture register that its lane
pointer picks, and the register holds the raw tap samples. ``tic_stats`` asks
for a shift after every pair product, and the pointer then moves down one
lane, to lane 0 of word n+1 (captured in T) after the sixteenth. The operand
select is a single 2:1 choice between the square and the pair partner, and
only the two picked lanes are saturated at the level, in ``tic_capture``.

The lane RAM is two one-port RAMs of 16 words, the P half (40 bits) and the R
half (41 bits). Product i is added to the old sum of its lane and half: the
half is read in cycle T+i+1, and in T+i+2 the one 41-bit adder adds the RAM
output to the product register and the sum is written back. Squares use the
P half and pairs the R half, so in every cycle of a window one half reads and
the other writes:

.. list-table::
   :header-rows: 1

   * - Cycle
     - P half
     - R half
   * - T+2l+1
     - read lane l
     - write lane l-1 (l > 0)
   * - T+2l+2
     - write lane l
     - read lane l

The first window of an accumulation writes without reading, its products
added to zero.

Why it keeps up. Each half is busy for 32 cycles per window, the P half from
T+1 to T+32 and the R half from T+2 to T+33. The next window arrives at T+32
at the earliest and uses the P half from T+33 and the R half from T+34, so
no window waits at any spacing. The capture register is loaded for the next
window in cycle T+31 at the earliest, after the last product's operands
were taken, and a capture in the cycle of a shift wins.

Port arbitration and host reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each half serves the window engine first, then the loop engine, then the
host. The loop engine reads and writes both halves at one lane in one cycle,
so it sees the 81-bit word of ``tic_stat_loop_if``. A host read of a STAT_P
word takes the P half and one of a STAT_R word the R half, in a free cycle
of that half, and the acknowledge follows one cycle later with the RAM
output, masked to zero until the first window of the accumulation has been
written. The other statistics sit in flops and are acknowledged in the cycle
of the request.

The loop engine may use the RAM halves and the multiplier while ``done`` is
high on ``tic_stat_loop_if``, which is from the cycle after the last window
has been written until the next start or until TRACK is left. The
multiplier's operands are 14 bits signed, one bit more than the tap, so the
loop can multiply 13-bit unsigned limbs as well as signed ones.

Lane RAM
~~~~~~~~

``tic_ram_sp`` has the timing of the ASAP7 fake RAM: ``ce`` enables a cycle,
``we`` writes, and ``rdata`` holds the addressed word in the cycle after an
enabled cycle and is undefined otherwise. In simulation and in the
elaboration check it is a behavioural array. Synthesis defines
``TIC_ASAP7_MACROS`` and builds each half from one ``fakeram_32x46`` macro
(32 words of 46 bits, 16 words and 40 or 41 bits used), which ``make lint``
also checks against the platform's model of the macro. Note that the
platform model ORs the write data into the stored word, so it does not serve
for simulation.

Capture and qualifier
~~~~~~~~~~~~~~~~~~~~~

The capture register keeps raw tap samples, behind one clock gate for lanes
0 to 15 (open at a capture only) and one for lane 0 of the next word. The
samples never move. A one-hot pointer of 17 flops picks lanes k and k+1 in
two AND-OR selects, which costs less than the 2:1 load-or-shift choice the
register had on each of its 208 bits. The level is taken at the start as 13 bits, and N as the mask of
bits 12 to 15 of N - 1, so the kept-window count is 16 bits and the last
window is found without a 17-bit compare. The clip count counts the raw clip
flags of the tap, which the tap samples do not show, so it stays a 17-bit
counter of windows beside the capture.

The concentration detector counts its words in one 17-bit counter whose bits
above the six of the block word count are J. The square of a block average
is formed by shift and add straight into BQ, one bit of the magnitude per
cycle: a 24-bit add of the shifted magnitude and a carry into the top 12
bits. BQ therefore passes through partial sums for up to 13 cycles after a
block ends, which the specification allows, and is final 21 cycles after the
block's last word.

Area of the statistics side
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requirements give the calibration side, register block included, less
than 10,000 cells, and the plan splits that figure by unit. The table gives
the cells below each unit in ``make synth`` of ``tic_top``, before and after
the changes described above, measured in one run for all four units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Plan
     - Before
     - Now
     - Lever
   * - ``tic_stats``
     - 2,000
     - 3,233
     - 2,627
     - one 41-bit adder for P and R, two RAM halves with no read register
       or product delay line, a 2:1 operand select (measured with a Booth
       multiplier, see below)
   * - ``tic_lane_sums``
     - 1,800
     - 2,625
     - 2,415
     - 16-bit low parts and 2-bit carries, one 15-bit fold adder
   * - ``tic_capture``
     - 700
     - 2,028
     - 1,288
     - raw samples shifted down to two saturators, N as a 4-bit mask
   * - ``tic_qualifier``
     - 800
     - 1,458
     - 1,275
     - the square added straight into BQ, one counter for J and the block
       words

The run measured a radix-4 Booth multiplier of 941 cells, which was then
taken back for the array of 829 cells (the run before), so the statistics
engine as committed should come to about 2,515. The block came to 67,626
cells in that run. All four units are still over their lines, and the count
below gives what each function costs at the minimum in this library, where
a flop is one cell, a kept full adder three, a clock gate two, and no 2:1 mux
cell is allowed.

* Lane sums. 551 flops (16 lanes of 16 + 2 + 15 bits, C and the fold
  index), 288 full adders in the lane adders (864 cells), one AND per bit to
  clear the low parts and carries (288), 33 clock gates (66), the fold adder
  (45) and its 17-bit lane select (about 140) come to about 1,950 before C's
  increment and buffering. The measured 2,415 is within 25 % of that.
* Capture. 328 flops, of which 221 hold the window. Loading or shifting the
  window costs two cells a bit (AND and AND-OR, about 420), and a static
  register with a 16-way operand select costs about the same. With the two
  saturators and the two counters the minimum is about 900.
* Qualifier. 393 flops, 209 of them the registered tap, which the lane sums
  need to change exactly in cycle n+8. The detector's adders hold 81 full
  adders (243 cells) and the two hold-offs about 130, so about 1,000.
* Statistics engine. The 14 x 14 multiplier (829), the read-modify-write
  adder (123), the host's read views, which pick one of 16 lane sums and six
  other registers into 32 bits (about 500), and about 120 flops come to
  about 1,600 before control.

With only the arithmetic cells kept (see Synthesis), ``make synth
KEEP_UNITS=1`` gives the units below, each kept whole with its content
flattened and its outputs buffered. The middle column is ``make synth`` with
every module kept, as before. Only the capture changed in its RTL: its
samples now stay put, and a one-hot lane pointer picks the two operand
lanes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Plan
     - Every module kept
     - Units kept
   * - ``tic_stats``
     - 2,000
     - 2,561
     - 2,504
   * - ``tic_lane_sums``
     - 1,800
     - 2,390
     - 2,347
   * - ``tic_capture``
     - 700
     - 1,288
     - 1,183
   * - ``tic_qualifier``
     - 800
     - 1,263
     - 1,258
   * - ``tic_regs``
     - 1,200
     - 1,861
     - 1,819

Loop engine
~~~~~~~~~~~

The loop engine runs one update as a fixed program. ``done`` rises in cycle
n_last + 42, and the engine starts six cycles later, in n_last + 48, when it
samples the configuration and raises UPDATE_BUSY and the sequencer's mode
hold. The commit request goes up in update cycle 976, which is n_last + 1024,
and the sequencer takes it in that cycle unless the snapshot lock is held or
being taken. The health fields, GEAR and UPDATE_COUNT load at the end of the
commit cycle a, and the busy state lasts to a+4.

The engine is built for area rather than speed, because the update has far
more cycles than it needs. ``tic_loop`` keeps the configuration of the
update, the test flags and reasons, the normalisation amounts, the zero-sum
pass and the commit. ``tic_loop_program`` runs the program,
``tic_loop_calc`` is the datapath, ``tic_loop_step`` turns errors into new
coefficients, and ``tic_loop_status`` and ``tic_monitor`` keep the health
fields and the monitors.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Step
     - Cycles
     - Work
   * - Sums
     - 33
     - SP in ACC and SR in Y over one lane RAM pass, then SM from the lane
       sums
   * - Mantissas
     - 12
     - lead(SP), E, mP and mR
   * - Tests
     - 265
     - low power, near fs/2, near DC, concentration, a pass over the active
       offsets for their lane mean, then the offset and spread tests at about
       6 cycles per lane
   * - Offset and gain loops
     - 70 each
     - error, step pipeline into the shadow, then the zero-sum pass
   * - Skew loop
     - 383
     - mP (mP - mR) and pm in 75 cycles, then 18 cycles per lane and the
       zero-sum pass
   * - Commit
     - to 976
     - wait for the commit cycle

With every loop learning and nothing else on the bank's read port the program
needs about 835 of its 976 cycles. This is the figure the loop_track test
gave with the default configuration before the offset test took its lane
mean, plus the 19 cycles that pass takes by count of the program's stages. The CRC walk of a SNAPSHOT has priority on that port and
stalls the engine for up to 48 cycles, so the margin covers three walks in
one update at the default settings. The largest shift settings of FREEZE_CFG
lengthen the tests by up to about 20 cycles, which leaves room for two walks.
A second or third zero-sum pass runs only after a lane clamped and takes
about 18 cycles, so an update in which all three loops need all three passes
comes to about 925 cycles and leaves room for one walk. The commit is only
ever late when the host keeps the port busier than that, and the bound
checker reports it.

Datapath. ``tic_loop_calc`` has one 78-bit accumulator with a single adder
in front of it. Each cycle it loads, adds or subtracts one operand (scaled by
1, 2, 16 or 32), shifts right by 8, 4 or 1 bit, or adds a product. Y (53
bits) and TMP (50 bits) hold wide operands and test limits, and SP, SR, SM,
mP and mR sit in registers of their own. A multiply takes a small operand of
up to 27 bits in two 13-bit limbs and a wide one of up to 53 bits in up to
four, issues one 14 x 14 product per cycle to the shared multiplier and adds
each product at its limb offset two cycles later. The top limb of each
operand is signed and one bit wider, which is why the multiplier's operands
are 14 bits. All adds wrap at 78 bits, so partial sums of a multiply may
overflow as long as the result fits.

The accumulator's adder and Y's adder are carry-select adders of ripple
blocks (``tic_loop_add``). The low block ripples from the carry in, and each
block above it is built twice, for a carry in of zero and of one, and picked
by the carry of the block below. With an 18-bit low block and three 20-bit
blocks the 78-bit add has the depth of one 20-bit chain and a few
multiplexers, at about 600 cells instead of the roughly 1,500 of the prefix
adder the mapper builds for ``a + b``.

Shifts. The tests shift ACC right by amounts up to W + CONC_SHIFT, and the
mantissas by E. A shift is a program stage that repeats: the program keeps
the amount still to go and shifts by 8, 4 or 1 bit per cycle, so an amount
of 14 takes four cycles. This costs about 16 cycles per update at the default
settings and saves the 78-bit barrel shifter.

Offset test. The test takes the active offsets against their floored lane
mean. A pass over the bank's read port adds the sixteen active offsets in
ACC, each a cycle after its read so that the bank's read arbitration stays
out of the adder's path, a 4-bit shift gives ``SO >>> 4``, and a 13-bit register keeps it. Each
lane then loads Y with ``o[l] - (SO >>> 4)`` through a 14-bit subtractor,
and the multiply by C reads Y as before.

Tests without left shifts. Each test is brought to one add and a sign or
magnitude check. ``x << k < SP`` is tested as ``x + ((-SP) >>> k) < 0``, the
spread and offset tests use a magnitude step that adds the limit or its
complement depending on the sign of ACC, and the concentration test forms
``Y - 4 V`` with ``-V = -(BQ >> 10) + (BS >>> 10)^2`` on the multiplier.

Skew loop. Storing sixteen prefix sums of up to 74 bits would cost more than
the rest of the engine, so we never store them. p[l] is linear in mP and mR:

.. code-block:: text

   p[l] = 2 mP Rc[l] - mR Pc[l]
   Rc[l] = R[0] + ... + R[l-1]
   Pc[l] = (P[0] + P[1]) + ... + (P[l-1] + P[l])

so the sum of the p[l] is ``2 mP (sum of Rc) - mR (sum of Pc)``. Two lane RAM
passes form the two sums of prefix sums with Y as the running sum and ACC as
the sum of its values, and two multiplies give pm. From e[0] = pm, each lane
then normalises e[l] into the step pipeline and updates ACC in place with
``e[l+1] = e[l] - 2 mP R[l] + mR (P[l] + P[l+1])``. The second multiply starts
on the last limb of the first, and R of the next lane is loaded into TMP while
it runs.

Normalisation. The error of a lane is ACC shifted right by the loop's amount
k (lead(C) - 1, lead(SP) - 15 or lead(mP (mP - mR)) + E - 20) and saturated
to 24 bits, and it is read out of ACC without shifting ACC itself. k is at
least -20, so ``tic_loop`` hands the datapath j = k + 20, and n' is bits j to
j + 23 of ``{ACC, 20'b0}``, with the sign above bit 97. A left shift then
needs no path of its own. The window shifter takes its steps from the
largest (64) down, so each level keeps only the bits that can still reach the
window, about 290 multiplexers instead of the 546 of a full 78-bit shifter.
The value fits exactly when no bit of ACC from k + 23 up differs from the
sign bit. The leading-one detector works on ACC XOR its sign, so one
compare of its result with j + 3 decides the saturation, and for a positive
ACC the same detector gives lead(SP) and lead(mP (mP - mR)).

Steps and the shadow bank. ``tic_loop_step`` takes a lane's error and its
active coefficient, read through the bank's read port in the launch cycle.
The dither LFSR takes its sixteen steps in that cycle, and three register
stages later v[l] is written to the shadow copy. The vector sum T and the
largest step take the lane one cycle after its write. The rounding needs no
shift of the dither. With ``X = (n' * 2^16) >>> SHIFT`` and s the LFSR state,

.. code-block:: text

   (n' + d) >>> SHIFT = (X >>> 16) + c
   c = carry out of X[15:0] + s

for SHIFT on either side of 16, because the low bits of s that d drops can
never carry into bit 16. The clamp to the step limit L compares ``(X >>> 16) + c``
with two carry chains that take c as their carry in, so the sum is formed
only on the 17 bits that remain when no clamp applies. For example, with
SHIFT = 6, n' = 1000 and s = 0x8000, d = 32 and (1000 + 32) >>> 6 = 16.
X >>> 16 is 15 and X[15:0] is 40 * 1024 = 0xA000, so c = 1 and the result is
again 16. Every add and compare of the pipeline is a ripple chain, and no
stage holds more than two in series. The limit L is STEP_MAX, and for the
skew loop ``SKEW_STEP_MAX >> k``, shifted in ``tic_loop`` by the skew loop's
gear count. The range at the end of the pipeline and in the zero-sum pass is
±1510 for the skew loop.

The shadow bank serves as the store for v[l], so the zero-sum pass reads each
shadow value back, subtracts ``m + ((l - r) mod 16 < rest)`` in one ripple
add, clamps and writes it again. The first pass takes T from the step
pipeline. While it writes, the sum of the written values builds up, and if it
is not zero another pass runs on it, at most three in all. CLAMPED comes from
the last pass. A frozen loop's pass copies the active value instead. Host
writes to the shadow are refused in TRACK, so the loop has the write port to
itself.

Area. Registers that load seldom sit behind ``tic_clock_gate``: the
configuration of the update, ACC, Y, TMP, SP, SR, SM, mP, mR and the inputs
of the step pipeline. The lane sum of the current lane is picked from the
sixteen lane sums one-hot, ANDed and ORed, and the clip test compares CL with
a one-hot limit in a carry chain. ``make synth`` of the whole block gives
these cells:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Module
     - Cells
   * - ``tic_loop`` (own logic, clock gates and chains)
     - 2,347
   * - ``tic_loop_program``
     - 786
   * - ``tic_loop_calc`` (with ``tic_loop_add``, 862)
     - 5,094
   * - ``tic_loop_step``
     - 1,519
   * - ``tic_loop_status``
     - 1,315
   * - Loop engine without ``tic_monitor``
     - 11,061
   * - ``tic_monitor``
     - 1,403

The first version of the engine, with one 78-bit prefix adder and a barrel
shifter, came to 14,947 cells in the same flow. The calibration side must
stay under 10,000 cells and does not, with the loop engine its largest item.
Most of what remains in the engine is the 78-bit datapath itself: the operand
selects in front of the adder, the limb placement of products, Y with its
adder and the buffers that the mapper adds for selects that fan out over 78
bits. A datapath that works 13 bits per cycle over more cycles is the next
step.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``tic_loop_if`` signal
     - Meaning
   * - ``commit_req``, ``commit_take``
     - Commit request from update cycle 976, taken in cycle a
   * - ``mode_hold``, ``update_busy``
     - From n_last + 48 to a+4
   * - ``rd_req``, ``rd_active``, ``rd_kind``, ``rd_lane``, ``rd_grant``,
       ``rd_data``
     - Bank read, granted when no CRC walk needs the port, data in the same
       cycle
   * - ``wr_en``, ``wr_kind``, ``wr_lane``, ``wr_data``
     - Shadow write
   * - ``restore_commit``
     - Decision cycle of a matching RESTORE, which sets each gear to its final
       value

Monitors
~~~~~~~~

``tic_monitor`` sits beside the loop status inside the loop engine and sees
the same update results in the commit cycle: which loops learned, their
largest steps and clamp flags. Each loop has two 8-bit run counters and two
flags, and a flag is written only in the commit cycle of an update in which
its loop learned, so a change of CONV_CFG or DIV_CFG between updates moves
nothing. The thresholds are the copies the engine took at the start of the
update. The interrupt event of a flag is its rising edge, formed from the
flag's next value in the same cycle, so IRQ_STATUS.CONVERGED and DIVERGED
are set together with UPDATE_DONE.

The starvation counter counts TRACK cycles in a 10-bit prescaler and a
24-bit block count rather than one 34-bit counter, so the compare with
STARVE_LIMIT is 24 bits wide. An accumulation start clears both, and so does
the event itself. The whole unit holds 88 flops.

Arithmetic and clock gates
~~~~~~~~~~~~~~~~~~~~~~~~~~

The calibration side is built for area, since the requirements give all of
it, loop engine included, less than 10,000 cells.

Wide adds are ripple-carry chains of ``tic_full_adder`` modules
(``tic_ripple_add``), and comparisons against a register are chains of
``tic_majority`` modules (``tic_carry_chain``). This covers the lane sums and
their fold, the add before the lane RAM, the concentration detector's sums
and squarer, the level saturation and the hold-off comparisons. The flow
keeps the full adder and majority modules whole (see Synthesis below), so
each full adder maps to three cells and each majority to one. The flow's mapper works for speed: it rebuilds a chain written as one
block of logic into carry lookahead of about twice the cells, and it turns a
plain ``a + b`` into a Kogge-Stone adder of about three times the cells. Note
that the saving depends on the flow keeping the small modules. Counters of
up to 19 bits stay as plain logic, where the difference is small. The longest
chain on the statistics side is the 41-bit add from the lane RAM output back
into the RAM, about 41 majority delays.

Registers that load seldom sit behind ``tic_clock_gate`` instead of a hold
multiplexer per bit. These are the capture register (lanes 0 to 15 at the
capture, lane 16 a cycle after the capture), the low parts
of the lane sums with C, each lane's carry and high part, the capture LFSR,
the level and N taken at a start, the concentration detector's block sum,
average, sums and squarer, and the multiplier operands. A register of this
kind that has a reset or restart value takes it through its data path. Its gate is open while ``rst_n`` is low and at a start
or soft reset, and the data path then selects the value, so no flop needs a
reset gate of its own.

Selects are decoded one-hot and the words ANDed and ORed together, which
maps to fewer cells than a multiplexer tree. This is done for the lane
select of the fold and of STAT_M, the host's read views and the level
saturation.

The level saturation needs one carry chain per saturated lane, and there are
two, on the capture register's lowest two lanes. For a sample s with sign
bit x, the magnitude is taken as ``s ^ x`` on the low 12 bits, which is one
short for a negative sample, and x goes in as the carry, so the carry out of
``magnitude + ~L + x`` is set exactly when ``|s| > L``. The saturated sample
is then s, L or -L, with -L formed once for both.

The shared multiplier is a Baugh-Wooley array. The partial products that
carry exactly one sign bit are inverted, each row of full adders passes its
carries to the next, and a last ripple adder resolves the final row. The two
correction constants of the array enter as a carry in of one at bit 14 and as
the inversion of bit 27. A radix-4 Booth multiplier with its rows added in
carry save was tried and came to 941 cells against the array's 829, because
its row selects and half adders are left to the speed-oriented mapper, so
the array stays.

The registered tap of the qualifier stays, although the tap is already a
register output of the correction path. The lane sums must take word n at
the edge that ends cycle n+7, to change in cycle n+8 exactly, so the sixteen
tap samples are held for one cycle somewhere, and the capture register loads
from the same register.

Synthesis
---------

``make synth`` keeps four kinds of module whole and flattens everything
else: ``tic_full_adder``, ``tic_majority``, ``tic_csa`` and
``tic_booth_row``. These are the bit cells and rows whose structure the
speed-oriented mapper must not rebuild. ``syn/keep.tcl`` marks them right
after elaboration by name pattern, because slang names every instance's
module after its path and the flow's own keep list takes exact names. Until
now every module was kept. The mapper then buffered the outputs of each
kept module that also fed logic inside it (the register block alone carried
458 buffer cells), each clock gate wrapper had its own tie cell, and no logic was
shared or simplified across a unit boundary.

We take the flow's hierarchical path with a keep size that no module
reaches, rather than its flat path. On the flat path Yosys stops on an
internal assertion in FSM extraction for the flattened block. The SDC finds
the input register for its port delays under its flattened name as well.

A flat netlist has no count by unit, and the calibration units cannot be
synthesised alone, because slang refuses a top module with interface ports.
``make synth KEEP_UNITS=1`` therefore runs the whole block once more with
the units kept as well, which gives each unit with its own flattened
content. A unit counted this way still carries the buffers on its own
outputs, so the units add up to more than the flat block.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Worst setup slack at WC
   * - Every module kept (before), ``make synth``
     - 51,720
     - +193.1 ps
   * - Arithmetic cells kept, the rest flat, RTL before the capture change
     - 49,335
     - +281.0 ps
   * - Arithmetic cells kept, the rest flat, ``make synth``
     - 48,752
     - +276.1 ps

The first row was measured again on this tree before the change and
matches the earlier figure exactly. The second row is the configuration of
``make synth`` run on the RTL before the capture register change (see
Capture and qualifier), and the third the committed RTL. The worst
register-to-register slack of the last run is +326.4 ps. Both the cells and
the slack improve, so the policy stays.

Layout
------

``make pnr`` takes the block through the stock OpenROAD flow on ASAP7 with
the configuration and SDC of ``make synth``, so the layout starts from the
same netlist. ``TOP`` selects the whole block (the default) or a unit with
flat ports, which the flow then lays out alone from the same configuration
and SDC. The flow runs on four cores, because detailed routing of the whole
block needs most of a 24 GB machine.

The core is square and sized for 45 % standard-cell utilisation, and global
placement aims at a density of 0.60. For the whole block this gives a core of
146 µm by 146 µm (21,352 µm²). The two ``fakeram_32x46`` macros of the lane
RAM are placed by the flow's macro placer with a halo of 2 µm on every side,
which keeps standard cells clear of the macro edges and lets the power grid
reach their M4 pins from M5. The placer puts them one above the other at the
lower right of the core. Inputs are placed on the left edge and outputs on
the right, so the correction path runs across the die in the direction of
its data.

The SDC times everything on the one clock:

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock period
     - 2,778 ps
     - 360 MHz
   * - Setup uncertainty
     - 100 ps
     - Reference jitter and the skew still to come from the clock tree
   * - Input delay, maximum and minimum
     - 900 and 20 ps
     - Every input is launched by a flop on ``clk`` next to the block, so it
       settles within a third of the period and changes no earlier than a
       fast clock-to-q after the edge
   * - Output delay, maximum and minimum
     - 900 and -20 ps
     - Every output is captured by a flop on ``clk`` after a short wire. A
       third of the period covers the wire and setup, and the minimum
       covers a receiver hold time of 20 ps

The constraints apply to every port, ``rst_n`` included, so the converter,
the radio controller and the APB fabric each keep a third of the cycle and
the block gets the rest: 1,778 ps from an input to a flop or from a flop to
an output, 1,678 ps after the uncertainty. There is no false path or
multicycle exception.

The flops around the block are taken to hang on the same clock tree as
ours, so the port delays count from the clock at our input register
(``u_datapath/u_input/valid``) rather than from the clock port. Before clock
tree synthesis the two are the same, and the synthesis figures do not
change. After it the tree puts about 510 ps (WC) and 350 ps (BC) between
the port and the flops. Counted from the port, every input would then seem
to change half a nanosecond before our flops see the edge, which calls for
hold buffers on every input, and every output path would lose the same
time. A unit laid out alone has no such register and counts from the port.

Before placement ``rst_n`` reaches several thousand flops through one net
that is not buffered yet, so the timing of the floorplan stage means
something for the data pins only. The flow buffers the reset during
placement and times it like any other input from then on.

The flow repairs timing at both corners. We report setup at the slow corner
(WC: SS, 0.63 V, 100 °C) and hold at the fast corner (BC: FF, 0.77 V,
25 °C). The report also gives setup at BC and hold at WC, and sign-off takes
all four. The power figure is
the flow's estimate at WC with its default switching activity, not an
activity from simulation.

Two settings depart from the flow's defaults. The timing repair after
global route is skipped, because timing is already repaired after clock tree
synthesis and the second pass takes hours on the whole block. After a clock
that is missed far, it can also leave nets that the detailed router rejects
(DRT-9419). After global route a second antenna repair with a 30 % margin on
the ratio runs, so the detailed router starts with few antenna faults. Note
that the platform has no antenna diode cell, which the flow reports with
warning GRT-0246.

``syn/pnr_corners.tcl`` reads the routed database with its extracted
parasitics and writes the cell types, the routed and unrouted signal nets,
the worst slack of each check and corner, the power at WC and the worst
paths. ``syn/pnr_report.py`` reads that report together with the flow's own
reports (metrics of the final and routing stages, the router's DRC and
antenna reports) and prints the figures below. A missing report, a missing
section or a line that it cannot read fails the target, and so does a miss
of sign-off: an unrouted net, a router DRC violation or a negative slack at
either corner. The worst paths are written next to the report as
``pnr_paths.rpt``, with start and end points.

Results
~~~~~~~

Results of ``make pnr``. Cells are standard cells without tap and fill
cells, and the utilisation includes the tap cells.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Core area
     - Utilisation
     - Setup WC
     - Hold BC
     - Power WC
     - DRC
     - Antenna
     - Unrouted
   * - ``tic_top``, after clock tree synthesis
     - 68,562 and 2 macros
     - 21,352.2 µm²
     - 46.1 %
     - +95.3 ps (worst of both corners)
     - +0.4 ps (worst of both corners)
     - 117 mW
     - not routed
     - not routed
     - not routed
   * - ``tic_lane`` (one of 16)
     - 733
     - 191.1 µm²
     - 47.7 %
     - +827.7 ps
     - +14.7 ps
     - 0.140 mW
     - 0
     - 0
     - 0
   * - ``tic_skew_diff`` (one of 16)
     - 952
     - 239.3 µm²
     - 50.6 %
     - +818.7 ps
     - +36.0 ps
     - 0.643 mW
     - 0
     - 0
     - 0
   * - ``tic_skew_mac`` (one of 16)
     - 801
     - 206.3 µm²
     - 47.6 %
     - +820.0 ps
     - +18.6 ps
     - 0.153 mW
     - 0
     - 0
     - 0
   * - ``tic_loop_program``
     - 775
     - 170.8 µm²
     - 48.7 %
     - +410.2 ps
     - +26.1 ps
     - 0.035 mW
     - 0
     - 0
     - 0

The whole block is laid out whole, not unit by unit. After clock tree
synthesis it holds 68,562 standard cells besides 2,611 tap and end cells
and the two macros, at 46.1 % utilisation. Its run passed clock tree
synthesis with no negative slack: +95.3 ps setup and +0.4 ps hold, the worst
of both corners on placement parasitics, with 117 mW at WC. The clock tree
puts 324 ps of skew on setup paths and 183 ps on hold paths. The run was in
global routing when these figures were taken, and detailed routing takes
several hours on four cores, so the routed figures of the whole block are
missing.

The worst setup path runs from the loop program's stage register to the
loop datapath's hit flag (``u_loop/u_program/stage`` to ``u_loop/u_calc/hit``),
the same path that limits synthesis. The tightest hold path is inside the
step pipeline (``u_loop/u_step/a_lane`` to ``b_lane``) at BC.

The unit rows come from units laid out alone with the same configuration
and SDC. ``tic_input`` cannot be laid out alone, because its 389 ports do
not fit the edges of a core sized for its 578 cells. The units of the
calibration side have interface ports and would need a flat-port wrapper
under ``syn/``, which does not exist yet.

Gate-level check
~~~~~~~~~~~~~~~~

``make gls`` runs the synthesized ``tic_top`` of the layout run in Icarus
Verilog with the platform's RVT cell models, its ``empty.v`` for the
physical cells and a model of ``fakeram_32x46`` of our own
(``syn/gls/fakeram_32x46.v``). The platform's own model of the macro ORs the
write data into the stored word, so it cannot be used. Our model returns
the word as it was before a write, and an unknown enable, write or address
in an enabled cycle makes the whole array unknown.

The testbench starts every flop from an unknown value and first checks that
the outputs are indeed unknown before the first clock edge. It holds
``rst_n`` low for ten cycles with unknown sample data, and from the first
cycle after reset on it checks on every cycle that ``out_valid``, ``irq``,
``pready``, ``pslverr``, ``prdata`` and ``out_data`` are known. It then
reads ID and the reset value of QUAL_LEVEL, writes QUAL_LEVEL with one
byte strobe and reads it back, and streams 400 words of random samples with
valid drops through the correction path. With the coefficients zero after
reset, every output word must be exactly ``4x`` of its input six cycles
earlier, and zero when it is not valid. The test does not reach the
calibration side beyond its reset, so the lane RAM is not accessed.

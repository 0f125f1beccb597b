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
       register with the level saturation, the clip count
   * - ``tic_lane_sums``
     - Full-rate lane sums M and their word count C
   * - ``tic_stats``
     - Window products on the shared multiplier, the lane RAM schedule, RAM
       port arbitration, the host's statistics reads, WINDOW_COUNT
   * - ``tic_ram_sp``
     - One-port RAM wrapper: a behavioural array in simulation, two
       ``fakeram_32x46`` macros in synthesis
   * - ``tic_clock_gate``
     - Clock gate wrapper: the platform's integrated clock gate in
       synthesis, a latch and an AND gate otherwise
   * - ``tic_ripple_add``, ``tic_full_adder``
     - Ripple-carry adder of the calibration side, one full adder module per
       bit
   * - ``tic_carry_chain``, ``tic_majority``
     - Carry out of an add, one majority module per bit, used as a
       comparator
   * - ``tic_array_multiplier``
     - The shared 14 x 14 signed multiplier, a Baugh-Wooley array

Units talk through SystemVerilog interfaces: ``tic_apb_if`` (top to register
block), ``tic_host_if`` (register block to sequencer), ``tic_bank_if``
(sequencer to bank), ``tic_coef_if`` (bank to correction path),
``tic_tap_if`` (correction path to the calibration side), ``tic_stat_rd_if``
(register block to statistics engine), ``tic_cal_ctrl_if`` (sequencer to the
calibration side), ``tic_word_if`` (qualifier to capture and lane sums),
``tic_window_if`` (capture to statistics engine) and ``tic_stat_loop_if``
(statistics engine to the loop engine).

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
     - ``u = ((x * (32768 + ga)) >>> 9) - o`` in one Booth tree per lane
   * - 2
     - c+2
     - Wait for the next word's u
   * - 3
     - c+3
     - Differentiator over u of words c-1, c and c+1, rounded to ``dr``
   * - 4
     - c+4
     - ``a = u*64 - ta*dr + 512`` in one Booth tree per lane, upper bits kept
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
constant row. We chose latency 6 over the 8 the requirements allow because
every extra stage costs 16 lanes of u.

The statistics tap is formed from the output register with no extra
register, since the calibration side registers what it captures.

Coefficient bank and commit
---------------------------

A commit pulse in cycle p loads the active offsets and gains at the end of p
and the active skews at the end of p+3. Stage 1 reads offsets and gains in
cycle c+1 and stage 4 reads skews in cycle c+4, so the input word c = p is
the last one corrected with the old set and every lane switches on the same
word. While the skew copy is pending the bank reports busy, and the sequencer
keeps the shadow copy unchanged by holding host writes and deferring
reloads.

In BYPASS the bank forces its outputs to zero: offsets and gains from the
cycle the mode is in force, skews three cycles later, following the same
stage distance. The correction path never sees a mode.

Host side
---------

The register block decodes APB and keeps the configuration. The sequencer
owns the bank: it turns CMD pulses into commits, reloads, CRC walks and the
soft reset, and changes the mode in force only at a safe point. The bank
has one read port, shared by host readback and the CRC walk, and the
register block holds a coefficient read with PREADY low while the walk owns
the port.

Calibration side
----------------

The calibration side watches the statistics tap in TRACK and gathers the
statistics of one accumulation. The loop engine, which will read them and
commit new coefficients, is not built yet. Its port on the statistics engine
is tied off in ``tic_top``, so an accumulation that has ended holds its
statistics until the next one starts.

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
     - the 32 products, one per cycle
   * - T+2 to T+33
     - ``tic_stats``
     - the 32 lane RAM slots; WINDOW_COUNT counts the window from T+34

So STAT_M and STAT_COUNT include word n from cycle n+8, and WINDOW_COUNT,
STAT_P and STAT_R include a window at word n from cycle n+42. The clip count
changes in cycle n+9, and the concentration sums of a block ending at word n
by cycle n+22.

The hold-off counters take the HOLDOFF field at the edge or strobe, and
overlapping hold-offs merge. LOG_WINDOWS and QUAL_LEVEL are taken in cycle r.
Because the kept decision for word n is made in cycle n+3 and candidates are
at least 32 words apart, the N-th kept window closes the accumulation long
before the next candidate is due. When the mode in force leaves TRACK at
the end of cycle m, the accumulation is closed after word m, and the words
up to m still run to the end of the pipeline.

Window products and the lane RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window arrives in cycle T = n+8 and owns the multiplier for 32 cycles.
Product i is selected in cycle T+i and leaves the multiplier register in
cycle T+i+2. The products come in groups of four, lanes 2g and 2g+1 for
g = 0 to 7:

.. code-block:: text

   i = 4g:    v[2g]   * v[2g]         square of lane 2g
   i = 4g+1:  v[2g+1] * v[2g+1]       square of lane 2g+1
   i = 4g+2:  v[2g]   * v[2g+1]       pair of lane 2g
   i = 4g+3:  v[2g+1] * v[2g+2]       pair of lane 2g+1

The lane RAM runs two cycles behind, in slots u = 0 to 31 in cycles T+2+u,
with the same grouping:

.. list-table::
   :header-rows: 1

   * - Slot
     - Port
     - Data
   * - 4g
     - read lane 2g
     - old sums into the read register in slot 4g+1
   * - 4g+1
     - read lane 2g+1
     - old sums into the read register in slot 4g+2
   * - 4g+2
     - write lane 2g
     - read register plus the square two products back and the pair
       product now leaving the multiplier
   * - 4g+3
     - write lane 2g+1
     - as slot 4g+2

With this order every write finds its old sums in one read register and its
two products at the two ends of a short delay line, so the add before the
RAM is a single 41-bit add from registers. The first window of an
accumulation writes without reading, and its read slots are left free.

Why it keeps up. A window needs exactly 32 multiplier cycles and 32 port
slots, and it is written completely by T+33. The next window arrives at
T+32 at the earliest, uses the multiplier from T+32 and the RAM from T+34,
so the two never meet and no window waits. The capture register holds the
sixteen samples of word n from T to T+31 and lane 0 of word n+1 from T+1 to
T+32, exactly as long as the products need them, which is why the pair
(15, 16) is the last product. With windows 32 words apart the port is busy
in every cycle. Each candidate gap of 32 + s[4:0] words and each candidate
that is not kept leaves free slots.

Port arbitration and host reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RAM port serves the window engine first, then the loop engine, then the
host. A host read of a STAT_P or STAT_R word takes the port in a free cycle,
and the acknowledge follows one cycle later with the RAM output, masked to
zero until the first window of the accumulation has been written. The other
statistics sit in flops and are acknowledged in the cycle of the request.

The loop engine may use the RAM port and the multiplier while ``done`` is
high on ``tic_stat_loop_if``, which is from the cycle after the last window
has been written until the next start or until TRACK is left. The
multiplier's operands are 14 bits signed, one bit more than the tap, so the
loop can multiply 13-bit unsigned limbs as well as signed ones.

Lane RAM
~~~~~~~~

The lane RAM holds 16 words of 81 bits (P in the low 40, R in the high 41).
``tic_ram_sp`` has the timing of the ASAP7 fake RAM: ``ce`` enables a cycle,
``we`` writes, and ``rdata`` holds the addressed word in the cycle after an
enabled cycle and is undefined otherwise. In simulation and in the
elaboration check it is a behavioural array. Synthesis defines
``TIC_ASAP7_MACROS`` and gets two ``fakeram_32x46`` macros side by side (32
words of 92 bits, 16 used), which ``make lint`` also checks against the
platform's model of the macro. Note that the platform model ORs the write
data into the stored word, so it does not serve for simulation.

Arithmetic and clock gates
~~~~~~~~~~~~~~~~~~~~~~~~~~

The calibration side is built for area, since the requirements give all of
it, loop engine included, less than 10,000 cells.

Wide adds are ripple-carry chains of ``tic_full_adder`` modules
(``tic_ripple_add``), and comparisons against a register are chains of
``tic_majority`` modules (``tic_carry_chain``). This covers the lane sums, the
two adds before the lane RAM, the concentration detector's sums and squarer,
the level saturation and the hold-off comparisons. The flow keeps every
module, so each full adder maps to three cells and each majority to one. The
flow's mapper works for speed: it rebuilds a chain written as one block of
logic into carry lookahead of about twice the cells, and it turns a plain
``a + b`` into a Kogge-Stone adder of about three times the cells. Note that
the saving depends on the flow keeping the small modules. Counters of up to
19 bits stay as plain logic, where the difference is small. The longest
chain is the 41-bit add of R before the lane RAM, about 41 majority delays,
which leaves about 370 ps of setup slack at the slow corner before
placement.

Registers that load seldom sit behind ``tic_clock_gate`` instead of a hold
multiplexer per bit. These are the capture register (lanes 0 to 15 at the
capture, lane 16 a cycle later), the lane sums and C, the capture LFSR, the
level and N taken at a start, the concentration detector's block sum,
average, sums and squarer, the multiplier operands and the lane RAM read
register. A register of this kind that has a reset or restart value takes it
through its data path. Its gate is open while ``rst_n`` is low and at a start
or soft reset, and the data path then selects the value, so no flop needs a
reset gate of its own.

Selects are decoded one-hot and the words ANDed and ORed together, which
maps to fewer cells than a multiplexer tree. This is done for the three
operand selects of the multiplier, the host's read views and the level
saturation.

The level saturation needs one carry chain per lane. For a sample s with
sign bit x, the magnitude is taken as ``s ^ x`` on the low 12 bits, which is
one short for a negative sample, and x goes in as the carry, so the carry out
of ``magnitude + ~L + x`` is set exactly when ``|s| > L``. The saturated
sample is then s, L or -L, with -L formed once for all lanes. Lane 0 of word
n and lane 0 of word n+1 come from the same tap lane one cycle apart, so they
share one saturator.

The shared multiplier is a Baugh-Wooley array. The partial products that
carry exactly one sign bit are inverted, each row of full adders passes its
carries to the next, and a last ripple adder resolves the final row. The two
correction constants of the array enter as a carry in of one at bit 14 and as
the inversion of bit 27.

The registered tap of the qualifier stays, although the tap is already a
register output of the correction path. A capture register loaded from the
unregistered tap in cycle n+6 would overwrite lanes 15 and 16 of a window 32
words earlier while that window's last product still needs them, and the
lane sums would change a cycle ahead of the schedule above.

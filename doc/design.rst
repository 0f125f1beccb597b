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

Units talk through SystemVerilog interfaces: ``tic_apb_if`` (top to register
block), ``tic_host_if`` (register block to sequencer), ``tic_bank_if``
(sequencer to bank), ``tic_coef_if`` (bank to correction path) and
``tic_tap_if`` (correction path to the calibration side).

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

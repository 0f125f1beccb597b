Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it and worked only from the requirements and the plan. They walked
concrete cases through it and recomputed its budgets. A second reading of the
plan added cases R1 to R7. Each row gives the failing case, its severity, the
fix or the reason for none, and the test or run that covers it. "Not built"
means the unit the case lives in does not exist yet, and the rule is already
in the specification.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - With -6 dBFS noise about 7% of words hold a raw clip code. Qualifying
       on raw codes keeps a lane with +32 LSB offset only for x in
       (-2080, 2015), so the loops settle on truncated statistics and leave
       about 6% of the offset pattern (-61 dBFS).
     - high
     - Qualify on the corrected statistics tap against one symmetric level,
       with a guard word before the window. Count raw clips separately for
       the clipping freeze.
     - ``stats_basic`` (level reached with a random QUAL_LEVEL),
       ``stats_clip``; the noise convergence run waits for the loop
   * - O2
     - The plain pair statistic for skew carries window-phase noise of
       relative size 1/sqrt(N), amplified by the prefix sum: 0.012 Ts per
       update at 0.13 fs and 1.3 Ts at 0.02 fs against a range of 0.0058 Ts.
     - high
     - The double-precision study chooses the skew and gain statistics among
       gain-compensated and tone-cancelling forms before the loop is built.
     - ``make study``; statistics bit-exact in the ``loop_*`` tests
   * - O3
     - A shadow write one transfer after a COMMIT lands before the delayed
       skew copy, so the active bank receives a skew value nobody committed.
     - medium
     - Shadow writes, CMD and MODE_REQ writes are held with PREADY low for the
       commit window (Coefficient bank in the interface specification).
     - ``commit_atomic``, ``random_apb``
   * - O4
     - At 5·fs/32 the lane powers spread by 100% while the full-rate lane
       means are clean, yet the plan froze the offset loop too.
     - low
     - The offset loop freezes on its own statistic only; the spread test
       freezes gain and skew.
     - ``make study`` (5fs/32); update tests bit-exact in the ``loop_*`` tests
   * - O5
     - Windows next to an invalid word or a commit take derivatives from
       zeros or from the other coefficient set.
     - low
     - Guard word in window qualification; capture restarts one cycle after
       a commit reaches the output. The neighbour behaviour is specified
       under Correction path and Coefficient bank.
     - ``valid_gaps`` (correction path), ``stats_valid``, ``stats_modes``

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - After a rejected RESTORE the shadow still holds the rejected set, and
       the next loop commit in TRACK copies the rejected skews into use.
       Leaving FOREGROUND with uncommitted writes, or a soft reset during the
       loop's writes, does the same.
     - high
     - The shadow is reloaded from the active bank on a restore mismatch, on
       entering or leaving FOREGROUND and on a soft reset. The loop writes all
       48 entries from active-bank bases.
     - ``snapshot_restore``, ``mode_changes``, ``soft_reset``
   * - L2
     - A clipping burst on a tone with DC drops 49% of words unevenly across
       lanes, and the still-learning offset loop runs towards -40 dBFS spurs.
     - high
     - Raw clip count above its limit freezes all three loops.
     - ``loop_clip`` (every loop frozen, coefficients held bit-exact)
   * - L3
     - A tone exactly at fs/2 looks like an alternating offset up to 57 times
       the offset range.
     - medium
     - The offset loop freezes when a normalised offset error exceeds the
       offset range.
     - ``make study`` (fs/2 48 LSB); offset test bit-exact in the ``loop_*`` tests
   * - L4
     - A clamp loss on one gain lane moves the lane mean by 28 LSB and a
       frozen update or soft reset keeps it.
     - medium
     - Re-centre the clamped vector inside the same update and clamp again.
       Nothing is carried across updates.
     - ``tic_loop_checker`` lane-mean assertion at every commit, ``loop_track``
   * - L5
     - The plain skew statistic reads a ±3% gain residual as 11.6 ps at
       0.10 fs and drives skew into its clamp.
     - medium
     - The gain-compensated statistic, or the equivalent the study picks.
     - ``make study``; RTL convergence runs not built yet
   * - L6
     - With every tap sample at -4096 and W = 16 the 82-bit statistics word
       overflows by one bit.
     - low
     - The tap saturates symmetrically to ±4095.
     - ``tic_stats`` unit test (samples at ±4095 in 65,536 windows)

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - At full precision the correction path comes to about 51,000 cells,
       over the whole block's budget.
     - high
     - The lanes apply gain one bit and skew two bits coarser than stored,
       the differentiator runs on u floored to 8 LSB with no separate
       pre-subtraction, and the skew product takes the derivative rounded to
       11 bits. The count is still over budget (see the known issues).
     - ``make synth``
   * - B2
     - With noise filling m·fs/16 the lane means learn the noise's own
       content there as offset, about -80 dBFS after 40 updates against
       -85 dBFS.
     - high
     - None in the design. The noise case is judged from the residual
       coefficients by first-order theory and a miss is listed.
     - ``make study``
   * - B3
     - A subtractor ahead of the gain product puts a subtract, a 13x12
       product and an add in one stage, about 2.5 ns of 2.78.
     - medium
     - The offset enters the gain product tree as an extra row.
     - ``make synth``
   * - B4
     - The gain image floor with tones from sparse windows is -65 to -68 dBFS
       even after ideal averaging of 40 updates.
     - medium
     - The study tries tone-cancelling gain statistics and the gear schedule.
       The target stays and a miss is listed.
     - ``make study``
   * - V2
     - The calibration units outside the loop engine already exceed 10,000
       cells: capture, qualifier, lane sums, statistics, sequencer and
       registers come to 12,696 without the engine and monitors, and an
       engine of 2,500 would give 15,196.
     - high
     - A per-unit plan that sums to 9,500, each line with its lever,
       including lane sums folded through one shared adder.
     - ``make synth``, each unit against its line

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The offset step made zero-sum by subtracting a right-shifted mean
       leaves a remainder of 0 to +15 LSB per update, so the common offset
       drifts to its clamp within seconds.
     - high
     - Integer steps are made to sum to exactly zero, with the remainder
       taken from lanes in a fixed order.
     - ``make study``; ``loop_track`` (zero-sum checked at every commit);
       ``make formal`` (``loop_zero``, the fill's result)
   * - R2
     - A -1 dBFS tone 101 kHz above fs/16 leaves a 10.7 LSB lane-mean
       pattern, below the offset freeze threshold, and the offset loop
       learns it.
     - high
     - A concentration detector on short block averages (CONC_SHIFT) freezes
       the offset loop.
     - ``make study``; the detector's sums in ``stats_basic``, the freeze
       decision waits for the loop
   * - R3
     - Discarding windows that reach the level makes a lane with slightly high
       gain read low power for a strong unclipped tone, so the gain loop runs
       away.
     - high
     - The tap is saturated at ±level instead of discarding the window.
     - ``make study``; ``stats_basic`` (samples saturated at the level)
   * - R4
     - The tone-cancelling skew form needs both squares of a pair, but lane 0
       of the next word is never squared. A first fix took lane 15 of the
       previous word instead, which leaves the pair (15, 0) comparing
       samples of different tone phase and departs from the requirements'
       window.
     - medium
     - The window is the requirements' one, the sixteen lanes of word n and
       lane 0 of word n+1, kept only when words n-1 to n+2 are good. R[15]
       is the one pair without both squares, and the loop's estimators use
       the fifteen pairs inside the word for the forms that need them.
     - ``stats_basic`` (R[15] bit-exact); estimators in ``make study``
   * - R7
     - A tone at 5·fs/32 leaves the squares of every window nearly the same
       pattern, so the spread rule froze gain and skew for good although the
       tone lies inside the target range.
     - high
     - The spread test now fires only where the window-phase term does not
       average, within about 2e-7 fs of a multiple of fs/32. A tone
       1.4e-5 fs off 5·fs/32 learns and reaches -72.1 dBFS; a tone exactly on
       the multiple still freezes, listed as a known issue.
     - ``make study`` (t5fs/32, t3fs/32, exact 5fs/32)
   * - R5
     - The gear schedule advances while gain and skew are frozen for low
       power, so they start learning at the final, slow step.
     - medium
     - A gear count per loop advances only on updates in which that loop
       learned, and is set to the final gear after a successful restore.
     - ``loop_track``, ``loop_disable`` (GEAR read against the model after every update)
   * - R6
     - A soft reset or mode change right after a COMMIT reloads the shadow
       before the delayed skew copy, so the active bank gets new offsets and
       gains with old skews. RESTORE followed by a mode change reloads the
       shadow during the CRC check.
     - high
     - CMD and MODE_REQ writes are held during the commit window and the
       restore check, and the mode in force changes only at a safe point.
     - ``soft_reset``, ``snapshot_restore``

Error budget of the correction path
-----------------------------------

The correction path was redesigned from an error budget (*Pecos-TIADC design
description*, Error budget) to cut its cells. A reviewer who had no part in
it got the requirements and the changed design, wrote an independent
bit-exact model of the new equations and worked range-edge cases through
it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - The budget took random lane patterns. With every lane at ±1 ps and
       lane mean zero, an alternating pattern at a 0.38 fs tone gives an
       image of -79.2 dBFS with ideal coefficients (differentiator flatness,
       largest at 0.38 fs), and a ++-- pattern at 0.40 fs gives -78.7 dBFS
       (a second-order term, because the differentiator works on the skewed
       stream). The path's own share is -82 dBFS.
     - medium
     - K is chosen by minimax over the band, which lowers the worst
       flatness error from 0.0199 to about 0.016. The second-order term is
       a property of correcting skew with the derivative of the skewed
       stream and stays; the worst-pattern figure is listed against the
       path share. Both stay below the -72 dBFS target.
     - Oracle cases with the alternating and ++-- skew patterns
   * - E2
     - A legal period-4 pattern of gains and skews with offsets of ±31 LSB
       leaves an offset spur of -93.6 dBFS at fs/4 with ideal coefficients,
       because the truncated gain rows lose 0 to 2.2 units of 2^-6 LSB
       depending on the lane's Booth digits, and the rounding bias of ``dr``
       depends on the signal.
     - low
     - None in this design. The offset loop measures after the path and
       absorbs these static lane offsets in TRACK, so only a host-loaded
       set sees them. The figure is listed against the path share of
       -95 dBFS.
     - Oracle case ``period4_offsets`` (-94.9 dBFS, a listed known issue)
   * - E3
     - The neighbours of an invalid word were said to see
       ``r = (3 - o) >>> 9``, but a gain with negative Booth digits adds
       rows of -1, so o = 3 with g = -4 gives r = -1, not 0.
     - low
     - The specification now gives ``r`` as the equations give it for
       x = 0.
     - Model self-test case o = 3, g = -1324
   * - E4
     - The design description said the word in the commit cycle is the last
       one corrected with the old set; stage 1 of that word reads the bank
       one cycle later, so it is the first with the new set.
     - low
     - Sentence corrected. The interface specification's commit timing
       was right.
     - ``commit_atomic``
   * - E5
     - The words next to a BYPASS entry or exit take derivatives from
       bypassed neighbours, an error of up to about 1 LSB, and the Modes
       section did not say so.
     - low
     - Documented beside the commit seam. The capture restarts only after a
       mode change into TRACK has settled, so these words are never
       captured.
     - ``latency_modes``, ``mode_changes``
   * - E6
     - The claim that the other roundings stay well under -110 dBFS per bin
       is wrong for the alternating pattern (-108.6 dBFS at 0.10 fs).
     - low
     - Sentence corrected; it does not change the budget.
     - Review calculation
   * - E7
     - The flatness about K = 1.0395 is -0.56 % / +0.83 %, not ±0.83 %.
     - low
     - With the minimax K the band is symmetric, and the text gives it.
     - Model self-test (K and flatness)
   * - V1
     - Rewriting the correction path's trees alone cannot reach its share.
       The hand-planned carry-save version with ripple adders measured
       31,445 cells. With the bank's 4,090 that is 35,535 against 30,000,
       and the path's own count (1,643 cells per lane) already comes to
       about 31,000 before Booth selection and adders.
     - high
     - Budget the path in partial-product bits, about 275 per lane instead
       of 342, chosen by the error budget. Share the bank's read path and
       keep only applied bits in its active copy. Keep compressor levels as
       modules if the flow re-maps flat logic. Synthesise one lane first.
     - ``make synth``, cells by unit beside the plan's table

Loop update
-----------

The loop's estimators, tests, steps, zero-sum rule, gear schedule, monitors
and starvation counter (*Pecos-TIADC calibration algorithm*, Update) were
reviewed by a reviewer who had no part in them and got only the requirements
and the algorithm document. The reviewer worked the cases with exact-integer
and double-precision scripts of their own. L1, L2, L3 and L7 rest on the
reviewer's loop model with window-phase noise, which agrees with the study's
step sizes, and still have to be confirmed with ``make study``. About thirty
further cases held, among them the estimator's sign and scale, every word
width at 2^16 windows, every test threshold, the zero-sum edge cases at
T = -1 and T at its largest, the gear schedule with GEAR_UPDATES = 0 and
SHIFT_START above SHIFT_FINAL, the monitor example and the races of the
snapshot lock with the loop commit.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The skew loop learns at 0.02 to 0.05 fs, where its normaliser divides
       by about w²/2 and the per-update noise of n[l] is 6 to 20 times that at
       0.13 fs. A set converged at 0.13 fs wanders by about 0.5 to 0.9 ps rms
       at the final gear, and a later tone at 0.40 fs sees a -47 dBFS image
       for hundreds of updates.
     - high
     - The skew loop keeps learning down to 0.02 fs, with the near-DC freeze
       below the band (about 0.014 fs), because a freeze up to 0.05 fs would
       leave the range-edge skew image of about -56 dBFS there and a step
       scaled with the sensitivity would pull in 16 to 100 times more slowly.
       Instead every skew is clamped at ±1510 (1 ps) against the lane mean,
       and the skew step is limited to ``SKEW_STEP_MAX >> k`` in gear k, 16
       in the final gear at the reset settings, which clips n' at 1.4 ps in
       every gear.
     - Sweep case ``loop_skew_walk`` (40 updates at 0.02 fs, then 40 at
       0.13 fs, within 20 dB of ``t0.13``); model self-test (range and
       limit); every ``loop_*`` test bit-exact against the model
   * - L2
     - The zero-sum step subtracts the floor mean from clamped lanes too. With
       lanes 13 to 15 of the gain vector at 2047 and n = +2100 at SHIFT 1,
       the other lanes stepping by -242 or -243, the committed vector sums to
       -593, a lane mean of -37 LSB, against the requirements' 16 LSB. In the
       reviewer's model pull-in from range-edge mismatch passes 16 LSB in
       about a quarter of the runs.
     - high
     - Two spread passes share the sum only over the lanes that can move
       toward zero, and a settle pass carries what clamps leave from lane to
       lane, so the committed vector sums to exactly zero (the case ends at
       0). See *Pecos-TIADC calibration algorithm*, Steps and commit.
     - Model self-test with this case; ``loop_*`` and ``monitor_diverge``
       (clamped updates bit-exact against the model); cover points
       ``zero_sum_second_pass`` and ``zero_sum_settle_carried``
   * - L3
     - The remainder of the zero-sum step always goes to the lowest lanes, so
       lane 0 is pushed down and lane 15 up in nearly every update. The
       standing bias gives an offset spur of about -89.8 dBFS and a skew
       image of about -80 dBFS at 0.40 fs.
     - medium
     - The remainder now starts at lane ``UPDATE_COUNT mod 16``, which
       moves on by one every update.
     - ``loop_*`` and ``power_cycle`` (every committed vector bit-exact
       against the model); model self-test case with the start at lane 5
   * - L4
     - The offset test compares the absolute offset estimate with 40 LSB. A
       host-loaded set with a common offset of 40.6 LSB in every lane fires
       it in every update, so the offset loop never learns and never removes
       the common part.
     - medium
     - The test takes ``o[l] - (SO >>> 4)``, the active offset against its
       floored lane mean.
     - ``loop_common_offset`` (a loaded common offset of 50 LSB, the offset
       loop learning from the first update); model self-test
   * - L5
     - The correction range (±32 LSB, ±3 %, ±1 ps) is met relative to the
       lane mean. One lane at +32 LSB and fifteen at -32 LSB read 60 LSB
       apart, and a converter whose lanes spread over the whole absolute
       range needs gains beyond the ±3.12 % field.
     - medium
     - By design, errors are taken against the lane mean and the common
       part is not an interleaving error. The interface specification states
       the range as relative to the lane mean.
     - Documentation
   * - L6
     - A mode change that takes effect between the last window and the update
       start (n_last to n_last + 47) was undefined: the update could run and
       commit outside TRACK.
     - medium
     - The algorithm document now says that such an accumulation is
       discarded and no update is made, which is what the model does.
     - Specification; no test places the change in that range yet
   * - L7
     - A soft reset in TRACK clears the gear counts, so the next updates step
       a converged set at SHIFT 1, and the gain image rises from about -90 to
       -54 dBFS for tens of updates.
     - medium
     - Not changed. The soft reset is specified as a restart of calibration,
       and a host that wants to keep a calibrated set and its gears uses
       SNAPSHOT and RESTORE. Setting the gears to final on a soft reset is
       the alternative if the customer prefers it.
     - ``loop_soft_reset`` (GEAR after a soft reset)
   * - L8
     - A SOFT_RESET whose access phase is in cycle a - 1 acts at the end of
       the loop's commit cycle a. The order of UPDATE_DONE, the monitor
       events and the clearing at that edge is not given.
     - low
     - Specified as it was built: the sequencer never takes a commit in a
       cycle at whose end a soft reset acts, so the update is discarded like
       any other. No coefficient, count, health field, gear, monitor or
       IRQ_STATUS bit takes anything of it, and the edge only clears the
       calibration state and reloads the shadow.
     - ``loop_soft_reset_commit``
   * - L9
     - With DC_SHIFT of 25 or more and a strong DC input the skew loop can
       learn with ``mP - mR = 0``, and its normaliser is then undefined.
     - low
     - DC_SHIFT values above 24 are reserved in the algorithm document.
     - Specification
   * - L10
     - The monitors compare a step that can exceed 65535 (STEP_MAX 65535 with
       leakage) with 16-bit thresholds, and the text did not say whether
       LAST_STEP's saturation comes first.
     - low
     - The monitors see the unsaturated step, and the text says so.
     - Specification
   * - L11
     - "When the count reaches STARVE_LIMIT · 1024" never happens if the host
       lowers the limit below the count.
     - low
     - The counter counts blocks of 1024 cycles and fires at the end of a
       block once at least STARVE_LIMIT blocks are counted.
     - Specification; ``starve`` covers the unchanged limit
   * - L12
     - Leakage is floored like the step, so ``c >>> LEAK_SHIFT`` is -1 for
       every small negative coefficient and 0 for a small positive one. Light
       leakage pulls small negative coefficients up by one LSB per update and
       leaves positive ones alone.
     - low
     - None. LEAK_SHIFT is 0 by default.
     - Review calculation
   * - L13
     - The skew statistic is free of lane gains only to first order, and the
       dithered step is exact only to within 2^-16.
     - low
     - Wording corrected.
     - Review calculation

Plan revision after feature completion
--------------------------------------

The plan was revised once every unit ran at the top level, and the revision
was reviewed in the same way. The rows below record what the review found in
the routes the revision weighed against the image miss and the skew loop's
low-frequency band.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V3
     - Products of the window's second lane-0 sample on two product sets that
       alternate over shared lane words leave the window-phase combinations
       hidden. Every subset of windows has its own window-phase sum S, so an
       update holds 34 distinct sums against 36 unknowns. Only separate sums
       per set (64 sums against 36 unknowns) make S solvable, which fills
       both RAM macros, and the extra lane-0 sums would need 34 port slots in
       a 32-cycle gap between windows.
     - high
     - The route is not taken. The image miss stays listed in the known
       issues with its bounds (*Pecos-TIADC calibration algorithm*,
       Window-phase limit).
     - Review calculation
   * - V4
     - A median gate and a floating-point frequency would have overstated
       the same route. Single draws of the window phases scatter from 4 dB
       worse to 6 dB better than the median, and the loop's frequency from
       R-bar/P-bar rotates the estimate of S by about 1 rad at 0.02 fs.
     - high
     - As V3: the route is not taken, so no gate is run.
     - Review calculation
   * - V5
     - Freezing the skew loop near DC, or scaling its step with its
       sensitivity, gives up the tones from 0.02 to 0.05 fs. Range-edge skews
       alternating at ±1 ps and left frozen give -56 dBFS at 0.05 fs and -64
       dBFS at 0.02 fs, and a step scaled by w sin w falls by 16 to 100 times
       and cannot converge in 40 updates.
     - high
     - The normalised skew step is kept down to 0.02 fs, with the near-DC
       freeze below the band (about 0.014 fs). Each skew is clamped against
       the lane mean at ±1 ps, and the step is capped per update.
     - ``loop_skew_walk``: 40 updates on a 0.02 fs tone, then a 0.13 fs tone
       that must converge within 40 updates as from a range-edge start

Word-serial update arithmetic
-----------------------------

The update's arithmetic was rewritten for a 20-bit datapath, with every
statistic class read through one leading-one shift into 15-bit mantissas
(*Pecos-TIADC calibration algorithm*, Update arithmetic). A reviewer who had
no part in it got the requirements, the algorithm document and the new
arithmetic, and compared old and new forms in exact integers on statistics
from a converter model of their own: -1 dBFS tones from 0.02 to 0.40 fs and
-6 dBFS noise, range-edge and converged lane sets, W = 12 and 16. Every
update test decided as before, offset and gain errors stayed within 1 to 4
LSB of the old forms and skew errors within 2 % from 0.10 fs up. N5 was found
by a test, not by the review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - The skew prefix sums overflow 20 bits at low frequencies. At W = 12
       with a 0.02 fs tone and range-edge lanes, ``t = 626,043``, and the
       prefix sums saturate in 37 of 40 updates at 0.02 fs and 25 of 40 at
       0.05 fs, so some lane errors above 64 flip their sign.
     - high
     - t, the prefix sums, pm and e are held in two words (40 bits), and
       only n is saturated to 20 bits (±2^19, against ±2^23 before, far
       beyond any physical error).
     - Model self-test (random statistics against a second implementation);
       loop unit bench, every update bit-exact; ``monitor_last_step``
       (a step above 65,535); ``make sweep`` cases ``t0.02`` and ``t0.05``
   * - N2
     - The skew normaliser ``N = a ((a - b) >> 1)`` can be 0 for
       DC_SHIFT of 11 or more, because a and b carry only 13 bits. With
       DC_SHIFT 14 and a 0.002 fs tone, a = 6581 and b = 6580, and seven
       lanes flip the sign of their error.
     - medium
     - DC_SHIFT values above 10 are reserved. Up to 10 the near-DC test
       guarantees ``a - b >= 4`` whenever the skew loop learns. The
       arithmetic stays bit-exactly specified for every value.
     - Model self-test; ``loop_freeze +case=near_dc``; the loop unit bench
       draws DC_SHIFT from 0 to 24, reserved values included, bit-exact
       against the model
   * - N3
     - When the deviation shift d is 1 or more, the floors of dp and dr are
       the same on every lane and add the same term to every pair
       statistic, which the prefix sums turn into a ramp of up to about 6
       skew LSB per update.
     - low
     - Accepted. d is 1 or more only while lane powers differ by more than
       about 3 %, during pull-in, and every converged case has d = 0. The
       ramp moved no image figure of the study.
     - ``make study`` with both arithmetics (algorithm document, Update
       arithmetic)
   * - N4
     - CRC walks of repeated snapshots hold the bank's read port, so a
       phase of the update program that reads the bank can run past the end
       of its slot. The longer commit delay also changes the figures other
       sections quoted (a mode change held for up to 8,149 cycles,
       WINDOW_COUNT holding N for 8,144 cycles).
     - low
     - The interface specification states how many walks each slot absorbs
       and what happens beyond (a later phase starts late, fields are still
       read in their named cycles, the commit waits for the program's end),
       and the other figures are updated. The bound checker asserts that
       a loop's shadow writes follow its step read and keep loop order, and
       that they fall inside the loop's slot in an update without walks.
     - Loop unit bench line with several snapshot walks in one update;
       ``snapshot_*`` tests; ``loop_walks`` (walks through every phase, the
       commit past n_last + 8192)
   * - N5
     - The concentration test's X, the mean square of the difference of
       lanes 0 and 1, is a small difference of large lane powers. A tone on
       5·fs/32 whose phase makes lanes 0 and 1 nearly equal has
       ``X / 2^e = 0.95``, so X reads 0 in 15-bit mantissas while V reads
       2, and the test freezes the offset loop where it must learn.
     - medium
     - X is read with three more bits than the class mantissas
       (``ex = max(0, e - 3)``), which still fits 20 bits.
     - ``loop_freeze +case=fs32``; model self-test case

Zero-sum fill with clamped lanes
--------------------------------

A directed test found that the three mean-subtraction passes of the first
fill left the lane mean beyond 16 LSB when lanes sat at a limit, and the
fill was redesigned as two spread passes over the free lanes and a settle
pass (*Pecos-TIADC calibration algorithm*, Steps and commit). A reviewer who
had no part in it got the algorithm section and the invariants, and ran
800,000 vectors of all three ranges at every start lane, random, at and next
to the limits and one step from a zero sum, against every claim of the
section. The zero sum, the bound n >= 8 and the ranges held in every case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - Gains of lanes 0 to 6 at -2048 and 7 to 15 at 2047, GAIN_STEP_MAX 0,
       SPREAD_SHIFT 0, a tone, TRACK. Lanes 0 to 6 take nothing from the
       mean subtraction, so each of the three passes removes 9/16 of the
       rest, and the first learned update commits gains summing to +343
       (lane mean +21.4 LSB). The checks of the invariant were switched off
       by CLAMPED in exactly these updates.
     - high
     - Two spread passes share |T| over the n lanes that can still move,
       with q = floor(|T| / n) from a division in the ALU, and a settle pass
       carries what clamps left lane by lane, so every learned vector sums
       to exactly zero. The CLAMPED exemption is gone from the bound
       checkers and from the formal property.
     - ``loop_clamp_mean`` (the case, four seeds); ``loop_clamp_settle``
       (a rest of 362 to 366 LSB for the settle pass);
       ``loop_unit_clamp_mean``; model self-test; ``make formal`` set
       ``loop_zero`` (``zero_sum_at_return`` for every learning loop)
   * - Z2
     - Offsets ``[-4095]*3 + [-3412]*4 + [4095]*9`` at r = 0: every lane is
       free and T = 10,922, but lanes 0 to 2 clamp on their share of 683,
       so the first pass leaves 2,046 although the section said a pass with
       all lanes free is exactly the mean subtraction and leaves T = 0.
     - low
     - The two sentences now hold only when no lane clamps on its share.
     - Documentation
   * - Z3
     - Offsets ``[-4096]*7 + [3192] + [3185]*8`` stepped by
       ``[1]*3 + [684]*4 + [1024]*9``: lane 7 takes the whole rest of 628
       LSB in the settle pass, a total correction 1.75 times that of lanes
       8 to 15. The worst found for gains is 432 and for skews 320 LSB.
     - low
     - Accepted and stated in the algorithm document. The sum stays exactly
       zero, the pattern needs clamps in both spread passes, which only
       range-edge sets give, and the next update's steps work it off. A
       third spread pass would shrink it at 188 cycles per loop.
     - Model self-test (settle pass case); listed in the known issues

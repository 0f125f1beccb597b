Pecos-TIADC test plan
=====================

Every top-level test runs the RTL beside the C++ reference model in the
Verilator harness and compares every output in every cycle: the sixteen
output lanes, ``out_valid``, ``irq``, PREADY, PSLVERR and PRDATA. The model
and the tests are written from the specification and never from the RTL. Each
test also makes checks of its own that do not go through the model, so a
misreading shared by model and RTL still shows. Tests start from random
initial state (``+verilator+rand+reset+2``) with the bound checkers'
assertions on, and a cycle watchdog fails a test that hangs.

STAT_M and STAT_COUNT show word n from cycle n+8 exactly, neither earlier
nor later, so the harness compares every read of them. The other statistics
registers and WINDOW_COUNT are an exception, because the interface
specification fixes their value only once the words that change them have
settled. The model knows, for every read, whether the value is fixed, and
the harness compares the data of such reads only. The other reads
of these registers still have their PREADY, PSLVERR and undefined bits
checked. A STAT_P or STAT_R read waits for the lane RAM port, so the harness
lets the design choose when it completes after its two fixed wait states,
but only while a window or the loop engine may be using the port. The model
takes a window at word n as a possible port user from cycle n until its
products are due in the RAM (n+47), and the loop engine up to its commit, and
adds three cycles for the read's own pipeline. Outside those cycles the read
must complete after exactly two wait states, and it must always complete
within 192 cycles of the start of its access phase.

``make test`` runs the model self-test, every line of the test list and of
the unit test lists with its fixed seed, the oracle spur tests and two cases
of the convergence sweep.

Correction path
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it shows
   * - ``random_coef``
     - Random words and random coefficient sets loaded in FOREGROUND and
       committed repeatedly, bit-exact over 2,000,000 cycles in five seeds
   * - ``latency_modes``
     - An impulse measures the latency in FREEZE, TRACK, BYPASS and
       FOREGROUND and across mode changes in mid-traffic, always 6
   * - ``commit_atomic``
     - A commit followed at once by a shadow write: the write is held for the
       commit window and lands after the skew copy. All lanes switch on the
       same output word, checked against an independent per-lane calculation.
   * - ``saturation``
     - +3% gain and full-scale offsets at input codes -2048 and 2047
   * - ``valid_gaps``
     - Random and long ``adc_valid`` gaps, zero output while invalid and the
       specified neighbour values in the differentiator
   * - ``rst_mid_traffic``
     - ``rst_n`` in mid-traffic and mid-transfer, everything back to its reset
       value, an APB access in the first cycle after reset with its usual
       timing
   * - ``stream``
     - File-driven run used by the oracle spur tests
   * - oracle (``dv/pymodel/oracle.py``)
     - Range-edge mismatch from the converter model, coefficients computed from
       the known mismatch with the specified K and loaded by the host, spurs
       measured by FFT for -1 dBFS tones from 0.02 to 0.40 fs and for -6 dBFS
       noise. Images must stay under -82 dBFS and offset spurs under -95 dBFS,
       the path's own share 10 dB under the targets, and every spur must agree
       with the theory of the residual mismatch. Three further tones put every
       lane at the range edge with lane mean zero. In the first pattern, skew
       (±1 ps) and gain (±3%) alternate as +-+- from lane 0, the offset
       (±32 LSB) follows ++--, and the tone is at 0.38 fs and at 0.40 fs, the
       two peaks of the differentiator's flatness error. In the second
       pattern, skew and gain follow ++-- and the offset +-+-, with the tone
       at 0.40 fs, where the differentiator working on the skewed stream adds
       a second-order image. A last tone at 0.2515 fs takes a period-4
       pattern of gains (-0.543%, +1.635%, +0.446%, -1.538%), skews (+-+-,
       ±1 ps) and offsets (++--, ±31 LSB), the worst of a random search over
       such patterns for the offset spur that truncated gain rows and the
       rounding of ``dr`` leave. A stream without correction must exceed both
       limits. A case in the known-issues list is excused only for the checks
       its line names (``oracle <case> image``), which may be ``image``,
       ``offset`` and ``signal``. A failed equations, theory or detection check,
       or a simulator that exits with an error or an assertion, always fails.

Registers, modes and resets
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it shows
   * - ``reg_reset_access``
     - Reset value and access type of every register against the register
       header, unmapped addresses, the read-only statistics window, reserved
       bits
   * - ``reg_pstrb``
     - Partial writes to read-write and coefficient registers, including a
       shadow write during a CRC walk
   * - ``reg_pslverr``
     - Every disallowed access, each leaving all state unchanged. In TRACK,
       WINDOW_COUNT counts windows by itself and is left out of the
       comparison, and after TRACK is left the test waits 48 cycles for the
       last windows to land.
   * - ``fg_load_commit``
     - Foreground loads and commits checked at the output, readback of both
       copies
   * - ``mode_changes``
     - Every mode change in mid-traffic, leaving FOREGROUND with uncommitted
       writes and a later commit that must not show them
   * - ``soft_reset``
     - Soft reset in mid-traffic, an access in the first cycle after it, and
       a soft reset requested just after a COMMIT, which waits for the commit
       window so the new skews survive
   * - ``reset_first_write``
     - A write set up in the first cycle after ``rst_n`` (MODE_REQ, a refused
       SHADOW write, HOLDOFF or SNAPSHOT) and in cycle a+1 behind a soft
       reset written in cycle a (a SHADOW write in FOREGROUND, MODE_REQ or
       SNAPSHOT), each in mid-traffic in every mode, with ``rst_n`` also
       falling inside a commit window and inside a snapshot walk. Every
       write completes without a wait state and acts on the state the reset
       left, and a shadow write behind a soft reset survives the reload of
       the shadow copy.
   * - ``snapshot_restore``
     - Snapshot lock and CRC, restore with a good and a bad CRC, a rejected
       restore followed by TRACK and FREEZE with the active bank unchanged,
       and a mode request written during the restore check
   * - ``snapshot_abort``
     - RELEASE and SOFT_RESET against a SNAPSHOT from the second word of its
       walk to its publishing cycle a+51: the lock and SNAP_VALID clear, past
       a+52 SNAP_VALID is still clear and SNAP_CRC keeps the earlier CRC
       (computed bit-serially in the test). A RELEASE acting in a+52 keeps
       the new CRC. A RESTORE right behind an abandoned walk commits, and the
       next SNAPSHOT gives the CRC of the active bank.
   * - ``irq``
     - IRQ_ENABLE, W1C and ``irq`` timing with RESTORE_ERROR as the source
   * - ``random_apb``
     - Long random APB traffic over the whole map with random data traffic
   * - ``reg_read_pwdata``
     - Every control register, the statistics window and both banks (loaded
       with different random sets) read twice with PSTRB at 0 and PWDATA
       given a new value in every wait state, which the APB protocol allows
       in a read. The data must match the model and the loaded sets.

Calibration statistics
----------------------

These tests run in TRACK with every loop disabled. Each takes the snapshot
lock before its last accumulation ends, so the loop's commit waits and the
sums stay in place. Once 48 cycles have passed after the last window, the
test reads WINDOW_COUNT and all 86 statistics registers and lists every one
that differs from the model. The values must also satisfy relations that
need no model: WINDOW_COUNT is 2^W, J is min(C, 2^16) / 64, CL is at most
the window count, P is at most N·L², R[l]² is at most P[l]·P[l+1] and BS² is
at most J·BQ. Random statistics reads during the accumulation check the wait
states of STAT_P and STAT_R (at most 192, and two when the model knows the
lane RAM port is free) and the data whenever the model has it settled, which
for STAT_M and STAT_COUNT is always. Every accumulation that the test starts
by entering TRACK also reads STAT_COUNT or a STAT_M with its access phase in
cycle c0 + 7, one cycle before its first candidate c0 is due, and it must
read zero.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it shows
   * - ``stats_basic``
     - A tone with the receive window open and no hold-off, one accumulation
       for each W from 12 to 16 (W = 16 runs about 3.1 million cycles), a
       random QUAL_LEVEL so that the level saturation is reached in some
       runs, and kept windows at the minimum spacing of 32 words. The test
       computes the last word n_last from the LFSR seed, and a lane-sum read
       in cycle n_last + 8 must already show the value that then holds.
   * - ``stats_tdd``
     - Receive gaps and AGC steps inside the accumulation with random
       hold-offs up to 600 clocks, and with both hold-offs at zero. Partial
       windows are discarded and the schedule goes on. With ``+rewrite=1``
       HOLDOFF is rewritten while hold-offs run, which must keep their own
       length and overlap with later ones, and QUAL_LEVEL is rewritten in
       mid-accumulation, which must wait for the next start. An AGC strobe
       up to four cycles before a soft reset in TRACK must block the first
       candidates of the new accumulation, and AGC strobes in the low cycles
       of ``rst_n`` must be ignored. Three accumulations are read back.
   * - ``stats_valid``
     - ``adc_valid`` drops of 1 to 3 cycles inside the accumulation
   * - ``stats_clip``
     - Bursts of raw clip codes on some or all lanes inside the accumulation,
       CL non-zero and exact
   * - ``stats_reset``
     - Soft resets in TRACK and ``rst_n`` in mid-accumulation, each followed
       by a statistics read set up in the first cycle after it, which must
       read zero, then a full accumulation whose schedule restarts from the
       LFSR seed and whose receive hold-off runs again after the reset
   * - ``stats_modes``
     - TRACK left for FREEZE, BYPASS or FOREGROUND with the last word one
       before, on or one after a candidate or half-way between two, and
       entered again, with new coefficients and soft resets in between. The
       sums and WINDOW_COUNT hold outside TRACK and are read exactly 48
       cycles after the last word m. A lane-sum read in cycle m + 8 must show
       the held value, and a STAT_COUNT read in m + 7 one less. A full
       accumulation follows that continues the LFSR sequence.
   * - ``stats_conc_short``
     - The receive window open only for words n-1 to n+2 of every candidate
       n (no hold-off), so each accumulation counts two qualified words per
       window and ends with C = 2N - 1 and J = 127, fewer than the 1024
       blocks of the concentration test. The loops learn in TRACK on a -12
       dBFS tone 101 kHz above fs/16, which fires that test in a full
       accumulation. Two updates are compared with the model, and the
       offset loop must show REASON 5 exactly when the offset test, worked
       out from the STAT_M and STAT_COUNT reads, fires.

Loop update
-----------

These tests load a range-edge lane pattern with lane mean zero into the
active bank in FOREGROUND (one lane pair at ±32 LSB, ±3 % and ±1 ps) and
then run in TRACK on a -1 dBFS tone at 0.13 fs with W = 12, so the loops have
the loaded mismatch to remove. The model computes every update bit-exactly
and the harness compares the outputs, the commit window, STATUS and every
register read in every cycle. Between the last window and the commit the
loop engine may read the bank and write the shadow values in any order, so
SHADOW reads there are not compared and coefficient transfers may be held.
HEALTH_* and GEAR change exactly at the end of the commit cycle and are
compared in every cycle, except REASON in the one cycle in which a commit
starts to wait for the snapshot lock. REASON must then read 9 while the
commit waits. After every update the test reads UPDATE_COUNT, GEAR, STATUS,
IRQ_STATUS, the three HEALTH registers and both banks, and checks without
the model that every learned vector sums to zero, that no lane moved by more
than twice LAST_STEP plus one and the lane mean of the set before (with
CLAMPED set, by more than 17 times LAST_STEP and the lane sum of the set
before, because the other lanes take the share of a clamped one), that a
frozen loop's
values are unchanged, that UPDATES counts the learned updates and that GEAR
follows the reset schedule. It also runs the two monitors of each loop from
LAST_STEP and CLAMPED with the CONV_CFG and DIV_CFG in force when the update
started, and checks CONVERGED, DIVERGED and their IRQ_STATUS bits against
them, which it then clears. The monitors and the starvation counter run at
their reset configuration in these tests.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it shows
   * - ``loop_track``
     - Six (or four) updates with every loop learning, the first steps at
       STEP_MAX and the first gear change after four updates, with random
       SHADOW, HEALTH and GEAR reads during each update (their PREADY and
       PSLVERR compared)
   * - ``loop_disable``
     - One loop disabled in LOOP_ENABLE over three updates: REASON 1, its
       coefficients equal to the loaded set bit-exactly, the others learning
   * - ``loop_snapshot``
     - SNAPSHOT taken before n_last + 8192 and held past it: REASON 9, no
       commit, UPDATE_BUSY high, then RELEASE in cycle r and the commit in
       r+2 (UPDATE_COUNT checked on both sides of it), the next
       accumulation starting in the commit cycle and one more update. Two
       lines place the SNAPSHOT 300 and 420 cycles after the update starts,
       inside the tests phase, whose offset test reads the active offsets
       through the port that the CRC walk then holds
   * - ``loop_walks``
     - SNAPSHOT and RELEASE pairs through an update, the RELEASE in s+52 so
       that every walk finishes and the next SNAPSHOT two cycles later. One
       line runs them from u0 + 1025 to u0 + 4096 (29 walks in the offset
       slot), the other from u0 + 257 until n_last + 8122 (more than 140
       walks), so the lock is free again before n_last + 8192 and the commit
       waits for the last phase. The commit cycle seen at ``irq`` must lie
       from n_last + 8192 to n_last + 8192 plus 48 cycles per walk and
       outside every lock, and the committed coefficients and HEALTH fields
       must match the model, which takes the commit cycle from the design
       within those bounds. One more update follows.
   * - ``loop_soft_reset``
     - Soft reset at a random point of an update after a first one: no
       commit, both banks equal to the active set before the update,
       UPDATE_COUNT, GEAR and HEALTH cleared, a new accumulation from the
       reset and an update after it
   * - ``loop_soft_reset_commit``
     - SOFT_RESET written with its access phase in cycle a-1 of a loop
       commit, so that it acts at the end of the commit cycle a: no commit,
       both banks equal to the active set before the update, UPDATE_COUNT,
       GEAR and HEALTH cleared, IRQ_STATUS (cleared before) still 0, the next
       accumulation's first candidate in a+2 and an update after it
   * - ``loop_common_offset``
     - A loaded set of ±512 pairs with 50 LSB added to every offset: the
       offset loop learns in every update, since the offset test takes the
       active offsets against their lane mean, and its learned vector sums to
       zero from the first update
   * - ``loop_clamp_mean``
     - Gains of lanes 0 to 6 loaded at -2048 and of lanes 7 to 15 at 2047
       (lane sum 4087), offsets and skews within ±100, GAIN_STEP_MAX 0 and
       SPREAD_SHIFT 0, and a -1 dBFS tone drawn between 0.06 and 0.38 fs at
       least 0.004 fs from a multiple of fs/32. After each of two updates
       the gain loop has learned with LAST_STEP 0, every value lies in its
       range, and every loop that learned shows CLAMPED exactly when a lane
       sits at lo or hi and has a committed vector summing to zero, so its
       lane mean is within 16 LSB
   * - ``loop_clamp_settle``
     - As ``loop_clamp_mean`` with gains of lanes 0 to 3 at -2047, lanes 4
       and 5 at -1448 and lanes 6 to 15 at 2047 (lane sum 9386). Lanes clamp
       on their shares in both spread passes, so the settle pass carries 362
       to 366 LSB, whatever lane the visiting order starts from
       (``zero_sum_settle_carried``)
   * - ``loop_mode_pending``
     - MODE_REQ to FREEZE, BYPASS or FOREGROUND written during the update or
       in the commit window (held to a+5): the mode in force stays TRACK
       with MODE_PENDING up to the end of max(done + 1, a + 5), the commit is
       made and the loops then show REASON 2
   * - ``loop_clip``
     - A tone driven into the clip codes for one or two accumulations: all
       loops frozen with REASON 4, coefficients and gears held, the update
       still counted, then a clean accumulation in which all loops learn
   * - ``loop_commit_cycle``
     - Writes whose access phase is in cycle a of a loop commit, one per
       update: a SHADOW write in a commit that the snapshot lock delays
       (held, then refused), a SOFT_RESET, and a MODE_REQ to FREEZE, BYPASS
       or FOREGROUND. Each completes in a+5, and the active bank then holds
       all 48 values of the model's update. After the SOFT_RESET the shadow
       bank holds them too and UPDATE_COUNT reads 0. Before these,
       WINDOW_COUNT reads N when taken in cycle a and 0 from a+1 (one seed
       reads it in a and a+3, the other in a-2 and a+1)
   * - ``loop_freeze``
     - One line per tone where the update tests must freeze loops, three
       updates each from a set of ±512 pairs: 3·fs/16 (offset 5, gain and
       skew 6), 5·fs/32 (gain and skew 6), 0.49 fs (skew 7), 0.01 fs (skew
       8), a 20 LSB tone (gain and skew 3), an 8 LSB tone whose power sum
       stays under 2^25, so that E = 0 (gain and skew 3), a tone 101 kHz above fs/16
       (offset 5 from the concentration test), and lane 5 sampled 0.15
       periods late at 0.40 fs (gain and skew 6 from the pair products alone).
       The expected reasons come
       from the update tests of the algorithm, not from the model, and every
       frozen loop's coefficients read back as loaded

Monitors, interrupt and starvation
----------------------------------

These tests use the tone source of the loop tests and its per-update checks.
Where a test wants a loop to settle in a few updates, it loads a small lane
pattern (about 2 LSB, 0.1 % and 0.05 ps) and sets GEAR_UPDATES to 0, so every
loop steps in its final gear from the first update, and it uses a tone at
0.21 fs, where the skew loop's steps settle below the convergence threshold
as well. The harness compares every register read, ``irq`` and the outputs
with the model as in every other test.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it shows
   * - ``monitor_step``
     - The offset loop (SHIFT_FINAL 2) reports CONVERGED on a small mismatch
       at the reset CONV_CFG and DIV_CFG. An 8 LSB offset step on one lane
       of the converter then makes CONVERGED fall in the next update with no
       interrupt bit, and it rises again within 12 updates. At both rises
       IRQ_STATUS.CONVERGED reads 0 when taken in the commit cycle a and 1
       when taken in a+3.
   * - ``monitor_diverge``
     - One converter lane whose gain moves against twice its gain coefficient
       drives the gain loop to the lower end of its range. DIVERGED rises
       after eight clamped updates at the reset DIV_CFG, with
       IRQ_STATUS.DIVERGED from a+1 and ``irq`` (enabled for the diverged
       bits only) first high in a+2. Once cleared, ``irq`` stays low in the
       next clamped update, because the flag does not rise again.
   * - ``monitor_quiet``
     - Twelve updates in the final gears at the reset thresholds: every loop
       converges within the first half and keeps CONVERGED to the end, and
       no loop reports DIVERGED. CONV_CFG is then written with a threshold
       of 0 during an update. No flag moves at the write or in that update,
       and the next update clears CONVERGED of every loop without an
       interrupt.
   * - ``irq_same_cycle``
     - With both COUNT fields at 0, each learned update after a soft reset
       raises both monitor bits of every loop together with UPDATE_DONE. A
       W1C of those bits completing in cycle a leaves them set, one in a-1
       does too (the events of a set them again), and one in a+1 clears them.
       STARVED at STARVE_LIMIT 1 behaves the same way: a W1C in the cycle of
       the event leaves it set, one in the cycle after clears it and one in
       the cycle before does not stop the event.
   * - ``starve``
     - STARVE_LIMIT of 1 to 3 in TRACK with the receive window closed:
       ``irq`` (enabled for STARVED only) rises exactly two cycles after the
       end of every cycle r + k × STARVE_LIMIT × 1024 and at no other time.
       The count restarts with a soft reset in mid-count and with entering
       TRACK again, holds no event in FREEZE, and follows a larger limit
       written while it runs. With a limit of 256 a full accumulation and
       its commit in cycle a lie inside one period, and STARVED comes at
       a + 262,144. STARVE_LIMIT 0 never sets it.
   * - ``monitor_reset``
     - With CONVERGED set on every learned update and DIVERGED on the second
       in a row, a soft reset in mid-accumulation and later ``rst_n`` in
       mid-run. A read set up in the first cycle after each completes in its
       usual two cycles, and every HEALTH field, UPDATE_COUNT, WINDOW_COUNT,
       GEAR and STATUS reads its cleared value, IRQ_STATUS unchanged by the
       soft reset and zero after ``rst_n``, and CONV_CFG, DIV_CFG and
       STARVE_LIMIT their reset values after ``rst_n``. The next update after
       each reset raises CONVERGED again and leaves DIVERGED low, so the run
       counters were cleared.
   * - ``monitor_last_step``
     - Lane 5 of the converter half a sample late on a 0.05 fs tone, the
       skew loop at SHIFT 0 with SKEW_STEP_MAX 65535 and LEAK_SHIFT 1, and
       skews of -1510 and +1510 loaded on lanes 5 and 6: the model's largest skew step
       of the first update must exceed 65535 (else the stimulus has failed),
       LAST_STEP reads 65535 and the loop learned, and the monitors, compared
       with the model, see the whole step
   * - ``power_cycle``
     - All three loops converged, a SNAPSHOT of the active set with SNAP_CRC
       equal to an independent CRC, then ``rst_n``. In FOREGROUND an image
       with one coefficient changed and one with a changed CRC are refused
       with RESTORE_ERROR and both banks left at zero. The good image is
       committed, an independent reference path checks every output word
       against it from input word a+49 of the RESTORE in cycle a, GEAR reads
       the final gear of every loop, and the next two updates in TRACK step
       every loop by less than 64, the converged scale.

Convergence sweep
-----------------

``make sweep`` runs the ``track`` test of the harness once per case, all
cases in parallel, and judges the results in Python. The converter model
writes each case's stimulus at test time: the range-edge mismatch of the
named seed (7 unless given), each lane's signal taken exactly at its delayed
instant (an ideal fractional delay), and 12-bit quantisation. The file holds
per word the sixteen codes with ``adc_valid``, ``rx_window`` and
``agc_step``. The harness plays the file cyclically, loads
an all-zero set in FOREGROUND, enters TRACK and runs 40 updates at W = 12
with the default steps, comparing every committed coefficient, HEALTH field
and GEAR with the model after each update as the loop tests do. After the
last commit it records 65,538 output words from the first input word
corrected with the last committed set. A file can be switched for a second
one after a given update, at the same position, so the signal stays
continuous.

Tones lie 1.4e-5 fs above their nominal frequency, as in the study, and then
on the nearest odd bin of the 2^20-sample record, so the tones near 3 fs/32
and 5 fs/32 do not repeat every 32 samples. Every file is a whole number of
records long. The record is taken by FFT without a window (images at f + i
fs/16 and offset spurs at i fs/16), and for noise the image bands come from
a regression of the error spectrum on the ideal one, with the samples near a
clip code gated out of both. The noise case's figures themselves come from
the committed coefficients by first-order theory, the one method for noise
given in *Pecos-TIADC calibration algorithm*, Study, and its record serves
the agreement check only. Every case makes two checks:

* The measured spurs agree with the prediction of the double-precision
  correction path for the true mismatch and the committed coefficients,
  within 10 % of the predicted magnitude plus -106 dBFS (-94 dBFS for noise
  and -90 dBFS for a tone on the fs/16 grid). A disagreement always fails.
* The main tones and the noise meet -72 dBFS for images and -85 dBFS for
  offset spurs.

A case whose failure is understood is listed in the known-issues list with
the checks it may fail, as in ``sweep t0.13 image # reason``. It reads XFAIL
when every failed check is named on its line, FAIL when any other check
fails, and XPASS once all its checks pass. A line that names a check the
case does not make fails the case, and a line for a case that does not exist
or with a name outside the table below stops the run. The harness run and the
theory check can never be named.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check name
     - Check
   * - ``image``, ``offset``
     - The image or offset target of a main tone or the noise
   * - ``signal``
     - The tone within 0.1 dB of -1 dBFS in the record
   * - ``hold``
     - Every loop frozen in an update keeps its coefficients bit-exactly
   * - ``offset_frozen``, ``gain_frozen``, ``skew_frozen``
     - The case's own freeze of that loop in every update, coefficients
       bit-exact to the start set
   * - ``offset_convergence``, ``gain_convergence``, ``skew_convergence``
     - The case's own 20 dB fall of that loop's rms residual
   * - ``events``
     - The freezes and learning that the ``clip`` and ``tdd_agc`` events
       require, and clip bursts that reach an accumulation
   * - ``image_reference``, ``offset_reference``
     - The spur within 20 dB of the reference case
   * - ``power_cycle``
     - The snapshot, the record after the restore and the updates that
       follow it in the ``power_cycle`` case

``make test`` runs ``t0.13`` and ``clip``, which freezes every loop and is
judged against ``t0.13``. The study met both targets at 0.13 fs, but on the
RTL that tone misses the image target like most others, so ``t0.13`` reads
XFAIL there on its image alone, and its theory check, offset target and
loop checks must pass.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Stimulus and checks of its own
   * - ``t0.02`` .. ``t0.40``
     - -1 dBFS tone at 0.02, 0.05, 0.10, 0.13, 0.25 fs - 0.6 %, 0.25 fs +
       0.6 %, 3 fs/32, 5 fs/32, 0.31 and 0.40 fs
   * - ``noise``
     - Gaussian noise at -6 dBFS flat over 0.05 to 0.40 fs. The loops learn
       on 48 records in turn, each an independent realisation periodic in
       the record, so the lane means see the noise's own content at k fs/16
       as they do with the study's noise, which is drawn anew for every
       update. The record after the last commit comes from one further
       realisation whose bins on k fs/16 are empty, so that the offset line
       shows in the FFT of its error for the agreement check
   * - ``on3fs16``
     - Tone exactly on 3 fs/16: the offset loop frozen on the offset test and
       gain and skew on the spread test in every update, offsets bit-exact
       to the start set
   * - ``fs16+101k``
     - Tone about 101 kHz above fs/16: the offset loop frozen in every
       update, offsets bit-exact, and the rms residual of gains and skews at
       least 20 dB under the start
   * - ``t0.49``
     - Tone at 0.49 fs: the skew loop frozen (near fs/2) in every update,
       skews bit-exact, offsets and gains at least 20 dB under the start
   * - ``skew_step``
     - Tone at 0.10 fs, lane 5 0.5 ps later from update 21 on: spurs after
       update 40 against the step's mismatch, and within 20 dB of ``t0.10``
   * - ``loop_skew_walk``
     - 40 updates on a tone at 0.02 fs, where the skew loop still learns on
       a weak and noisy statistic, then 40 updates of ``t0.13``: spurs after
       update 80 within 20 dB of ``t0.13``, which starts from the range edge
       in gear 0
   * - ``tdd_agc``
     - Tone at 0.13 fs with receive gaps of 9,000 words every 61,000, AGC
       steps of 1.5 dB every 47,000 words and three-word ``adc_valid`` drops
       every 97,000 words: every loop learns in every update, and the spurs
       are within 20 dB of ``t0.13``
   * - ``clip``
     - Tone at 0.13 fs with a +7 dB burst of 100,000 words and short bursts
       of 2,500 words: every update whose accumulation overlaps the long
       burst by more than (N/4 + 2) x 63 words (so more than N/4 clipped
       windows) is frozen on clipping, every update that meets no burst
       learns, frozen loops hold bit-exactly, and the spurs are within 20 dB
       of ``t0.13``
   * - ``power_cycle``
     - ``t0.13`` followed by SNAPSHOT, ``rst_n`` and RESTORE of the saved set
       with its CRC: the record from the restore's commit on gives the same
       spurs within 0.01 dB, and four more updates run in the final gears
       with steps no larger than twice those of updates 31 to 40

The window-phase term of the statistics makes the residual after 40 updates
a random draw, and two runs that differ only in their window phases give
spurs whose ratio is that of two Rayleigh amplitudes. The 20 dB allowed
against the case without events is the 1 % point of that ratio.

Unit testbenches
----------------

A unit testbench drives one unit through its own ports, with the bound
checkers on and random initial state. The statistics engine is checked
against sums that the C++ driver computes from its own stimulus, and the loop
engine against the reference model's update functions. ``make unit`` builds
and runs both alone.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - What it shows
   * - ``tic_stats``
     - Windows exactly 32 cycles apart and at random spacing up to 63, with
       samples at ±4095, at the saturation level and across the range, in
       accumulations of 1 to 65,536 windows. Every lane's P and R is read
       bit-exactly through the host read port and the loop's RAM port. Host
       reads at random times during accumulation follow the handshake,
       return the lane as it stood before or after the window in flight, and
       never drop or delay a window. The flop registers read back what is
       driven, STAT_M with a random carry of -1, 0 or +1 pending on every
       lane. After done the loop's RAM reads and writes and the multiplier
       products are checked. Restarts (also with a window still in flight),
       soft reset, leaving TRACK and ``rst_n`` in mid-accumulation, and zero
       sums before the first window, are covered as well.
   * - ``tic_loop``
     - The bench plays the statistics engine (``done`` from n_last + 42, the
       lane RAM and the multiplier), the lane sums and the concentration
       detector, the sequencer with the bank and the snapshot lock, and the
       configuration. Each update draws statistics, a configuration and
       often a new active set, and compresses the accumulation to a few
       dozen cycles, so about a hundred updates run per second. The expected
       engine follows the reference model's ``compute_update``, monitors and
       gear schedule with the model's timing constants. Every cycle it checks
       HEALTH, UPDATE_COUNT, GEAR, UPDATE_BUSY, the mode hold, the commit
       request and the three event outputs, and in the cycle the commit is
       due all 48 shadow values, each of which must have been written during
       the update.

The tests of the loop engine's unit bench are below. Statistics come from a
synthetic tone or band noise with random lane mismatch, or are set to an
extreme. A mismatch prints the update, its statistics, configuration,
active set and expected result, and a watchdog fails an update that has not
committed 16 cycles after it was due.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it shows
   * - ``loop_unit_random``
     - 400 updates of mixed statistics (tone, noise, large mismatch, low
       power, clipping, spread, fs/2, DC, tones on k·fs/16, concentration,
       zero sums, full scale) and configurations with every field also at
       its ends (GEAR_UPDATES 0 and 255, LEAK_SHIFT up to 31, SHIFT above 16,
       STEP_MAX 0 and 65535, thresholds and counts 0 and 255). The
       configuration changes after the update starts and LOG_WINDOWS during
       the accumulation. Some updates wait for a snapshot lock, and some
       accumulations are long against a small STARVE_LIMIT, so STARVED fires
   * - ``loop_unit_saturate``
     - 300 learned updates, so that UPDATES and both monitor runs reach 255
       with counts of 255, then 40 updates whose gain step exceeds 65,535
       (SHIFT 0, STEP_MAX 65535 and leakage), so LAST_STEP saturates while
       the divergence monitor sees the full step
   * - ``loop_unit_extremes``
     - Zero power (also with POWER_FLOOR 0), C = 0, every port at the end of
       its width, full-scale tones at W = 16, clip counts over the limit,
       huge spreads, J = 1024 with concentration, and the freezing cases,
       with large STEP_MAX and random shifts
   * - ``loop_unit_clamp_mean``
     - 60 tone updates whose active vectors hold some lanes at lo and the
       rest at hi (the first with lanes 0 to 6 at lo and every STEP_MAX 0),
       some lanes also anywhere in the range. Every vector that a loop
       learns must commit with a sum of exactly zero
   * - ``loop_unit_freeze_reasons``
     - Each freezing test in turn with random LOOP_ENABLE, then TRACK left
       (REASON 2), sometimes before n_last + 48 so that the accumulation is
       discarded, and a restore commit out of TRACK that sets the gears
   * - ``loop_unit_snapshot_wait``
     - Snapshot locks over the commit cycle, taken in it, released just
       before it or in it, long locks, and CRC walks that refuse the bank's
       read port during the update: REASON 9 while the commit waits and the
       commit in the first cycle without the lock
   * - ``loop_unit_soft_reset``
     - Soft resets in the commit cycle (also after a wait), while the commit
       waits, during the computation and around n_last + 48: the update
       discarded, UPDATE_COUNT, GEAR and HEALTH cleared and the next update
       computed from the reset dither state
   * - ``loop_unit_concentration``
     - 120 updates with J = 1024 and a BQ whose class shift h is 2, 4 or 6
       (rms block values a of 512 to about 3,700), V placed 0 to 3 steps
       under or 1 to 3 steps over ``sh(X, W + CONC_SHIFT + h + 2 - ex)``
       with CONC_SHIFT 0 to 6, and the bits that the shifts drop from BQ and
       BS at random. Small lane sums and equal active offsets keep the offset
       test quiet, so the offset loop's REASON and steps show the verdict.
       The test also fails unless the model agrees with the placement and
       turns over within one step of V, and unless both verdicts occurred at
       every h

Bound checkers
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Properties
   * - ``tic_datapath_checker``
     - ``out_valid`` is ``adc_valid`` delayed by 6, outputs zero while invalid,
       every lane applies the coefficient bus of its stage, offsets, gains and
       skews of one set land on the same word
   * - ``tic_coef_bank_checker``
     - Active copy changes only after a commit pulse (offsets and gains) and
       three cycles later (skews) and then holds the shadow values of the
       commit, shadow copy still while busy
   * - ``tic_apb_checker``
     - APB4 completer rules, requester stability while PREADY is low (PWDATA
       only in a write),
       registers and commands changed only by completed writes, the refused
       and held writes of the formal set ``regs``, IRQ_ENABLE, IRQ_STATUS and
       ``irq`` against reference registers, at most 192 wait states
   * - ``tic_seq_checker``
     - Mode changes only at safe points and at the first one, snapshot lock
       blocks commits and restores, a restore commits only when it decides,
       loop commits only in TRACK
   * - ``tic_capture_checker``
     - Candidates 32 to 63 words apart, first candidate at r+2, windows and
       counted words only from qualified words
   * - ``tic_loop_step_checker``
     - Vector sum T exact when a zero-sum pass takes it, every lane written
       once per pass and all sixteen before a zero-sum pass, every written
       value in its coefficient range (a frozen skew loop in the 12-bit
       field), the values of the last fill pass summing to zero,
       POWER_FLOOR read only in cycle u0 + 256
   * - ``tic_loop_checker``
     - Shadow writes of a loop only after its step fields are read and in
       loop order, the commit never before n_last + 8192 nor under the lock,
       and taken once the program has ended and the lock is free. In an
       update that never saw the snapshot lock the program also ends before
       the commit cycle, every loop writes only in its slot and the commit
       comes in n_last + 8192 exactly. Frozen loops kept, lane means, loop writes only in TRACK,
       a frozen loop writes back its active values, the shadow vector of a
       learning loop summing to zero after its fill and at the commit

Formal proofs
-------------

``make formal`` proves properties of single units with SymbiYosys, reading
the RTL through Yosys's ``read_slang`` front end. Each property set in
``dv/formal`` has a harness that instantiates its unit through the thin
wrapper with flat ports that its layout uses (``syn/units``, because slang
refuses a top module with interface ports),
leaves the unit's inputs free and states what the neighbouring units
guarantee as assumptions. The three sets of the register block (``regs``,
``regs_irq`` and ``regs_wait``) share one harness, which connects the
block's interfaces itself and holds the APB requester's rules, and each
script picks its properties through the harness's ``Properties`` parameter. The ``read_slang`` flow takes only immediate
assertions and clocked ``assert property`` statements of one expression, so
every property is written as a plain implication over the current cycle and
history registers that the harness keeps. Every property also stands as
concurrent SVA in the unit's bound checker, under a name starting with
``formal_``, so that every Verilator test checks it too.

The clock gates of the bank, the capture unit, the register block, the
sequencer and the loop engine are modelled with a latch for simulation. Before the proof, ``formalff -declockgate`` turns each
gated register into a register with a clock enable, which behaves the same at
every rising edge and lets the solvers work on one clock.

Where a unit holds the 48 coefficients, the harness ties the bank's read port
to one lane and kind that the solver picks in the first cycle and then holds.
A property proved for this probe holds for every coefficient, and a property
that says all sixteen lanes change on one clock follows from proving that the
probed lane changes exactly on that clock.

Every set has a proof task and a cover task, and the cover task must reach
the trigger of every implication that could otherwise hold vacuously. A set
passes only when its proof closes and every cover is reached. A failed,
undecided (an induction step that does not close) or timed-out task fails
the set, and ``make formal`` prints one line per set and fails if any set
fails. A set listed in the known issues as ``formal <set>`` is reported as
XFAIL while it fails and as XPASS once it passes. ``python3 dv/formal/run.py
--only <set>`` runs single sets. Every set is proved on the current RTL, and
the whole target took 6 min 14 s with ``JOBS=2``.

.. list-table::
   :header-rows: 1
   :widths: 42 14 14 12 18

   * - Property
     - Unit (set)
     - Method
     - Depth
     - Result
   * - The active offsets and gains change only at the end of a commit pulse,
       the active skews only three cycles later, whatever the writes, reloads
       and bypass
     - ``tic_coef_bank`` (``coef_bank``)
     - k-induction
     - 6
     - proved
   * - A commit loads the shadow offsets and gains of every lane at the end of
       its pulse, and the shadow skews as they stood at the commit three
       cycles later, when the skew product stage reads them
     - ``tic_coef_bank`` (``coef_bank``)
     - k-induction
     - 6
     - proved
   * - The correction path sees the active copy, or zero in bypass, the skews
       three cycles after the offsets and gains
     - ``tic_coef_bank`` (``coef_bank``)
     - k-induction
     - 6
     - proved
   * - A frozen loop's coefficient: without a host value pending the shadow
       entry equals the active one, the shadow entry changes only by a host
       write or a reload, and the active entry only by a commit of a host
       value (COMMIT or a matching RESTORE)
     - ``tic_coef_bank`` (``frozen``)
     - k-induction
     - 6
     - proved under the assumptions below
   * - Every bank write for a loop that does not learn in the update carries
       the value the bank returns for an active read of the same kind and
       lane
     - ``tic_loop`` (``loop``)
     - k-induction
     - 2
     - proved
   * - The program reaches the step and fill subroutines only for a loop that
       learns and the frozen copy only for one that does not, each step,
       spread and settle pass writes every lane of the loop in work exactly
       once, the fill passes in the order r, r + 1, ... (mod 16) with r =
       UPDATE_COUNT mod 16, and a fill pass starts only after all sixteen
     - ``tic_loop`` (``loop``)
     - k-induction
     - 2
     - proved
   * - Every value a learning loop writes lies in its range and so does every
       shadow value the fill reads, each lane of the settle pass gets sat(v -
       R, lo, hi), and CLAMPED tells whether a lane written in the current
       fill pass sits at lo or hi
     - ``tic_loop`` (``loop_fill``)
     - k-induction
     - 2
     - proved under the sets it assumes
   * - The running sums the harness keeps over the lanes written in a pass
       equal the sums of their shadow values and of their values at the pass
       start
     - ``tic_loop`` (``loop_lanes``)
     - k-induction
     - 2
     - proved under the sets it assumes
   * - T equals the sum of the values written since SetLoop or FillStart, up
       to the first lane of the settle pass
     - ``tic_loop`` (``loop_total``)
     - k-induction
     - 2
     - proved under the sets it assumes
   * - In the settle pass R equals the sum of the vector, and every lane
       visited sits at lo while R is positive and at hi while it is negative,
       so when the fill of a learning loop returns, the loop's sixteen shadow
       values sum to exactly zero, clamped or not
     - ``tic_loop`` (``loop_zero``)
     - k-induction
     - 2
     - proved under the sets it assumes
   * - The loop engine writes the shadow bank only in TRACK, and a loop that
       learned commits a vector that sums to exactly zero
     - ``tic_loop``
     - simulation
     -
     - checked by ``make test`` only
   * - PREADY only in an access phase, PSLVERR only with PREADY, PRDATA zero
       outside a completed read without error
     - ``tic_regs`` (``regs``)
     - k-induction
     - 4
     - proved
   * - The configuration, MODE_REQ, RESTORE_CRC, the command pulses and the
       shadow writes change only on a completed write without PSLVERR
     - ``tic_regs`` (``regs``)
     - k-induction
     - 4
     - proved
   * - One command at a time, never two in consecutive cycles, COMMIT and
       RESTORE only in FOREGROUND without the lock, SNAPSHOT only without it,
       shadow writes only in FOREGROUND
     - ``tic_regs`` (``regs``)
     - k-induction
     - 4
     - proved
   * - Shadow, CMD and MODE_REQ writes never complete in a commit window, a
       loop commit's first cycle or a restore check
     - ``tic_regs`` (``regs``)
     - k-induction
     - 4
     - proved
   * - IRQ_ENABLE and IRQ_STATUS read back as their completed writes, events
       and write-one-to-clear writes left them, and ``irq`` follows them one
       cycle later
     - ``tic_regs`` (``regs_irq``)
     - pdr
     - unbounded
     - proved
   * - No transfer waits more than 192 cycles
     - ``tic_regs`` (``regs_wait``)
     - pdr
     - unbounded
     - proved under the assumptions below
   * - The mode in force changes only in a cycle free of commit windows,
       restore checks and loop updates, only to MODE_REQ, and at the first
       such cycle. Entering or leaving FOREGROUND reloads the shadow copy at
       the same edge, and the loop commits only in TRACK
     - ``tic_seq`` (``seq``)
     - pdr
     - unbounded
     - proved
   * - The snapshot lock excludes commits and restores, and a restore commits
       only in its decision cycle
     - ``tic_seq`` (``seq``)
     - pdr
     - unbounded
     - proved
   * - The first window of an accumulation starting in cycle r belongs to the
       candidate at word r+2, and consecutive candidates are 32 to 63 words
       apart
     - ``tic_capture`` (``capture``)
     - pdr
     - unbounded
     - proved
   * - No window is kept from a word whose window flag the qualifier cleared,
       and no word is counted whose qualified flag it cleared
     - ``tic_capture`` (``capture``)
     - pdr
     - unbounded
     - proved

The assumptions of each set are the guarantees of the units around it, and
most of them are proved in another set:

* ``coef_bank`` and ``frozen``: commit pulses at least four cycles apart and
  no shadow write or reload while the bank is busy (the register block holds
  such writes, proved in ``regs``, and the checker
  ``no_write_while_busy`` checks the whole block), a commit and a reload
  never in the same cycle, and ``rst_n`` low for at least two cycles.
* ``frozen`` in addition: the host writes only in FOREGROUND (proved in
  ``regs``), entering or leaving FOREGROUND reloads the shadow copy (proved
  in ``seq``), the loop engine writes only outside FOREGROUND, and the frozen
  loop writes back each lane's active value. Set ``loop`` proves the last
  on the engine (``frozen_write_active``), and the one before it is checked
  in simulation only (``formal_writes_in_track``). Bypass is held low so that the
  outputs show the active copy; ``coef_bank`` shows that bypass never
  changes it. The set covers every mode: in FREEZE, BYPASS and FOREGROUND
  the loop engine does not write at all, which the write rule allows.
* ``regs``, ``regs_irq`` and ``regs_wait``: the APB4 requester rules (a
  setup phase before every access phase, the request held while PREADY is
  low, PWDATA only in a write, a transfer abandoned at ``rst_n``). ``regs_wait`` also assumes that the statistics
  engine acknowledges a read within 192 cycles, as the interface
  specification promises, and that the commit windows, restore checks and
  users of the bank's read port leave a free cycle at least every 64 cycles.
  The specification bounds each of these users alone (a CRC walk holds the
  port for 48 cycles, the loop engine never for two cycles in a row), but
  no proof covers them together. IRQ_ENABLE and IRQ_STATUS have no port
  of their own, so ``regs_irq`` reads them back through PRDATA and ``irq``.
* ``seq``: the register block's guarantees proved in ``regs``, the bank's
  busy covering a commit pulse and the three cycles after it, and the loop
  engine's mode hold equal to its update busy.
* ``capture``: TRACK in force in the cycle after an accumulation starts, and
  LOG_WINDOWS in 12..16. The candidates are not visible at the unit's ports,
  so the spacing is proved with every word qualified, where every candidate
  becomes a window eight cycles later. The schedule never depends on the
  word flags, and the checker ``candidate_spacing`` checks the candidates
  themselves in every test.

The loop engine runs a whole update for 8,144 cycles, far beyond a bounded
proof, so its five sets (``loop``, ``loop_fill``, ``loop_lanes``,
``loop_total`` and ``loop_zero``) prove invariants by induction instead. They
share one harness, ``tic_loop_formal``, which stands in for the bank: it
keeps the shadow copy of the loop in work from the engine's write port and
returns it on shadow reads, and it returns a probed active value, held
through the update, for one kind and lane that the solver picks. Most
invariants are tied to addresses of the program table (which loop a part of
the program works for and whether it learns, the return addresses, the lane
index and the lanes written so far at each address, the accumulator and flag
along the range cut of a step and along each lane of a fill pass), and the
harness also checks that the table still has the expected instructions at
those addresses. For the fill the harness keeps a second copy of the shadow
values and of the lanes written, indexed by the visit k = (l - r) mod 16 and
proved equal to the first lane by lane, so that the k-th write of a fill pass
lands at index k of every sum, as in a step pass. Over the lane-indexed copy
the sums of the fill did not close in 480 s. The harness also keeps the
values at the start of each pass and the sum of the values each pass has
overwritten, so that every induction step only adds one lane, and the settle
pass's R is the fill total plus the values written less the values they
replaced.

One induction over all invariants did not finish in 20 minutes, while each
layer alone closes at depth 2 (the clocked assertions are sampled, so this is
a one-step induction) within about 80 s. In ``make formal`` the five proofs
took 5 to 76 s and their covers 10 to 32 s. Each set therefore proves
one layer and assumes only layers that other sets prove without it:

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Set
     - Layer
     - Assumes
   * - ``loop``
     - Program structure, lanes written, frozen write-back
     - nothing but reset
   * - ``loop_fill``
     - Value ranges, each lane of the settle pass, CLAMPED
     - ``loop``
   * - ``loop_lanes``
     - Harness sums over the lanes written
     - ``loop``
   * - ``loop_total``
     - T of the step and spread passes
     - ``loop``
   * - ``loop_zero``
     - R of the settle pass and the zero-sum result
     - ``loop``, ``loop_fill``, ``loop_lanes``, ``loop_total``

The inputs of the engine are free: statistics, products, lane sums, counts,
configuration, control, ``rd_grant`` and ``commit_take``. The only
assumption on them is ``rst_n`` low in the first cycle. The bank model
encodes what the interface specification guarantees during an update: the
shadow copy changes only by the engine's writes and the active copy not at
all, because the host writes and commits only in FOREGROUND, which the mode
hold keeps out (proved in ``regs`` and ``seq``), a reload comes only with a
mode change or a soft reset, which ends the program, and the loop's own
commit follows the program. Between updates both copies are free. The
frozen write-back is ``frozen_write_active`` and the zero-sum result
``zero_sum_at_return``, which holds when the fill subroutine returns. Their
twins in the bound checkers are ``formal_frozen_writes_active``,
``formal_fill_sums_zero`` (the values of the last pass, in
``tic_loop_step_checker``, which the loop unit bench also runs) and
``formal_fill_shadow_sums_zero`` (the bank's shadow copy), with
``formal_lane_written_once`` and ``formal_pass_complete`` for the lanes of a
pass. The invariants that only support the proof refer to program addresses
and to the harness's own records and have no twin. What
lies between the fill and the commit is checked in simulation only
(``formal_offsets_sum_zero`` and its two twins), and so is the rule that the
engine writes only in TRACK.

The cover tasks of the loop sets do not start from reset, because the fill
lies more than 1,000 cycles into an update. They assume every layer and start
from any state that meets them, which the proofs show includes every
reachable state. The covers are a fill returning after a non-zero correction
and one returning with CLAMPED set, both after a lane written within the
trace, settle lanes moved inside the range and cut at it, a spread lane
moved, a fill write to a rotated lane and a frozen loop writing back a
non-zero probed value. These traces are at most eight cycles long and
show the triggers reachable from such states, not a whole update from reset.

Coverage
--------

``make coverage`` builds a second copy of the harness and of both unit
testbenches with Verilator's line and user coverage, runs every line of the
test lists against them and merges the runs that pass. Line coverage in
Verilator also places a point on every if, else and case arm, the implicit
else included, and on both arms of every ``?:``, so we report the lines and
these arms (branches) of every RTL file. The line and branch totals must each
reach 90 %. The oracle spur runs are not included.

Checkers and unit testbench tops are not RTL and are not instrumented. Other
points are left out only through ``dv/coverage/exclusions.txt``, each with
its reason: constant functions that are evaluated at elaboration, and
defaults of case statements that cannot be taken. A point is never excluded
only because no test reaches it. The report lists every unhit line and arm
and writes annotated sources beside it.

A missed total is listed in the known-issues list as ``coverage line`` or
``coverage branch`` with its reason and figure, and an unhit cover point as
``cover <name>``. Both are then reported as XFAIL, and as XPASS once they are
met again.

Cover points
------------

Every cover point is a labelled ``cover property`` in a bound checker, and
``make coverage`` lists each with its hit count. The target fails if one is
never hit and not listed as a known issue. The points that span units are
written in ``tic_cover_checker``, which is bound to ``tic_top``.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - What it shows
     - Checker
   * - ``zero_coefficients_seen``
     - A non-zero output word with zero coefficients, which must be exactly
       four times the input
     - ``tic_datapath_checker``
   * - ``set_switch_seen``
     - The offsets, gains and skews of one set switching on the same word
     - ``tic_datapath_checker``
   * - ``hold_off_seen``
     - A receive window rising with a non-zero hold-off and staying open
     - ``tic_qualifier_checker``
   * - ``accumulation_completed``
     - The last window of an accumulation captured
     - ``tic_capture_checker``
   * - ``back_to_back_windows``
     - A window on the multiplier while the previous window's last product
       is written
     - ``tic_stats_checker``
   * - ``host_read_served``
     - A STAT_P or STAT_R read given its lane RAM half
     - ``tic_stats_checker``
   * - ``host_read_beside_engine``
     - A STAT_P or STAT_R read served on one lane RAM half while the window
       engine uses the other
     - ``tic_stats_checker``
   * - ``commit_waited_for_lock``
     - A loop commit held by the snapshot lock, taking effect once it is
       released
     - ``tic_loop_checker``
   * - ``formal_frozen_write_seen``
     - A frozen loop writing back an active value, the trigger of
       ``formal_frozen_writes_active``
     - ``tic_loop_checker``
   * - ``formal_zero_sum_seen``
     - A gain loop committing a learned vector without a clamped lane, the
       trigger of ``formal_gains_sum_zero``
     - ``tic_loop_checker``
   * - ``clamped_zero_sum_seen``
     - A learning loop committing with CLAMPED set, where the sum and
       lane-mean assertions hold as for any other learned vector
     - ``tic_loop_checker``
   * - ``clamped_fill_seen``
     - The last fill pass of a learning loop with CLAMPED set, the clamped
       trigger of ``formal_fill_sums_zero``
     - ``tic_loop_step_checker``
   * - ``window_dropped_rx_gap``
     - A candidate window discarded because ``rx_window`` was low or its
       hold-off ran at one of its words
     - ``tic_cover_checker``
   * - ``agc_step_in_accumulation``
     - An AGC strobe with a non-zero hold-off while the schedule is open
     - ``tic_cover_checker``
   * - ``concentration_test_fired``
     - An update whose concentration test fired
     - ``tic_cover_checker``
   * - ``offset_frozen_disabled``, ``offset_frozen_clipping``,
       ``offset_frozen_tone``
     - The offset loop frozen by each of its reasons (1, 4 and 5), read
       after the commit
     - ``tic_cover_checker``
   * - ``gain_frozen_disabled``, ``gain_frozen_clipping``,
       ``gain_frozen_low_power``, ``gain_frozen_spread``
     - The gain loop frozen by each of its reasons (1, 4, 3 and 6)
     - ``tic_cover_checker``
   * - ``skew_frozen_disabled``, ``skew_frozen_clipping``,
       ``skew_frozen_low_power``, ``skew_frozen_spread``,
       ``skew_frozen_nyquist``, ``skew_frozen_near_dc``
     - The skew loop frozen by each of its reasons (1, 4, 3, 6, 7 and 8)
     - ``tic_cover_checker``
   * - ``reason_lock_shown``
     - REASON 9 while a commit waits for the snapshot lock
     - ``tic_cover_checker``
   * - ``mode_left_after_commit``
     - A mode request held over a loop commit taking effect right after it,
       so the loops show REASON 2
     - ``tic_cover_checker``
   * - ``vector_clamped``
     - A learned update with CLAMPED set
     - ``tic_cover_checker``
   * - ``converged_rose``, ``diverged_rose``
     - A converged and a diverged flag rising, with its event
     - ``tic_cover_checker``
   * - ``starved``
     - A starvation event
     - ``tic_cover_checker``
   * - ``restore_crc_mismatch``
     - A restore rejected for its CRC
     - ``tic_cover_checker``
   * - ``mode_write_held_by_restore``
     - A MODE_REQ write held while a restore walk or check runs
     - ``tic_cover_checker``
   * - ``shadow_write_held``
     - A SHADOW write held by a commit window
     - ``tic_cover_checker``

Planned with the calibration side
---------------------------------

These cases are specified in *Pecos-TIADC calibration algorithm* and have no
test yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Expected result
   * - Tone exactly at fs/2
     - Offsets held for the fs/2 tone above 32 LSB
   * - -0.6 dBFS tone near the statistics level
     - Gain loop stable with the tap saturated at the level
   * - Clipping burst with DC
     - All loops frozen, offsets bit-exact through the burst
   * - Long run of matched lanes in TRACK
     - Common offset does not move (zero-sum step)
   * - Low power, then traffic
     - Gear counts advance only on updates in which a loop learned

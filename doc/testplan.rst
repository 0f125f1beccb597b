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

``make test`` runs the model self-test, every line of the test list with its
fixed seed, and the oracle spur tests.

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
       value, an APB access in the first cycle after reset with no wait state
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
       a second-order image. A stream without correction must exceed both
       limits.

Registers, modes and resets
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it shows
   * - ``reg_reset_access``
     - Reset value and access type of every register against the register
       header, unmapped addresses, reserved bits
   * - ``reg_pstrb``
     - Partial writes to read-write and coefficient registers, including a
       shadow write during a CRC walk
   * - ``reg_pslverr``
     - Every disallowed access, each leaving all state unchanged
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
   * - ``snapshot_restore``
     - Snapshot lock and CRC, restore with a good and a bad CRC, a rejected
       restore followed by TRACK and FREEZE with the active bank unchanged,
       and a mode request written during the restore check
   * - ``irq``
     - IRQ_ENABLE, W1C and ``irq`` timing with RESTORE_ERROR as the source
   * - ``random_apb``
     - Long random APB traffic over the whole map with random data traffic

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
       three cycles later (skews), shadow copy still while busy
   * - ``tic_apb_checker``
     - APB4 completer rules, requester stability while PREADY is low
   * - ``tic_seq_checker``
     - Mode changes only at safe points, snapshot lock blocks commits

Planned with the calibration side
---------------------------------

These cases are specified in *Pecos-TIADC calibration algorithm* and get
tests when the capture, statistics, loop and qualifier units land.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Expected result
   * - Convergence from range-edge mismatch, tones 0.02 to 0.40 fs and noise
     - Spur targets within 40 updates at default steps and W = 12
   * - Tone exactly on k·fs/16
     - Offset loop frozen, offsets bit-exact
   * - Tone 101 kHz above fs/16
     - Offset loop frozen by the concentration detector
   * - Tone at 0.49 fs and exactly at fs/2
     - Skew loop frozen; offsets held for the fs/2 tone above 32 LSB
   * - Tone at 5·fs/32
     - Offsets converge, gains and skews bit-exact
   * - -0.6 dBFS tone near the statistics level
     - Gain loop stable with the tap saturated at the level
   * - 0.5 ps skew step mid-run
     - Skew re-converges within the target
   * - TDD gaps and AGC steps inside a window
     - Partial windows discarded, qualified-window count from the model
   * - Clipping burst with DC
     - All loops frozen, offsets bit-exact through the burst
   * - Long run of matched lanes in TRACK
     - Common offset does not move (zero-sum step)
   * - Low power, then traffic
     - Gear counts advance only on updates in which a loop learned
   * - Lane-mean invariant
     - Gain and skew lane means within 16 LSB of zero at every commit

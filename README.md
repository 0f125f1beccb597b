# Pecos-TIADC

Pecos-TIADC is a background mismatch calibrator for a 16-way time-interleaved
12-bit ADC at 5.76 GS/s. Sixteen samples arrive on every 360 MHz clock, and
the block corrects each lane's offset, gain and sampling skew in a six-stage
full-rate pipeline before handing on sixteen 14-bit samples. A host loads and
commits coefficients over APB4. In TRACK mode a sparse statistics engine
gathers lane powers and neighbour products from randomly spaced capture
windows, together with full-rate lane sums, and the loop engine learns the
coefficients from them.

```
                 +-------------------------- tic_datapath --------------------------+
 adc_data  ----->| S0 input -> S1 gain/offset -> S2 wait -> S3 differentiator ->    |
 adc_valid       |           (16 x tic_lane)               (16 x tic_skew_diff)      |----> out_data
                 |        -> S4 skew product -> S5 saturate, output register         |      out_valid
                 |           (16 x tic_skew_mac)                                     |
                 +----------^---------------------------^-----------------+---------+
                            | offset, gain              | skew            | statistics tap
                       +----+---------------------------+----+            v
                       |           tic_coef_bank             |   +------------------+
                       |  shadow copy -> commit -> active    |   | tic_qualifier    |<-- rx_window
                       +-----------------^-------------------+   | tic_capture      |<-- agc_step
                                         |                       | tic_lane_sums    |
 paddr, psel ...  +-----------+    +-----+-----+                 | tic_stats        |
 prdata, pready <-| tic_regs  |<-->|  tic_seq  |<--------------->|  + tic_ram_sp    |
 irq            <-|           |<---| + tic_crc |   accumulation  +------------------+
                  +-----+-----+    +-----------+   start, commit          |
                        ^                                                 |
                        +------------------ statistics window ------------+
```

## Features

- Offset, gain and skew correction of sixteen lanes every clock with no stall,
  at a fixed latency of 6 clocks in every mode.
- Gain and skew applied through one shared radix-4 Booth recoder with
  truncated product columns, from an error budget that keeps the path's own
  spurs 10 dB under the targets for range-edge mismatch. Every stage sums its
  rows in a carry-save tree of whole-word compressors and one ripple adder.
- Multiplier-free antisymmetric differentiator run polyphase across the lanes
  and the word boundary, with K chosen by minimax over 0.02 to 0.40 fs.
- Shadow and active coefficient banks behind clock gates. A commit switches
  all sixteen lanes on the same output word, and the delayed skew copy is
  protected by holding conflicting host writes.
- Modes FREEZE, TRACK, BYPASS and FOREGROUND, changed at safe points, with
  shadow reloads that keep uncommitted values out of later commits.
- APB4 register block with the complete register map, registered read data,
  PSTRB partial writes, PSLVERR on every disallowed access and a
  write-one-to-clear interrupt.
- Calibration statistics: an LFSR capture schedule of 17-sample windows 32 to
  63 clocks apart, word and window qualification with receive and AGC
  hold-offs and guard words, saturation at a programmed level, one shared
  13 x 13 multiplier with read-modify-write through one adder into two
  one-port lane RAM halves, full-rate lane sums folded through one shared
  adder, a clip count and the concentration detector's block sums, all
  readable through a statistics window.
- Coefficient snapshot with a CRC-32 and restore that commits only on a
  matching CRC, which puts every loop in its final gear, so a radio comes up
  calibrated after a power cycle.
- Loop engine for offset, gain and skew: update tests that freeze single
  loops (clipping, low power, a tone on or near k·fs/16, the window-phase
  spread, near fs/2 and near DC), errors against the lane mean with
  leading-one normalisation, an offset test taken against the lane mean of
  the active offsets, dithered shift steps with clamps and leakage, skews
  held within ±1 ps with a step limit per gear, an exact zero-sum step and a
  gear schedule per loop.
- Per-loop health (learned, freeze reason, converged, diverged, clamped,
  updates, last step), convergence and divergence monitors, a starvation
  counter and an update-done event, all behind one interrupt.
- Soft reset of the calibration state that leaves coefficients,
  configuration and the correction path untouched.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL and the file list `tic_rtl.f` |
| `sw/` | `tic_regs.h`, the register header for software |
| `doc/` | Interface specification, calibration algorithm, design description, test plan, design review |
| `dv/model/` | C++ reference model |
| `dv/tb/` | Verilator C++ harness and top-level tests; `dv/tests/testlist.txt` and the known-issues list `dv/tests/known_issues.txt` |
| `dv/unit/` | Unit testbench of the statistics engine |
| `dv/checkers/` | Bound assertion checkers |
| `dv/formal/` | Formal property sets: harnesses, flat-port wrappers, SymbiYosys scripts and their runner |
| `dv/pymodel/` | Double-precision converter model, spur measurement, oracle spur tests |
| `dv/study/` | Double-precision calibration loop study |
| `dv/mutants/` | Mutant table, draw script and runner |
| `dv/coverage/` | Coverage report script, its Verilator configuration and the exclusions |
| `syn/` | OpenROAD-flow-scripts configuration and SDC for ASAP7, the layout report scripts, and in `syn/gls/` the gate-level testbench with its RAM macro model |
| `lint/` | Verilator and slang configuration with waivers |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`,
OpenROAD-flow-scripts with the ASAP7 platform, Icarus Verilog 13 for the
gate-level check, and Python 3 with NumPy and SciPy. The test command is

```
make lint test elab formal mutants coverage
```

which is what `.ci/run` runs after installing what it needs.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the synthesis and simulation builds |
| `make test` | Model self-test, every line of `dv/tests/testlist.txt`, the statistics engine's unit tests, oracle spur tests |
| `make unit` | The statistics engine's unit testbench alone |
| `make elab` | Yosys elaboration: no latch other than the clock gates' own, no loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the bank, the register block, the sequencer, the capture schedule and the loop step pipeline, one line per property set |
| `make mutants` | The planted-fault table against its tests |
| `make coverage` | Line and branch coverage of the RTL over both test lists, and every cover point, against the known issues |
| `make synth` | ASAP7 synthesis of `tic_top` (or `TOP=<unit>`), cells by unit, slack at the slow corner |
| `make pnr` | ASAP7 layout of `tic_top` (or `TOP=<unit>`) through routing, its figures and the sign-off check (outside CI) |
| `make gls` | The synthesized `tic_top` in Icarus from an unknown start: reset, register accesses and the correction path (outside CI) |
| `make study` | Calibration algorithm study (outside CI) |

## Measured results

Every figure below was measured in this tree with the make target named.

| Result | Figure | Limit | Target |
|---|---|---|---|
| Latency in FREEZE, TRACK, BYPASS and FOREGROUND | 6 clocks | at most 8, identical in every mode | `make test` (`latency_modes`) |
| Correction path bit-exact against the reference model | 0 mismatches, 2,000,000 cycles of random coefficients | | `make test` (`random_coef`) |
| Statistics of every accumulation bit-exact, W = 12 to 16, with receive gaps, AGC steps, valid drops, clipping bursts and resets | 0 mismatches | | `make test` (`stats_*`, `tic_stats` unit lines) |
| Every committed coefficient and health field bit-exact over TRACK updates | 0 mismatches | | `make test` (`loop_*`) |
| Monitors, starvation counter, interrupt and health fields against the model, including a power cycle through SNAPSHOT and RESTORE | 0 mismatches | | `make test` (`monitor_*`, `starve`, `irq_same_cycle`, `power_cycle`) |
| Convergence on the RTL from range-edge mismatch, image spurs after 40 updates by FFT, -1 dBFS tones 0.02 to 0.40 fs (mismatch seed 7) | -67.6 (0.31 fs) to -57.0 dBFS (0.25 fs - 0.6 %), no tone meets the target | -72 dBFS | `make sweep` (all ten listed) |
| Same runs, offset spurs, tones | -105.8 to -97.2 dBFS | -85 dBFS | `make sweep` |
| Same runs, -6 dBFS noise, image and offset, by first-order theory from the committed coefficients | -60.7 and -76.4 dBFS | -72 and -85 dBFS | `make sweep` (listed) |
| Measured spurs against first-order theory from the residual mismatch | 19 of 19 cases agree | 10 % + -106 dBFS | `make sweep` |
| Corner cases on the RTL: tone on 3·fs/16, at 0.49 fs, 0.5 ps skew step, receive gaps with AGC steps, clipping bursts, power cycle | freezes, exact holds and restore as specified | | `make sweep`; `make test` runs t0.13 and clip |
| Tone 101 kHz above fs/16 | offset loop frozen, skew residual -6.2 dB | 20 dB (the case's own check) | `make sweep` (listed) |
| Line and branch coverage of the RTL over both test lists | 100.0 % of 1,487 lines and 99.2 % of 661 branches, every cover point hit | 90 % | `make coverage` |
| Image spurs with ideal coefficients, -1 dBFS tones 0.02 to 0.40 fs | -104.0 to -87.2 dBFS | path share -82, target -72 dBFS | `make test` (oracle) |
| Offset spurs with ideal coefficients, tones | -107.3 to -105.6 dBFS | path share -95, target -85 dBFS | `make test` (oracle) |
| Image and offset spurs with ideal coefficients, -6 dBFS noise | -101.4 and -106.6 dBFS (residual fit) | -82 and -95 dBFS | `make test` (oracle) |
| Image spurs with every lane at the range edge, ideal coefficients | -82.4 (alternating, 0.38 fs), -81.4 (alternating, 0.40 fs), -78.7 dBFS (pairs, 0.40 fs) | path share -82 dBFS | `make test` (oracle, two listed known issues) |
| Formal proofs: bank commit and active copy, frozen coefficients at the bank, APB completer, register writes and holds, interrupt registers, bounded APB wait, sequencer mode changes and exclusions, capture schedule, the loop step's vector sum | 8 of 8 property sets proved (k-induction at depth 4 to 6, or pdr), every cover reached, 3 min 44 s with `JOBS=2` | | `make formal` |
| Layout of the whole block | not finished: the block as it stood before the area rework (68,562 cells) placed with its clock tree at +95.3 ps setup and +0.4 ps hold (worst of both corners); the run was stopped in global routing | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | `make pnr` (table below) |
| Synthesized netlist from an unknown start: reset, register accesses, 400 words of the correction path | pass, every output known after reset | | `make gls` |
| Planted faults, 52 rows | 46 killed, 5 proved equivalent by miters that the runner runs (M43, M48, M51, M62, M65; M48 and M62 under environment assumptions that the bound checkers assert in every test), 1 waived as equivalent (M13) | at most 2 waived | `make mutants`; M05 survived its former test `saturation 401` in the full run and was then killed alone by its new test `stats_clip 2401` with the same runner; M60, killed in that run, has since left the table because its line is gone |
| Cells, calibration side, sequencer and registers | 21,430 (capture 1,183, qualifier 1,258, lane sums 2,347, statistics 2,504, loop engine 10,449, monitors 1,387, sequencer 483, registers 1,819), each unit kept whole with its outputs buffered | under 10,000 | `make synth KEEP_UNITS=1` |
| Cells of the calibration units against the plan's lines | capture 1,183 (700), qualifier 1,258 (800), lane sums 2,347 (1,800), statistics 2,504 (2,000), loop engine with monitors 11,836 (2,500), sequencer 483 (500), registers 1,819 (1,200) | the plan's lines | `make synth KEEP_UNITS=1` |
| Cells, whole block | 48,752, only the arithmetic bit cells and rows kept (51,720 with every module kept) | under 40,000 | `make synth` |
| Cells, correction path and bank | 25,065 (lane 6,368, differentiator 9,760, skew product 7,184, input 572) and 4,221, together 29,286 | 30,000 together | `make synth` |
| Worst setup slack at the slow corner | +276.1 ps (+326.4 ps register to register) | 0 | `make synth` |
| Calibration study, image spurs after 40 updates (mean of 31 to 40), tones | -74.0 to -55.6 dBFS | -72 dBFS | `make study` |
| Calibration study, offset spurs after 40 updates, tones | -95.4 to -102.0 dBFS | -85 dBFS | `make study` |
| Calibration study, -6 dBFS noise, image and offset, by first-order theory from the residual mismatch | -59.5 and -72.5 dBFS | -72 and -85 dBFS | `make study` |

### Layout

`make pnr` lays out the whole block, and from the same configuration and SDC
single units with flat ports (`make pnr TOP=<unit>`). Sign-off asks for
every net routed, no router DRC violation and no negative setup or hold
slack at WC and BC. Cells are standard cells without tap and fill cells.

| Run | Cells | Core area | Utilisation | Setup WC | Hold BC | Power WC | DRC | Antenna | Unrouted |
|---|---|---|---|---|---|---|---|---|---|
| `tic_top`, after clock tree synthesis (routing not finished) | 68,562 and 2 macros | 21,352.2 µm² | 46.1 % | +95.3 ps (worst of both corners) | +0.4 ps (worst of both corners) | 117 mW | not routed | not routed | not routed |
| `tic_lane` (one of 16) | 733 | 191.1 µm² | 47.7 % | +827.7 ps | +14.7 ps | 0.140 mW | 0 | 0 | 0 |
| `tic_skew_diff` (one of 16) | 952 | 239.3 µm² | 50.6 % | +818.7 ps | +36.0 ps | 0.643 mW | 0 | 0 | 0 |
| `tic_skew_mac` (one of 16) | 801 | 206.3 µm² | 47.6 % | +820.0 ps | +18.6 ps | 0.153 mW | 0 | 0 | 0 |
| `tic_loop_program` | 775 | 170.8 µm² | 48.7 % | +410.2 ps | +26.1 ps | 0.035 mW | 0 | 0 | 0 |

The whole block is laid out whole. At 68,562 cells it is past 40,000, and
its detailed route takes several hours on four cores, so its run had passed
clock tree synthesis with no negative slack but was still in global routing
when these figures were taken. Its row gives the flow's own figures after clock tree
synthesis, on placement parasitics. The units above were laid out alone from
the same configuration and SDC and meet sign-off. `tic_input` cannot be laid
out alone, because its 389 ports do not fit the edges of a core sized for
its 578 cells, and the units with interface ports have no flat-port wrapper
yet. *Pecos-TIADC design description*, Layout, gives the worst paths.

`make gls` runs the synthesized `tic_top` in Icarus from an unknown state
through reset, four register accesses and 400 words of the correction path
with valid drops. It passes, with every output known from the first cycle
after reset.

### Convergence sweep

`make sweep` runs every case below on the RTL, 40 updates at W = 12 from the
range-edge mismatch of seed 7 (80 for `loop_skew_walk`), and measures the
output after the last commit by FFT. Every case's spurs agree with
first-order theory from the committed coefficients. The cases that miss a
target are listed in `dv/tests/known_issues.txt`. Every row was measured on
the current loop engine with `dv/pymodel/sweep.py`, in two runs over
different case sets (the engine's registered offset read changes no
committed value, so the earlier run's rows still hold).

| Case | Image dBFS | Offset dBFS | Before the skew range and lane-mean offset test | Verdict |
|---|---|---|---|---|
| Tone 0.02 fs | -66.1 | -102.2 | -62.8, -103.9 | misses -72 (listed) |
| Tone 0.05 fs | -67.4 | -105.0 | -66.4, -103.9 | misses -72 (listed) |
| Tone 0.10 fs | -64.6 | -97.2 | -69.2, -98.1 | misses -72 (listed), 4.6 dB worse than before |
| Tone 0.13 fs | -60.0 | -97.2 | -55.6, -100.6 | misses -72 (listed) |
| Tone 0.25 fs - 0.6 % | -57.0 | -98.0 | -57.6, -98.0 | misses -72 (listed) |
| Tone 0.25 fs + 0.6 % | -57.9 | -98.9 | -57.5, -96.9 | misses -72 (listed) |
| Tone near 3·fs/32 | -67.3 | -105.8 | -67.0, -106.0 | misses -72 (listed) |
| Tone near 5·fs/32 | -66.8 | -101.6 | -66.8, -103.6 | misses -72 (listed) |
| Tone 0.31 fs | -67.6 | -102.8 | -67.9, -100.8 | misses -72 (listed) |
| Tone 0.40 fs | -57.6 | -105.7 | -57.6, -105.7 | misses -72 (listed) |
| Noise 0.05 to 0.40 fs, -6 dBFS | -60.7 | -76.4 | -59.2, -76.4 (same method) | misses -72 and -85 (listed) |
| Tone exactly on 3·fs/16 | -37.6 | -37.6 | -37.6, -37.6 | pass: offset, gain and skew frozen in every update, offsets bit-exact |
| Tone 101 kHz above fs/16 | -67.4 | -42.0 | -67.3, -42.0 | offset frozen; skew residual only -6.2 dB against the case's 20 dB (listed) |
| Tone 0.49 fs | -46.6 | -99.1 | -46.6, -99.1 | pass: skew frozen, skews bit-exact, offsets and gains converge |
| 0.5 ps skew step on lane 5 after update 20, 0.10 fs | -65.9 | -97.6 | -71.0, -97.5 | pass: within 20 dB of the case without the step; 5.1 dB worse than before |
| Receive gaps, AGC steps and valid drops, 0.13 fs | -57.3 | -93.1 | -55.4, -92.4 | pass: every loop learns in every update |
| Clipping bursts, 0.13 fs | -57.5 | -83.6 | -54.0, -83.6 | pass: the updates that must freeze do, the others learn |
| Power cycle after 0.13 fs | -60.0 | -97.2 | -55.6, -100.6 | pass: the same output words after SNAPSHOT, `rst_n` and RESTORE, final gears after |
| `loop_skew_walk`: 40 updates at 0.02 fs, then 40 at 0.13 fs | -61.2 | -99.3 | new | pass: image 1.2 dB and offset 2.1 dB better than t0.13 |

The tone and noise figures are single draws: the residual after 40 updates
depends on the window phases. A run of the 0.05 fs case made before the
zero-sum remainder started rotating met the target at -73.8 dBFS.

The oracle loads coefficients computed from the known mismatch, so it
measures the precision of the correction path alone, against the path's own
share of the targets (*Pecos-TIADC design description*, Error budget). The
study runs the specified calibration algorithm in double precision with
bit-exact integer statistics. The sweep runs the RTL itself: the converter
model writes each case's stimulus from a named seed, the harness runs 40
updates in TRACK and compares every committed coefficient with the C++
model, and the FFT of the output after the last commit gives the spurs,
which are checked against the targets and against first-order theory from
the residual mismatch.

A noise case is judged in one way in the study and the sweep: from the
residual mismatch by first-order theory, never from an FFT of the output.
Every bin of a band-noise output, those on k·fs/16 included, holds noise of
its own (about -62 dBFS per bin for -6 dBFS in a record of 2^20 samples), so
the offset line and the image bands lie under the noise. The loops learn on
noise that does not repeat: the study draws a new realisation for every
update and the sweep plays 48 independent realisations. The FFT of the
sweep's record only checks that the RTL's output agrees with the theory.
The oracle asks a different question, the rounding of the correction path
with exact coefficients, which no coefficient theory shows, so it keeps its
residual fit (*Pecos-TIADC calibration algorithm*, Study).

## Known issues

| Issue | Reason |
|---|---|
| The RTL convergence sweep misses the image target in all eleven cases after 40 updates, and the offset target for noise (figures in the sweep table). | `make sweep`, listed per case in `dv/tests/known_issues.txt`. The measured spurs agree with first-order theory from the committed coefficients in every case, so the miss is the estimators' window-phase term below, not the hardware. |
| The image target is not met by the algorithm: -1 dBFS tones reach -74.0 to -55.6 dBFS after 40 updates (mean of updates 31 to 40) and -6 dBFS noise -59.5 dBFS, against -72 dBFS. | `make study`. Every sample of a window sees the same tone phase, so the lane powers and pair products of an update carry a term shaped like a gain or skew pattern. Estimators that cancel it are blind to two gain and skew combinations, and those that learn them must average it out; ideal averaging over 40 x 2^12 windows leaves -57.5 to -67.7 dBFS for tones and -61.8 dBFS for noise. Two attempts, the second with window-phase-cancelling estimators for gain and skew together (*Pecos-TIADC calibration algorithm*, Window-phase limit). |
| The offset target is missed for -6 dBFS noise: -72.5 dBFS in the study (mean of updates 31 to 40) and -76.4 dBFS on the RTL after update 40, against -85 dBFS. | `make study` and `make sweep`. The lane means learn the noise's own content at k·fs/16; no blind estimator separates the two within 40 updates. |
| Tones exactly on an odd multiple of fs/32 freeze the gain and skew loops. | The spread test fires within about 2e-7 fs of a multiple of fs/32, where every lane sees one value per update and first-order estimators drive the gains to their limits. Such tones lie inside the target range. |
| The block is over its area budget: 48,752 cells against 40,000, and the calibration side comes to 21,430 against 10,000 with its units kept. | `make synth` and `make synth KEEP_UNITS=1`, figures in the table above. Synthesis now keeps only the arithmetic bit cells and rows and flattens the rest, which took the block from 51,720 cells to 48,752. The correction path and bank met their 30,000 share at 29,286 with every module kept. Of the calibration units only the sequencer reaches its line. The loop engine with its monitors (11,836 cells against a plan of 2,500) still carries its 78-bit datapath; the word-serial engine of at most 20 bits around the shared multiplier is not built. |
| The register block comes to 1,819 cells against its budget of 1,200; the sequencer with the CRC comes to 483 against 500. | `make synth KEEP_UNITS=1`. The function costs about 1,170 cells at the minimum (381 flops the specification requires at about 1.5 cells each, and a read tree over 596 source bits). A unit counted kept still carries the buffers the mapper puts on its outputs, which the flat block does not have (*Pecos-TIADC design description*, Synthesis). |
| Two oracle cases exceed the correction path's own -82 dBFS image share: every lane at ±1 ps in ++-- pairs at 0.40 fs gives -78.7 dBFS and alternating at 0.40 fs -81.4 dBFS, with ideal coefficients. | The differentiator works on the skewed stream, which leaves a second-order term, and its flatness error peaks at the band edge. Both stay under the -72 dBFS target. Listed in `dv/tests/known_issues.txt`. |
| A legal period-4 pattern of gains, skews and ±31 LSB offsets leaves a -94.9 dBFS offset spur at fs/2 with host-loaded ideal coefficients, against the path's -95 dBFS share. | `make test` (oracle case `period4_offsets`, listed in `dv/tests/known_issues.txt`). The truncated gain rows lose 0 to 2.2 units of 2^-6 LSB depending on the lane's Booth digits, and the rounding of dr adds a bias that follows the lane's skew. The offset loop absorbs both in TRACK. |
| The four statistics-side units are over their lines of the area plan: capture 1,183 against 700, qualifier 1,258 against 800, lane sums 2,347 against 1,800, statistics 2,504 against 2,000. | `make synth KEEP_UNITS=1`. *Pecos-TIADC design description*, Area of the statistics side, counts what each function costs at the minimum: about 1,950 for the lane sums, 800 for the capture, 1,000 for the qualifier (209 of its flops are the registered tap that keeps STAT_M exact at n+8) and 1,600 for the statistics engine. No feature was dropped. Listed in `dv/tests/known_issues.txt`. |
| `tic_loop_program.sv` holds about 635 lines of logic. | Slightly over the house guideline of about 600; the update program is one state machine. |
| The lane-mean assertion on committed gains and skews covers only loops that learned without a clamped lane. | After a clamp that follows the zero-sum step the lane mean may legitimately leave ±16 LSB, as the calibration algorithm allows. |
| The area savings of the arithmetic depend on the flow keeping the bit cells and rows whole. | `syn/keep.tcl` marks `tic_full_adder`, `tic_majority`, `tic_csa` and `tic_booth_row` by name pattern after elaboration; without it the flow's final mapping would rebuild the chains as fast adders. |
| `make synth TOP=<unit>` works only for `tic_top` and for units with flat ports. | slang refuses a top module with interface ports. Unit counts come from `make synth KEEP_UNITS=1`, a run of the whole block with the units kept. |
| `$isunknown` checks in the bound checkers cannot fire in Verilator. | Verilator models two states. Unknown values are covered by the random initial state of every test instead. |
| Two properties of the loop engine are checked in simulation only, not proved: a frozen loop writes back its active values, and a vector learned without a clamped lane sums to zero. | An update runs for almost 1,000 cycles through the loop's 78-bit datapath, beyond a bounded proof in the time of `make formal`. The proof of frozen coefficients at the bank (`make formal`, set `frozen`) assumes the first; of the second only the vector sum T of the step pipeline is proved (set `loop_step`), not the fill pass that subtracts it. |
| The capture spacing is proved at the unit's ports only with every word qualified. | The candidates have no port; the schedule never depends on the word flags, and the checker's `candidate_spacing` checks every candidate in every test. |
| The bounded-wait proof of the register block assumes that the bank's read port is free at least once every 64 cycles. | The interface specification bounds the CRC walks and the statistics reads but not the loop engine's bank reads; the bound checker's twin of the property runs in every test. |
| `make pnr` of the whole block has not finished routing, so it has no routed timing, power, DRC, antenna or unrouted-net figures yet. Its best figures are those after clock tree synthesis, with no negative slack. | Detailed routing of 68,562 cells takes several hours on four cores. The units laid out alone meet sign-off, but they cover only the correction path's three lane units and the loop program. `tic_input` cannot be laid out alone (389 ports on a core sized for 578 cells), and the units with interface ports have no flat-port wrapper. |
| `make gls` does not reach the calibration side beyond its reset, so the lane RAM macros are never accessed in the gate-level run. | The test runs in FREEZE with zero coefficients. An accumulation of 2^12 windows is about 200,000 cycles, several hours in Icarus at this size. |
| Two sweep cases are more than 3 dB worse than before the skew range and the lane-mean offset test: 0.10 fs from -69.2 to -64.6 dBFS and the skew step case from -71.0 to -65.9 dBFS, while 0.02 fs improved by 3.3 dB, 0.13 fs by 4.4 dB and the power cycle by 4.4 dB. | `make sweep`. Each figure is a single draw of the window phases, and the changed engine steps the skews differently from the first update, so the two runs draw differently; no run with several seeds has separated the engine change from the draw. |
| Coverage leaves 5 branch arms unhit (listed by `make coverage`): the positive R mantissa saturation, the convergence and divergence run counters and UPDATES at 255, and the first arm of the loop's gear shift function. | UPDATES and the run counters at 255 need 255 learned updates, about 50 million cycles, far over the harness's time limit of 900 s per test. The R mantissa saturates only when the pair sum exceeds about twice the power sum, which needs a stimulus aimed at the window schedule; no test has one yet. The gear shift function's first arm is taken in every monitor test with GEAR_UPDATES = 0, whose first update steps at SHIFT_FINAL bit-exactly against the model, but Verilator counts no hit on a `return` inside the function. None of the five has an exclusion. |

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
- Word-serial loop engine for offset, gain and skew: a 20-bit ALU with a
  42-bit accumulator around the statistics multiplier, run by a fixed
  program of 278 steps, with every statistic class read through one
  leading-one shift into 15-bit mantissas. Update tests that freeze single
  loops (clipping, low power, a tone on or near k·fs/16, the window-phase
  spread, near fs/2 and near DC), errors against the lane mean, an offset
  test against the lane mean of the active offsets, dithered shift steps
  with clamps and leakage, skews held within ±1 ps with a step limit per
  gear, an exact zero-sum step and a gear schedule per loop. The commit
  comes at a fixed cycle after the last window, and every configuration
  field is read in a named cycle of the update.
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
| `dv/unit/` | Unit testbenches of the statistics engine and of the loop engine |
| `dv/common/` | Plusarg reader, failure handling and port-field helpers that the harness and both unit testbenches share |
| `dv/checkers/` | Bound assertion checkers |
| `dv/formal/` | Formal property sets: harnesses, SymbiYosys scripts and their runner |
| `dv/pymodel/` | Double-precision converter model, spur measurement, oracle spur tests |
| `dv/study/` | Double-precision calibration loop study |
| `dv/mutants/` | Mutant table, draw script and runner |
| `dv/coverage/` | Coverage report script, its Verilator configuration and the exclusions |
| `syn/` | OpenROAD-flow-scripts configuration and SDC for ASAP7, the layout report scripts, in `syn/units/` the flat-port wrappers for unit layouts and proofs, and in `syn/gls/` the gate-level testbench with its RAM macro model |
| `lint/` | Verilator and slang configuration with waivers |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`,
OpenROAD-flow-scripts with the ASAP7 platform, Icarus Verilog 13 for the
gate-level check, and Python 3 with NumPy and SciPy. The test command is

```
make lint test elab formal mutants coverage
```

which is what `.ci/run` runs after installing what it needs.

A test that fails for a reason we understand is listed in
`dv/tests/known_issues.txt` with that reason. It then reads XFAIL and is
counted in neither total, and it reads XPASS once it passes. An oracle or
sweep line also names the checks it excuses (`sweep t0.13 image`), and the
case fails when any other check fails. A failed run, a mismatch against the
integer equations and a disagreement with theory are never excused.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the synthesis and simulation builds |
| `make test` | Model self-test, every line of `dv/tests/testlist.txt`, the unit tests of the statistics engine and of the loop engine, oracle spur tests |
| `make unit` | The unit testbenches of the statistics engine and of the loop engine alone |
| `make elab` | Yosys elaboration: no latch other than the clock gates' own, no loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the bank, the register block, the sequencer, the capture schedule and the loop engine, one line per property set |
| `make mutants` | The planted-fault table against its tests |
| `make coverage` | Line and branch coverage of the RTL over both test lists, and every cover point, against the known issues |
| `make synth` | ASAP7 synthesis of `tic_top` (or `TOP=<unit>`), slack at the slow corner; `KEEP_UNITS=1` keeps every unit whole for cells by unit |
| `make pnr` | ASAP7 layout of `TOP=<unit>` (or `tic_top`) through routing, its figures and the sign-off check (outside CI) |
| `make gls` | The synthesized `tic_top` in Icarus from an unknown start: reset, register accesses and the correction path (outside CI) |
| `make study` | Calibration algorithm study (outside CI) |

## Measured results

This is release 1.0 (ID register 0x54494310). Every figure below was
measured on this tree with the make target named, unless its row says
otherwise.

| Result | Figure | Limit | Target |
|---|---|---|---|
| Latency in FREEZE, TRACK, BYPASS and FOREGROUND | 6 clocks | at most 8, identical in every mode | `make test` (`latency_modes`) |
| Correction path bit-exact against the reference model | 0 mismatches, 2,000,000 cycles of random coefficients | | `make test` (`random_coef`) |
| Statistics of every accumulation bit-exact, W = 12 to 16, with receive gaps, AGC steps, valid drops, clipping bursts and resets | 0 mismatches | | `make test` (`stats_*`, `tic_stats` unit lines) |
| Every committed coefficient and health field bit-exact over TRACK updates, top level | 0 mismatches | | `make test` (`loop_*`) |
| Every update of the loop engine alone bit-exact in every cycle: random and extreme statistics, every freeze reason, the concentration test next to its threshold, 255 learned updates, snapshot waits and soft resets | 0 mismatches | | `make test` (`loop_unit_*` lines) |
| Committed vector of every learning loop sums to zero, also with lanes at their limits (host-loaded gains at -2048 and +2047, range-edge unit vectors) | 0 violations of the bound checkers' lane-mean and zero-sum assertions | lane mean within 16 LSB | `make test` (`loop_clamp_mean`, `loop_clamp_settle`, `loop_unit_clamp_mean`, every loop line) |
| Update length and commit cycle | commit in n_last + 8192, checked at the exact cycle | under about 8,000 cycles of update | `make test` (`loop_commit_cycle`, `loop_unit_*`) |
| Monitors, starvation counter, interrupt and health fields against the model, including a power cycle through SNAPSHOT and RESTORE | 0 mismatches | | `make test` (`monitor_*`, `starve`, `irq_same_cycle`, `power_cycle`) |
| Convergence on the RTL from range-edge mismatch, image spurs after 40 updates by FFT, -1 dBFS tones 0.02 to 0.40 fs (mismatch seed 7) | -79.9 (5·fs/32) to -53.3 dBFS (0.25 fs + 0.6 %); the tones near 3·fs/32 and 5·fs/32 meet the target, eight tones miss it | -72 dBFS | `make sweep` (the eight listed) |
| Same runs, offset spurs, tones | -107.8 to -95.2 dBFS | -85 dBFS | `make sweep` |
| Same runs, -6 dBFS noise, image and offset, by first-order theory from the committed coefficients | -63.7 and -78.5 dBFS | -72 and -85 dBFS | `make sweep` (listed) |
| Measured spurs against first-order theory from the residual mismatch | 19 of 19 cases agree | 10 % + -106 dBFS | `make sweep` |
| Corner cases on the RTL: tone on 3·fs/16, at 0.49 fs, 0.5 ps skew step, receive gaps with AGC steps, clipping bursts, power cycle | freezes, exact holds and restore as specified | | `make sweep`; `make test` runs t0.13 and clip |
| Tone 101 kHz above fs/16 | offset loop frozen, skew residual -7.4 dB | 20 dB (the case's own check) | `make sweep` (listed) |
| Line and branch coverage of the RTL over the test lists | 100.0 % of 2,034 lines and 100.0 % of 841 branches, every cover point hit | 90 % | `make coverage` |
| Image spurs with ideal coefficients, -1 dBFS tones 0.02 to 0.40 fs | -104.0 to -87.2 dBFS | path share -82, target -72 dBFS | `make test` (oracle) |
| Offset spurs with ideal coefficients, tones | -107.2 to -105.6 dBFS | path share -95, target -85 dBFS | `make test` (oracle) |
| Image and offset spurs with ideal coefficients, -6 dBFS noise | -101.4 and -106.6 dBFS (residual fit) | -82 and -95 dBFS | `make test` (oracle) |
| Image spurs with every lane at the range edge, ideal coefficients | -82.4 (alternating, 0.38 fs), -81.4 (alternating, 0.40 fs), -78.7 dBFS (pairs, 0.40 fs) | path share -82 dBFS | `make test` (oracle, two listed known issues) |
| Formal proofs: bank commit and active copy, frozen coefficients at the bank, APB completer, register writes and holds, interrupt registers, bounded APB wait, sequencer mode changes and exclusions, capture schedule, the loop engine's frozen write-back and zero-sum fill, clamped lanes included | 12 of 12 property sets proved (k-induction at depth 2 to 6, or pdr; each of the five loop engine sets assumes only layers that other sets prove), every cover reached (the loop engine's from states that meet its invariants) | | `make formal` |
| Planted faults | 48 rows: 44 killed (M83 and M87 on the loop unit bench), 3 proved equivalent by miters that the runner runs (M43, M62, M65), 1 waived as equivalent (M13), no survivor | at most 2 waived | `make mutants` |
| Cells, whole block | 45,811, only the arithmetic bit cells, rows and trees kept | under 40,000 | `make synth` |
| Worst setup slack at the slow corner | +270.0 ps (+335.5 ps register to register) | 0 | `make synth` |
| Cells, correction path and bank | 23,852 (lane 6,368, differentiator 9,760, skew product 7,152, input 572) and 4,171, together 28,023 | 30,000 together | `make synth KEEP_UNITS=1` |
| Cells, calibration side, sequencer and registers | 18,760 (capture 1,183, qualifier 1,258, lane sums 2,347, statistics 2,563, loop engine with its monitor 9,108, sequencer 483, registers 1,818), each unit kept whole with its outputs buffered | under 10,000 | `make synth KEEP_UNITS=1` |
| Cells of the calibration units against the plan's lines | capture 1,183 (700), qualifier 1,258 (800), lane sums 2,347 (1,800), statistics 2,563 (2,000), loop engine with monitor 9,108 (2,500), sequencer 483 (500), registers 1,818 (1,200) | the plan's lines | `make synth KEEP_UNITS=1` |
| Layout, unit by unit | Every unit laid out meets sign-off but the statistics engine, which misses setup at WC by 199.8 ps on a path through it from port to port. The loop engine is not laid out (table below). | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | `make pnr TOP=<unit>` (table below) |
| Calibration study, old against new update arithmetic, 40 updates, ten tones and noise, with the study's earlier timing (accumulations 520 words apart, skews within ±2048, every step limited to STEP_MAX alone) and the earlier three-pass zero-sum fill | image within +0.4 dB in every case; offset up to 3.7 dB worse in five tones (listed) | no case more than 1 dB worse | `make study STUDY_OPTIONS="--arith both"` |
| Calibration study, image spurs after 40 updates (mean of 31 to 40), tones, full-width arithmetic, earlier timing and fill | -74.0 to -55.6 dBFS | -72 dBFS | `make study` |
| Calibration study, offset spurs after 40 updates, tones, full-width arithmetic, earlier timing and fill | -95.4 to -102.0 dBFS | -85 dBFS | `make study` |
| Calibration study, -6 dBFS noise, image and offset, by first-order theory from the residual mismatch, full-width arithmetic, earlier timing and fill | -59.5 and -72.5 dBFS | -72 and -85 dBFS | `make study` |

The whole-block count keeps only the arithmetic leaf cells, so it has no
figure by unit; the `KEEP_UNITS=1` run keeps every unit whole as well and
its total (47,959) includes the buffers the flow puts on their outputs. The
worst path of the whole block runs from `paddr` through the register
block's read select into its PRDATA register, and the worst path between
registers from the statistics engine's write slot to a lane RAM macro.

### Layout

The release is laid out unit by unit. `make pnr TOP=<unit>` takes one unit
through the stock flow with the block's own configuration and SDC
(`syn/config.mk`, `syn/constraint.sdc`). A unit with flat ports is laid out
as it is. A unit with interface ports goes through its wrapper in
`syn/units` (`TOP=tic_<unit>_layout`), which ties every interface to flat
ports and holds nothing else, and the configuration adds the wrapper's file
list when `TOP` names it. Sign-off asks for every net routed, no router DRC
violation and no negative setup or hold slack at WC and BC. Cells are
standard cells without tap and fill cells.

| Run | Cells | Core area | Utilisation | Setup WC | Hold BC | Setup BC | Hold WC | Power WC | DRC | Antenna | Unrouted |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `make pnr TOP=tic_lane` (one of 16) | 454 | 131.0 µm² | 51.3 % | +485.6 ps | +42.2 ps | +1,168.7 ps | +110.4 ps | 0.174 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_skew_diff` (one of 16) | 754 | 207.9 µm² | 52.6 % | +684.0 ps | +41.3 ps | +1,257.0 ps | +108.2 ps | 0.773 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_skew_mac` (one of 16) | 492 | 154.9 µm² | 48.9 % | +439.5 ps | +41.7 ps | +1,149.0 ps | +72.3 ps | 0.185 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_input` | 955 | 230.2 µm² | 61.1 % | +1,404.7 ps | +25.5 ps | +1,610.4 ps | +30.4 ps | 0.145 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_coef_bank_layout` | 4,843 | 1,581.7 µm² | 51.8 % | +66.8 ps | +19.7 ps | +487.8 ps | +35.6 ps | 0.959 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_seq_layout` | 674 | 168.7 µm² | 55.7 % | +516.7 ps | +6.3 ps | +712.0 ps | +12.5 ps | 0.448 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_lane_sums_layout` | 3,291 | 965.8 µm² | 55.0 % | +848.4 ps | +23.3 ps | +1,343.4 ps | +33.7 ps | 0.540 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_qualifier_layout` | 1,844 | 541.7 µm² | 55.2 % | +665.8 ps | +15.4 ps | +1,276.5 ps | +12.3 ps | 0.290 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_capture_layout` | 1,439 | 479.5 µm² | 51.5 % | +605.6 ps | +16.2 ps | +1,231.5 ps | +11.0 ps | 0.101 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_regs_layout` | 2,398 | 633.2 µm² | 55.4 % | +271.7 ps | +27.5 ps | +592.0 ps | +40.6 ps | 0.329 mW | 0 | 0 | 0 |
| `make pnr TOP=tic_stats_layout` | 3,409 and 2 RAM macros | 987.7 µm² | 54.0 % | -199.8 ps | +2.1 ps | +377.1 ps | +41.9 ps | 3.493 mW | 0 | 0 | 0 |

Each row is one run on this release with the SDC's input driver and output
load, and gives the figures that `syn/pnr_report.py` printed. Every unit in
the table but the statistics engine meets sign-off at both corners. Sixteen of each correction-path
unit, with the input stage and the stage registers of `tic_datapath`, make
up the correction path, which is not laid out whole. The statistics
engine misses setup at WC alone, on a path that crosses it from the port
`stat_rd_index` through the statistics window's read select and the lane-sum
carry adder to the port `stat_rd_rdata`. In the block both ends lie inside
the register block, which takes the index from `paddr` and captures the
data in its PRDATA register, a path with +270.0 ps at WC in `make synth`.
Laid out alone, each of the two ports keeps a third of the period for the
world outside, which leaves 978 ps for the path. The loop engine
has not been laid out. The coefficient bank took 93 minutes, most of it in detailed routing, on three
cores of a machine shared with the other runs.

Two settings came with the unit runs, and both apply to the block as well.
A unit has no input register of the block, so its port delays count from the
clock at one of its own flops, the first by name on the clock net that feeds
most of them, because the units around it hang on the same tree. Counted
from the clock port, the lane sums needed more hold buffers than the flow
may insert (546 endpoints at up to -198 ps after clock tree synthesis). The
pins go on the left and right edges, inputs and outputs apart, unless either
group needs more than 90 % of the M4 tracks of one edge at two-track
spacing. Many units have more ports than that (the coefficient bank drives
606 outputs from a core 42 µm high), and the pin placer then spreads them
over all four edges.

Two earlier layouts of the whole block, both before the word-serial engine,
did not finish detailed routing on this machine (the second was stopped
after 58 minutes in its first pass, with 7,827 violations at 90 %).

`make gls` runs the synthesized `tic_top` in Icarus from an unknown state
through reset, four register accesses and 400 words of the correction path
with valid drops. It passed on this release.

### Convergence sweep

`make sweep` runs every case below on the RTL, 40 updates at W = 12 from the
range-edge mismatch of seed 7 (80 for `loop_skew_walk`), and measures the
output after the last commit by FFT. Every case's spurs agree with
first-order theory from the committed coefficients, and the harness compares
every commit with the C++ model. The cases that miss a target or a check of
their own are listed in `dv/tests/known_issues.txt` with the checks they
miss, and each must pass its other checks. The "Full-width engine" column
gives the same case on the engine before the word-serial one, as its own
`make sweep` run measured it.

| Case | Image dBFS | Offset dBFS | Full-width engine | Verdict |
|---|---|---|---|---|
| Tone 0.02 fs | -68.8 | -106.6 | -66.1, -102.2 | misses -72 (listed) |
| Tone 0.05 fs | -65.5 | -107.8 | -67.4, -105.0 | misses -72 (listed) |
| Tone 0.10 fs | -58.3 | -99.8 | -64.6, -97.2 | misses -72 (listed) |
| Tone 0.13 fs | -55.1 | -101.7 | -60.0, -97.2 | misses -72 (listed) |
| Tone 0.25 fs - 0.6 % | -66.9 | -99.4 | -57.0, -98.0 | misses -72 (listed) |
| Tone 0.25 fs + 0.6 % | -53.3 | -95.2 | -57.9, -98.9 | misses -72 (listed) |
| Tone near 3·fs/32 | -74.5 | -104.6 | -67.3, -105.8 | meets both targets |
| Tone near 5·fs/32 | -79.9 | -105.1 | -66.8, -101.6 | meets both targets |
| Tone 0.31 fs | -59.2 | -100.6 | -67.6, -102.8 | misses -72 (listed) |
| Tone 0.40 fs | -62.0 | -101.6 | -57.6, -105.7 | misses -72 (listed) |
| Noise 0.05 to 0.40 fs, -6 dBFS | -63.7 | -78.5 | -60.7, -76.4 | misses -72 and -85 (listed) |
| Tone exactly on 3·fs/16 | -37.6 | -37.6 | -37.6, -37.6 | pass: offset, gain and skew frozen in every update, offsets bit-exact |
| Tone 101 kHz above fs/16 | -70.4 | -42.0 | -67.4, -42.0 | offset frozen; skew residual only -7.4 dB against the case's 20 dB (listed) |
| Tone 0.49 fs | -46.4 | -102.1 | -46.6, -99.1 | pass: skew frozen, skews bit-exact, offsets and gains converge |
| 0.5 ps skew step on lane 5 after update 20, 0.10 fs | -58.3 | -99.7 | -65.9, -97.6 | pass: within 20 dB of the case without the step |
| Receive gaps, AGC steps and valid drops, 0.13 fs | -56.5 | -93.8 | -57.3, -93.1 | pass: every loop learns in every update |
| Clipping bursts, 0.13 fs | -55.8 | -86.5 | -57.5, -83.6 | pass: the updates that must freeze do, the others learn |
| Power cycle after 0.13 fs | -55.1 | -101.7 | -60.0, -97.2 | pass: the same output words after SNAPSHOT, `rst_n` and RESTORE, final gears after |
| `loop_skew_walk`: 40 updates at 0.02 fs, then 40 at 0.13 fs | -61.2 | -109.0 | -61.2, -99.3 | pass: image 6.1 dB and offset 7.3 dB better than t0.13 |

The two cases that had got more than 3 dB worse with the skew range, 0.10 fs
and the skew step, were run with three mismatch seeds on both engines
(`dv/pymodel/sweep.py --cases t0.10 skew_step --seeds 7 8 9`, before the
free-lane zero-sum fill, which left both seed-7 images unchanged). At 0.10 fs the
word-serial engine gives -58.3, -56.1 and -58.7 dBFS against -64.6, -64.0 and
-64.0 for the full-width engine, and the skew step case -58.3, -56.3 and
-59.3 against -65.9, -63.9 and -63.9. The gap of 5 to 8 dB holds for every
seed. Its cause is the engine's commit cycle, not its arithmetic. The
word-serial engine commits in n_last + 8192 instead of n_last + 1024, the
next accumulation starts with the commit, and so every later accumulation
takes its windows at other tone phases. The loops then average another
sequence of the window-phase term, and the three seeds share that sequence.
The study, run with each engine's commit cycle and the sweep's tone, phase,
mismatch and first window, gives every one of the twelve figures above
within 0.3 dB, and its two arithmetics agree within 0.1 dB at the
word-serial engine's commit cycle. Over 29 tones within 14 record bins of
0.10 fs the later commit was worse at 22, by 2.3 dB in the power mean, so
part of the gap goes with the commit cycle near 0.10 fs, by a mechanism not
yet found. The same scan near 0.31 fs favours the later commit by 5.2 dB,
and across the ten main tones the word-serial engine is worse at five and
better at five (*Pecos-TIADC calibration algorithm*, Engine timing and the
window phases).

The oracle loads coefficients computed from the known mismatch, so it
measures the precision of the correction path alone, against the path's own
share of the targets (*Pecos-TIADC design description*, Error budget). The
study runs the specified calibration algorithm with bit-exact integer
statistics, in the full-width or the word-serial update arithmetic. The
sweep runs the RTL itself: the converter model writes each case's stimulus
from a named seed, the harness runs 40 updates in TRACK and compares every
committed coefficient with the C++ model, and the FFT of the output after
the last commit gives the spurs, which are checked against the targets and
against first-order theory from the residual mismatch.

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
| The RTL convergence sweep misses the image target for eight of the ten tones after 40 updates, and both targets for noise (figures in the sweep table). | `make sweep`, listed per case in `dv/tests/known_issues.txt`. The measured spurs agree with first-order theory from the committed coefficients in every case, so the miss is the estimators' window-phase term below, not the hardware. |
| The image target is not met by the algorithm: -1 dBFS tones reach -74.0 to -55.6 dBFS after 40 updates (mean of updates 31 to 40) and -6 dBFS noise -59.5 dBFS, against -72 dBFS. | `make study`. Every sample of a window sees the same tone phase, so the lane powers and pair products of an update carry a term shaped like a gain or skew pattern. Estimators that cancel it are blind to two gain and skew combinations, and those that learn them must average it out; ideal averaging over 40 x 2^12 windows leaves -57.5 to -67.7 dBFS for tones and -61.8 dBFS for noise. Two attempts, the second with window-phase-cancelling estimators for gain and skew together (*Pecos-TIADC calibration algorithm*, Window-phase limit). |
| The offset target is missed for -6 dBFS noise: -72.5 dBFS in the study (mean of updates 31 to 40) and -78.5 dBFS on the RTL after update 40, against -85 dBFS. | `make study` and `make sweep`. The lane means learn the noise's own content at k·fs/16; no blind estimator separates the two within 40 updates. |
| Single sweep draws move by several dB from one engine to the next: with the word-serial engine four tones got 4.4 to 8.5 dB worse (0.10 fs -6.3 dB, 0.31 fs -8.5 dB) and five got 3.0 to 13.4 dB better. | `make sweep`. At 0.10 fs, and in the skew step case at the same frequency, the word-serial engine is 5 to 8 dB worse than the full-width engine with each of three mismatch seeds (sweep table). The cause is the commit cycle, not the arithmetic: the word-serial engine commits in n_last + 8192 instead of n_last + 1024, so every later accumulation takes its windows at other tone phases and the loops average another sequence of the window-phase term, one that the three seeds share. The study with each engine's commit cycle and the sweep's tone reproduces both engines' figures within 0.3 dB, and its two arithmetics agree within 0.1 dB at the word-serial engine's cycle. Over 29 tones near 0.10 fs the study finds the later commit worse at 22, by 2.3 dB in the power mean, a share whose mechanism is not found, while near 0.31 fs the same scan favours the later commit by 5.2 dB; we do not propose a change of the commit cycle before the scan has been run at the other tones (*Pecos-TIADC calibration algorithm*, Engine timing and the window phases). Single draws elsewhere moved both ways. |
| At 0.10 fs the skew loop's step limit clips most skew errors: with mismatch seed 7 about 60 % of them exceed 2,048 LSB and are cut in every update, while the specification aims the limit at tones below about 0.05 fs. | Seen in the study's replay of the sweep's own sums at 0.10 fs (*Pecos-TIADC calibration algorithm*, Engine timing and the window phases). How much of the 0.10 fs image it accounts for has not been measured. |
| The study's rule for the new update arithmetic, no case more than 1 dB worse after 40 updates, is missed for the offset spurs of five tones (+1.1 to +3.7 dB); every image figure is within 0.4 dB. | `make study STUDY_OPTIONS="--arith both"`. The old arithmetic run again with only its dither seed changed moves the same offset figures by -5.1 to +4.9 dB, and widening every width (24-bit mantissas, 22-bit operands, 10 guard bits) did not bring them closer, so we take the difference for the dither draw. Every offset stays at least 13 dB under -85 dBFS. The comparison ran before the concentration test's X gained three bits, and before the study took the engine's commit cycle, skew range and step limit. |
| Tones exactly on an odd multiple of fs/32 freeze the gain and skew loops. | The spread test fires within about 2e-7 fs of a multiple of fs/32, where every lane sees one value per update and first-order estimators drive the gains to their limits. Such tones lie inside the target range. |
| The block is over its area budget: 45,811 cells against 40,000, of which the calibration side takes 18,760 against 10,000. | `make synth` and `make synth KEEP_UNITS=1`. The correction path and bank meet their 30,000 share at 28,023. The word-serial loop engine with its monitor takes 9,108 cells against a plan of 2,500, down from 12,584 for the full-width engine and monitors; its wide registers behind clock gates saved 586 cells and the free-lane zero-sum fill added 333. By our count it holds about 670 flops (about 260 for HEALTH, GEAR, UPDATE_COUNT and the monitor and starvation counters that the register map and the monitors need, about 130 of configuration held from its named cycles, about 280 of working registers, among them the 42-bit accumulator and the two 40-bit words of the skew chain), and with the 42-bit adder and shifter, the program table and the operand selects we estimate the function at about 7,000 cells at the minimum. Only the sequencer reaches its line. |
| The statistics-side units and the register block are over their lines of the area plan: capture 1,183 against 700, qualifier 1,258 against 800, lane sums 2,347 against 1,800, statistics 2,563 against 2,000, registers 1,818 against 1,200. | `make synth KEEP_UNITS=1`, each count with the buffers on the kept unit's outputs. *Pecos-TIADC design description*, Area of the statistics side, counts what each function costs at the minimum: about 1,950 for the lane sums, 800 for the capture, 1,000 for the qualifier, 1,600 for the statistics engine and 1,170 for the registers. No feature was dropped. |
| Two oracle cases exceed the correction path's own -82 dBFS image share: every lane at ±1 ps in ++-- pairs at 0.40 fs gives -78.7 dBFS and alternating at 0.40 fs -81.4 dBFS, with ideal coefficients. | The differentiator works on the skewed stream, which leaves a second-order term, and its flatness error peaks at the band edge. Both stay under the -72 dBFS target. Listed in `dv/tests/known_issues.txt`. |
| A legal period-4 pattern of gains, skews and ±31 LSB offsets leaves a -94.9 dBFS offset spur at fs/2 with host-loaded ideal coefficients, against the path's -95 dBFS share. | `make test` (oracle case `period4_offsets`, listed). The truncated gain rows lose 0 to 2.2 units of 2^-6 LSB depending on the lane's Booth digits, and the rounding of dr adds a bias that follows the lane's skew. The offset loop absorbs both in TRACK. |
| After clamps in both spread passes of the zero-sum fill, the settle pass puts the rest on the first lanes from r that can take it: one lane can take a few hundred LSB more than its neighbours (628 for offsets, 432 for gains, 320 for skews at worst in a review's search). | Review case Z3. The committed vector still sums to exactly zero, the pattern needs lanes clamping in both spread passes, which only range-edge sets give, and the next update's steps work it off. A third spread pass would shrink it at 188 cycles per loop. |
| During pull-in the skew errors carry a ramp of up to about 6 skew LSB per update. | When lane powers differ by more than about 3 % the deviation shift d is 1 or more, and the floors of dp and dr, the same on every lane, add the same term to every pair statistic. Converged sets have d = 0, and the ramp moved no image figure of the study (review case N3). |
| DC_SHIFT values above 10 are reserved. | The 15-bit mantissas resolve SP - SR only to about 2^-14 of SP, so a larger shift no longer guarantees a usable skew normaliser. The arithmetic stays bit-exactly specified, and the unit bench draws DC_SHIFT up to 24 against the model. |
| With more than six snapshot walks in one slot of an update the harness takes the commit cycle from the design, and checks it only against bounds: from n_last + 8192 to n_last + 8192 plus 48 cycles per walk, and outside the lock. | The C++ model does not time the loop program's phases, so it cannot say when the last phase ends (*Pecos-TIADC interface specification*, Loop update timing). The committed values, the HEALTH fields and every port after the commit are compared with the model as usual (`loop_walks`). |
| The loop engine's proofs end where the fill returns, so the zero-sum of the committed vector and the rule that the engine writes the shadow bank only in TRACK are checked in simulation only. The cover traces of the five loop sets start from states that meet the proved invariants, not from reset. | The frozen write-back (which the set `frozen` assumes at the bank) and the zero-sum fill of every learning loop, clamped or not, are proved by induction in sets `loop` to `loop_zero`, five layers that each assume only layers proved without them, because one induction over all invariants did not finish in 20 minutes. The fill lies more than 1,000 cycles into an update, beyond a cover trace from reset. The bound checkers assert the commit sums and the TRACK rule in every test. |
| The area savings depend on the flow keeping the arithmetic leaf modules. | The kept full-adder, majority, compressor, Booth row and tree modules are mapped one by one; flattened, the flow's final mapping would rebuild the chains as fast adders. |
| `make synth TOP=<unit>` and `make pnr TOP=<unit>` take a unit with interface ports only through its wrapper (`TOP=tic_<unit>_layout`). | slang refuses a top module with interface ports. Unit counts come from the `KEEP_UNITS=1` run of `tic_top`. |
| `$isunknown` checks in the bound checkers cannot fire in Verilator. | Verilator models two states. Unknown values are covered by the random initial state of every test instead. |
| The capture spacing is proved at the unit's ports only with every word qualified. | The candidates have no port; the schedule never depends on the word flags, and the checker's `candidate_spacing` checks every candidate in every test. |
| The bounded-wait proof of the register block assumes that the bank's read port is free at least once every 64 cycles. | The interface specification bounds each user of the port (a CRC walk holds it for 48 cycles, the loop engine never in two consecutive cycles), but no proof covers the users together, so the assumption is not discharged formally. The bound checker's twin of the property runs in every test. |
| The release has routed sign-off figures unit by unit only. The statistics engine laid out alone misses setup at WC by 199.8 ps, the loop engine has not been laid out, and the correction path's stage registers outside the lane units have no layout of their own. | `make pnr TOP=<unit>`. The statistics engine's worst path runs from its port `stat_rd_index` through the window's read select and the lane-sum carry adder to its port `stat_rd_rdata`. In the block that path runs from `paddr` into the register block's PRDATA register and has +270.0 ps in `make synth`, but a unit laid out alone gives each port a third of the period for the world outside and leaves 978 ps between them (Layout). The loop engine (9,108 cells kept whole) was not laid out in this release. The whole block's own layouts did not finish detailed routing either (Layout). |
| `make gls` does not reach the calibration side beyond its reset. | The test runs in FREEZE with zero coefficients; an accumulation of 2^12 windows is about 200,000 cycles, several hours in Icarus at this size. |

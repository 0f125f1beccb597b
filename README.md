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
  spurs 10 dB under the targets for range-edge mismatch.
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
  13 x 13 multiplier with read-modify-write into a one-port lane RAM, full-rate
  lane sums, a clip count and the concentration detector's block sums, all
  readable through a statistics window.
- Coefficient snapshot with a CRC-32 and restore that commits only on a
  matching CRC.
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
| `dv/pymodel/` | Double-precision converter model, spur measurement, oracle spur tests |
| `dv/study/` | Double-precision calibration loop study |
| `dv/mutants/` | Mutant table, draw script and runner |
| `syn/` | OpenROAD-flow-scripts configuration and SDC for ASAP7 |
| `lint/` | Verilator and slang configuration with waivers |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`,
OpenROAD-flow-scripts with the ASAP7 platform, and Python 3 with NumPy and
SciPy. The test command is

```
make lint test elab mutants
```

which is what `.ci/run` runs after installing what it needs.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the synthesis and simulation builds |
| `make test` | Model self-test, every line of `dv/tests/testlist.txt`, the statistics engine's unit tests, oracle spur tests |
| `make unit` | The statistics engine's unit testbench alone |
| `make elab` | Yosys elaboration: no latch other than the clock gates' own, no loop, undriven or multiply driven net |
| `make mutants` | The planted-fault table against its tests |
| `make synth` | ASAP7 synthesis of `tic_top` (or `TOP=<unit>`), cells by unit, slack at the slow corner |
| `make study` | Calibration algorithm study (outside CI) |

## Measured results

Every figure below was measured in this tree with the make target named.

| Result | Figure | Limit | Target |
|---|---|---|---|
| Latency in FREEZE, TRACK, BYPASS and FOREGROUND | 6 clocks | at most 8, identical in every mode | `make test` (`latency_modes`) |
| Bit-exact against the reference model | 46 tests, 0 mismatches, 2,000,000 cycles of random coefficients | | `make test` |
| Image spurs with ideal coefficients, -1 dBFS tones 0.02 to 0.40 fs | -108.2 to -89.5 dBFS | -72 dBFS | `make test` (oracle) |
| Offset spurs with ideal coefficients, tones | -116.1 to -113.4 dBFS | -85 dBFS | `make test` (oracle) |
| Image and offset spurs with ideal coefficients, -6 dBFS noise | -100.5 and -112.7 dBFS (residual fit) | -72 and -85 dBFS | `make test` (oracle) |
| Planted faults | 28 killed, 2 waived as equivalent, 0 survived | at most 2 waived | `make mutants` |
| Cells, whole block | 63,691 | under 40,000 | `make synth` |
| Cells, correction path (`tic_datapath`) | 54,556 | plan 30,000 | `make synth` |
| Cells, bank, registers, sequencer | 6,225, 2,297 and 612 | | `make synth` |
| Worst setup slack at the slow corner, all paths | +4.1 ps (APB read path, port to port) | 0 | `make synth` |
| Worst register-to-register setup slack | +1,447 ps | 0 | `make synth` |
| Calibration study, image spurs after 40 updates, tones | -55.3 to -74.3 dBFS | -72 dBFS | `make study` |
| Calibration study, offset spurs after 40 updates, tones | -96.4 to -99.7 dBFS | -85 dBFS | `make study` |
| Calibration study, -6 dBFS noise, image and offset | -59.4 and -72.2 dBFS | -72 and -85 dBFS | `make study` |

The oracle loads coefficients computed from the known range-edge mismatch, so
it measures the precision of the correction path alone. The study runs the
specified calibration algorithm in double precision with bit-exact integer
statistics, since the calibration RTL is not built yet.

## Known issues

| Issue | Reason |
|---|---|
| The calibration side (capture, qualifier, statistics, lane means, loop engine, monitors) is not built. | Specified in the calibration algorithm and studied, RTL still to come. TRACK holds the coefficients like FREEZE, HEALTH_*, UPDATE_COUNT, WINDOW_COUNT and GEAR read zero, STATUS.UPDATE_BUSY stays low, and IRQ_STATUS bits 0 to 6, 9 and 10 are never set. |
| The spur and convergence targets are not yet met by the algorithm. | `make study`: image spurs -55.3 dBFS at 0.40 fs and -59.4 dBFS for noise against -72 dBFS, noise offset spurs -72.2 dBFS against -85 dBFS, from window-phase noise of the sparse statistics and the noise's own content at k·fs/16. Met at 0.02 and 0.13 fs for images and for every tone on offsets. |
| The block is over its area budget: 63,691 cells against 40,000. | `make synth`. The correction path alone is 54,556 cells. Booth-coded products with folded sign rows, merged pre-subtraction in the differentiator and narrower derivative and skew widths brought it down by 11%, and the remaining cost is the 32 products and 16 differentiators at the specified precision under the flow's speed-oriented mapping. |
| The APB read path from PADDR to PRDATA has 4.1 ps of slack before placement. | `make synth`, with 900 ps of the period given to the requester and 900 ps to the receiver. Read data passes the bank's 96-way mux combinationally; registering it needs a change to the read timing of the specification. |
| The FFT view of the -6 dBFS noise stimulus shows -69.8 dBFS images. | The stimulus clips 0.49% of its samples at levels that differ from lane to lane, which no linear correction removes. The oracle checks the residual-fit figure of -100.5 dBFS, and -101.3 dBFS with clipped samples gated out. |
| `make synth TOP=<unit>` works only for `tic_top` and for units with flat ports. | slang refuses a top module with interface ports (`tic_datapath`, `tic_coef_bank`, `tic_regs`, `tic_seq`). Their counts come from the `tic_top` run. |
| Coverage, formal and `make pnr` targets are not built. | They are due once every unit runs at the top level, and for a release. |
| The loop-engine paths of the bank's read and write ports are untested. | The loop does not exist yet, so its commit request, read-port request and shadow writes are tied off. Mutant M20 is waived for this reason. |
| `$isunknown` checks in the bound checkers cannot fire in Verilator. | Verilator models two states. Unknown values are covered by the random initial state of every test instead. |
